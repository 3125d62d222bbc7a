// One ASAP7 register-file macro tile of cb_ram_1r1w.
module cb_ram_1r1w_macro #(
    parameter int unsigned Macro = 0,
    parameter int unsigned TileDepth = 64,
    parameter int unsigned TileWidth = 64
) (
    input  logic                         clk_i,
    input  logic                         we_i,
    input  logic [$clog2(TileDepth)-1:0] waddr_i,
    input  logic [        TileWidth-1:0] wdata_i,
    input  logic                         re_i,
    input  logic [$clog2(TileDepth)-1:0] raddr_i,
    output logic [        TileWidth-1:0] rdata_o
);

  // Case items must follow the macro table of cb_ram_1r1w.
  case (Macro)
    0: begin : g_fakeregfile_64x64
      if (TileDepth != 64 || TileWidth != 64) begin : g_size_check
        $error("cb_ram_1r1w_macro: fakeregfile_64x64 does not match the macro table");
      end
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    default:
    begin : g_fakeregfile_32x46
      if (TileDepth != 32 || TileWidth != 46) begin : g_size_check
        $error("cb_ram_1r1w_macro: fakeregfile_32x46 does not match the macro table");
      end
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ('1),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
  endcase

  // ASSERTIONS
  known_write_a :
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i));

  known_read_a :
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i));

endmodule
