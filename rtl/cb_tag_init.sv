// Init walk flag of the tag stages after reset, and the key mode they see.
module cb_tag_init #(
    parameter int unsigned Rows = 256,
    localparam int unsigned RowWidth = $clog2(Rows)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic busy_o,
    output logic done_o,
    input  logic rekey_mode_i,
    input  logic epoch_i,
    output logic rekey_mode_o,
    output logic epoch_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  logic busy_q;
  logic [RowWidth-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b1;
      row_q  <= '0;
    end else if (busy_q) begin
      row_q <= row_q + 1'b1;
      if (row_q == RowWidth'(Rows - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = !busy_q;

  // KEY MODE
  // The mode and the epoch change only while nothing is between issue and
  // T3, and an op issued after the change reaches the buffer head twelve
  // cycles later, so a registered copy is exact for every op here. It keeps
  // the port delay of cb_rekey's outputs off the placement and SAE logic.
  logic rekey_mode_q;
  logic epoch_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rekey_mode_q <= 1'b0;
      epoch_q      <= 1'b0;
    end else begin
      rekey_mode_q <= rekey_mode_i;
      epoch_q      <= epoch_i;
    end
  end

  assign rekey_mode_o = rekey_mode_q;
  assign epoch_o      = epoch_q;

  // ASSERTIONS
  if (Rows < 2) begin : g_size_check
    $error("cb_tag_init needs at least two rows");
  end

  walk_ends_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !busy_q |=> !busy_q);

endmodule
