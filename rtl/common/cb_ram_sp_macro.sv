// One ASAP7 single-port macro tile of cb_ram_sp.
module cb_ram_sp_macro #(
    parameter int unsigned Macro = 0,
    parameter int unsigned TileDepth = 2048,
    parameter int unsigned TileWidth = 39
) (
    input  logic                         clk_i,
    input  logic                         ce_i,
    input  logic                         we_i,
    input  logic [$clog2(TileDepth)-1:0] addr_i,
    input  logic [        TileWidth-1:0] wdata_i,
    output logic [        TileWidth-1:0] rdata_o
);

  // Case items must follow the macro table of cb_ram_sp.
  case (Macro)
    0: begin : g_fakeram7_2048x39
      if (TileDepth != 2048 || TileWidth != 39) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram7_2048x39 does not match the macro table");
      end
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : g_fakeram7_256x256
      if (TileDepth != 256 || TileWidth != 256) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram7_256x256 does not match the macro table");
      end
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : g_fakeram_256x128
      if (TileDepth != 256 || TileWidth != 128) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram_256x128 does not match the macro table");
      end
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : g_fakeram_256x64
      if (TileDepth != 256 || TileWidth != 64) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram_256x64 does not match the macro table");
      end
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : g_fakeram7_256x34
      if (TileDepth != 256 || TileWidth != 34) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram7_256x34 does not match the macro table");
      end
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : g_fakeram7_256x32
      if (TileDepth != 256 || TileWidth != 32) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram7_256x32 does not match the macro table");
      end
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : g_fakeram7_128x64
      if (TileDepth != 128 || TileWidth != 64) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram7_128x64 does not match the macro table");
      end
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_fakeram_512x8
      if (TileDepth != 512 || TileWidth != 8) begin : g_size_check
        $error("cb_ram_sp_macro: fakeram_512x8 does not match the macro table");
      end
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
  endcase

  // ASSERTIONS
  known_access_a :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));

endmodule
