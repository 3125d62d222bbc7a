// Unit test of cb_rr_arb against a round-robin reference with its own pointer.
module tb_cb_rr_arb;

  localparam int unsigned N = 5;
  localparam int unsigned Ops = 4000;
  localparam int unsigned WatchdogCycles = 10000;

  logic                        clk;
  logic                        rst_n;
  logic        [        N-1:0] req;
  logic                        take;
  logic        [        N-1:0] gnt;
  logic        [$clog2(N)-1:0] gnt_idx;
  logic                        valid;

  int unsigned                 next_first;
  int unsigned                 expected;
  int unsigned                 grants     [N];
  int unsigned                 cycles;
  string                       test_name;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cb_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .take_i   (take),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endtask

  // The first requester at or after next_first wins.
  function automatic int unsigned reference_grant(input logic [N-1:0] requests);
    for (int unsigned step = 0; step < N; step++) begin
      if (requests[(next_first+step)%N]) return (next_first + step) % N;
    end
    return N;
  endfunction

  // RUN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_cb_rr_arb";
    req        = '0;
    take       = 1'b0;
    next_first = 0;
    foreach (grants[index]) grants[index] = 0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned op = 0; op < Ops; op++) begin
      @(negedge clk);

      // RESET UNDER TRAFFIC
      if (op == Ops / 2) begin
        rst_n      = 1'b0;
        next_first = 0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // Dense requests in half the cycles, sparse in the rest.
      req  = N'($urandom()) & ((op % 200 < 100) ? '1 : N'($urandom()));
      take = $urandom_range(3) != 0;
      #1;

      expected = reference_grant(req);
      if (valid != (req != '0)) fail("valid wrong");
      if (expected < N) begin
        if (32'(gnt_idx) != expected || gnt != (N'(1) << expected)) begin
          fail($sformatf(
               "op %0d: grant %0d (%b), expected %0d for requests %b",
               op,
               gnt_idx,
               gnt,
               expected,
               req
               ));
        end
        if (take) begin
          grants[expected]++;
          next_first = (expected + 1) % N;
        end
      end else if (gnt != '0 || gnt_idx != '0) begin
        fail("grant without a request");
      end
    end

    foreach (grants[index]) begin
      if (grants[index] == 0) fail($sformatf("requester %0d never granted", index));
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) fail("watchdog");
  end

endmodule
