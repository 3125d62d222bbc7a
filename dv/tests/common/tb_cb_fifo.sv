// Unit test of cb_fifo against a queue, with random push and pop and a reset under traffic.
module tb_cb_fifo;

  localparam int unsigned Depth = 5;
  localparam int unsigned Ops = 4000;
  localparam int unsigned WatchdogCycles = 10000;

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] payload;
  } entry_t;

  logic                              clk;
  logic                              rst_n;
  logic                              push;
  entry_t                            push_data;
  logic                              full;
  logic                              pop;
  entry_t                            pop_data;
  logic                              empty;
  logic        [$clog2(Depth+1)-1:0] count;

  entry_t                            model       [$];
  int unsigned                       errors;
  int unsigned                       cycles;
  int unsigned                       full_cycles;
  string                             test_name;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cb_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push),
      .data_i (push_data),
      .full_o (full),
      .pop_i  (pop),
      .data_o (pop_data),
      .empty_o(empty),
      .count_o(count)
  );

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_cb_fifo";
    errors      = 0;
    full_cycles = 0;
    push        = 1'b0;
    pop         = 1'b0;
    push_data   = '0;
    rst_n       = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned op = 0; op < Ops; op++) begin
      @(negedge clk);

      // OUTPUTS AGAINST THE QUEUE
      if (32'(count) != model.size())
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      if (empty != (model.size() == 0)) fail("empty flag wrong");
      if (full != (model.size() == Depth)) fail("full flag wrong");
      if (model.size() != 0 && pop_data !== model[0]) begin
        fail($sformatf("head %h, expected %h", pop_data, model[0]));
      end
      if (full) full_cycles++;

      // RESET UNDER TRAFFIC
      if (op == Ops / 2) begin
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        model.delete();
        @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      // NEXT CYCLE
      // Pushes lead in the first quarter so the FIFO fills.
      push = !full && ($urandom_range(3) < ((op % 1000 < 250) ? 3 : 2));
      pop = !empty && ($urandom_range(3) < ((op % 1000 < 250) ? 1 : 2));
      push_data = entry_t'($urandom());
      if (pop) void'(model.pop_front());
      if (push) model.push_back(push_data);
    end

    if (full_cycles == 0) fail("never filled");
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
