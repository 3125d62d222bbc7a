// One bank of one tag skew, a single-port RAM per way so each way writes alone.
module cb_tag_bank #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Ways = 14,
    parameter int unsigned CodeWidth = 68,
    localparam int unsigned RowWidth = $clog2(Depth)
) (
    input  logic                                clk_i,
    input  logic                                req_i,
    input  logic                                we_i,
    input  logic [     Ways-1:0]                way_en_i,  // ways taking part in the access
    input  logic [ RowWidth-1:0]                row_i,
    input  logic [CodeWidth-1:0]                wdata_i,
    output logic [     Ways-1:0][CodeWidth-1:0] rdata_o
);

  // WAY RAMS
  // A way that takes no part keeps its read data, so a one-way access leaves
  // the other ways' last read intact.
  for (genvar way = 0; way < Ways; way++) begin : g_way
    cb_ram_sp #(
        .Depth(Depth),
        .Width(CodeWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req_i && way_en_i[way]),
        .we_i   (we_i),
        .addr_i (row_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o[way])
    );
  end

  // ASSERTIONS
  // The bank has no reset, so cb_tag checks its access rules under its own reset.
  if (Ways < 1 || Depth < 2) begin : g_size_check
    $error("cb_tag_bank needs at least one way and two rows");
  end
endmodule
