// Unit test of the RAM wrappers on small, macro-sized and odd shapes.
module tb_cb_ram;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Checkers = 7;

  logic                       clk;
  logic                       start;
  logic        [Checkers-1:0] done;
  int unsigned                errors    [Checkers];
  string                      test_name;
  int unsigned                cycles;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // SHAPES
  ram_sp_check #(
      .Depth(16),
      .Width(8)
  ) u_sp_flops (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  ram_sp_check #(
      .Depth(1024),
      .Width(72)
  ) u_sp_rows (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  ram_sp_check #(
      .Depth(600),
      .Width(67)
  ) u_sp_odd (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // One copy of the controls per column of the macro view
  ram_sp_check #(
      .Depth (256),
      .Width (576),
      .Copies(9)
  ) u_sp_wide (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  ram_1r1w_check #(
      .Depth(16),
      .Width(8)
  ) u_rf_flops (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  ram_1r1w_check #(
      .Depth(64),
      .Width(512)
  ) u_rf_wide (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  ram_1r1w_check #(
      .Depth(200),
      .Width(50)
  ) u_rf_odd (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

`ifdef CB_SYNTH_MACROS
  // Fails to elaborate unless the mapped path was built.
  initial begin
    $display("macro tiles: %0d x %0d, %0d x %0d, %0d x %0d", u_sp_rows.u_dut.g_macro.Rows,
             u_sp_rows.u_dut.g_macro.Cols, u_sp_odd.u_dut.g_macro.Rows, u_sp_odd.u_dut.g_macro.Cols,
             u_rf_odd.u_dut.g_macro.Rows, u_rf_odd.u_dut.g_macro.Cols);
  end
`endif

  // RUN
  initial begin
    int unsigned total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_cb_ram";
    start = 1'b0;
    repeat (3) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) begin
      $display("FAIL %s: %0d checks failed", test_name, total);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycles);
      $fatal(1);
    end
  end

endmodule
