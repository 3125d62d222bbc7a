// Unit test of cb_rst_sync, or of cb_rst_stage with CB_RST_STAGE: immediate assertion and timed release.
module tb_cb_rst_sync;

  localparam int unsigned Trials = 50;
  localparam int unsigned WatchdogCycles = 5000;

  logic        clk;
  logic        rst_n;
  logic        rst_sync_n;
  int unsigned cycles;
  string       test_name;

  initial clk = 1'b0;
  always #5 clk = !clk;

`ifdef CB_RST_STAGE
  localparam int unsigned ReleaseEdges = 1;

  cb_rst_stage u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );
`else
  localparam int unsigned ReleaseEdges = 2;

  cb_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );
`endif

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_cb_rst_sync";
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    for (int unsigned trial = 0; trial < Trials; trial++) begin
      // Release at a random point of the cycle, then count edges.
      @(posedge clk);
      #($urandom_range(7) + 1);
      rst_n = 1'b1;
      for (int unsigned edge_count = 1; edge_count <= 3; edge_count++) begin
        @(posedge clk);
        #1;
        if (rst_sync_n !== (edge_count >= ReleaseEdges)) begin
          fail($sformatf("trial %0d: output %b after %0d edges", trial, rst_sync_n, edge_count));
        end
      end

      // Hold the output high for a while.
      repeat ($urandom_range(
          5
      )) begin
        @(posedge clk);
        #1;
        if (rst_sync_n !== 1'b1) fail($sformatf("trial %0d: output dropped", trial));
      end

      // Assert without a clock edge, for a short or a long pulse.
      #($urandom_range(6) + 1);
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) fail($sformatf("trial %0d: assertion waited for the clock", trial));
      if (trial % 2 == 0) begin
        #1;
      end else begin
        repeat (2) @(posedge clk);
      end
      if (rst_sync_n !== 1'b0) fail($sformatf("trial %0d: released during reset", trial));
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
