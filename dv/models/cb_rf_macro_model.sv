// Register-file macro behaviour: a read in the cycle of a write to its address returns the old word.
module cb_rf_macro_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Depth)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in,
    input  logic                     ren_in,
    input  logic [$clog2(Depth)-1:0] raddr_in,
    output logic [        Width-1:0] rdata_out
);

  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end
  end

  // ASSERTIONS
  known_enables_a :
  assert property (@(posedge wclk) !$isunknown({wen_in, ren_in}));

  known_write_a :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in));

  known_read_a :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));

endmodule
