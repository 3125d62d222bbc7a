// Unit test of the SECDED encoder and decoder at several widths.
module tb_cb_secded;

  localparam int unsigned Widths = 4;

  logic                     start;
  logic        [Widths-1:0] done;
  int unsigned              errors    [Widths];
  string                    test_name;

  secded_check #(
      .DataWidth(64)
  ) u_word (
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  secded_check #(
      .DataWidth(32)
  ) u_half (
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  secded_check #(
      .DataWidth(57)
  ) u_odd (
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  secded_check #(
      .DataWidth(4)
  ) u_short (
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // RUN
  initial begin
    int unsigned total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_cb_secded";
    start = 1'b0;
    #10;
    start = 1'b1;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) begin
      $display("FAIL %s: %0d wrong decodes", test_name, total);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  // The test has no clock, so time stands in for cycles.
  initial begin
    #10_000_000;
    $display("FAIL %s: watchdog", test_name);
    $fatal(1);
  end

endmodule
