// Two-port RAM with one write and one registered read per cycle.
module cb_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,   // checks only
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  // A read of the address written in the same cycle returns the old word on both paths.
  // Callers must not depend on it, because another macro may behave otherwise.

  localparam int unsigned AddrWidth = $clog2(Depth);

  // MACRO TABLE
  // Must match the instances in cb_ram_1r1w_macro. Areas are footprints with the 2 um
  // placement halo, in 1/1000 um2. The platform's 128-entry tile is left out, because its
  // M4 power stripes end 24 nm from its pins and the router cannot reach them cleanly.
  localparam int unsigned MacroCount = 2;

  // These functions run only at elaboration, so they are left out of coverage.
  // verilator coverage_off
  function automatic int unsigned macro_depth(int unsigned macro);
    case (macro)
      0: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      0: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic longint unsigned macro_area(int unsigned macro);
    case (macro)
      0: return 395520;
      default: return 209664;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned macro);
    int unsigned rows;
    int unsigned cols;
    rows = (Depth + macro_depth(macro) - 1) / macro_depth(macro);
    cols = (Width + macro_width(macro) - 1) / macro_width(macro);
    return rows * cols;
  endfunction

  function automatic longint unsigned tile_area(int unsigned macro);
    return longint'(tile_count(macro)) * macro_area(macro);
  endfunction

  // Least total macro area, then fewest tiles.
  function automatic int unsigned best_macro();
    int unsigned best;
    bit smaller;
    bit as_small_fewer;
    best = 0;
    for (int unsigned macro = 1; macro < MacroCount; macro++) begin
      smaller = tile_area(macro) < tile_area(best);
      as_small_fewer = tile_area(macro) == tile_area(best) && tile_count(macro) < tile_count(best);
      if (smaller || as_small_fewer) best = macro;
    end
    return best;
  endfunction
  // verilator coverage_on

`ifdef CB_SYNTH_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacro = (Depth * Width > FlopLimitBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro

    // MACRO TILES
    localparam int unsigned Macro = best_macro();
    localparam int unsigned TileDepth = macro_depth(Macro);
    localparam int unsigned TileWidth = macro_width(Macro);
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 2 ** RowWidth;
    localparam int unsigned LastRow = Rows - 1;

    logic [Cols*TileWidth-1:0] wdata_padded;
    logic [Cols*TileWidth-1:0] row_rdata    [RowSlots];
    logic [ TileAddrWidth-1:0] tile_waddr;
    logic [ TileAddrWidth-1:0] tile_raddr;
    logic [      RowWidth-1:0] write_row;
    logic [      RowWidth-1:0] read_row;
    logic [      RowWidth-1:0] read_row_q;

    assign wdata_padded = (Cols * TileWidth)'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign tile_waddr = waddr_i[TileAddrWidth-1:0];
      assign tile_raddr = raddr_i[TileAddrWidth-1:0];
      assign write_row  = waddr_i[AddrWidth-1:TileAddrWidth];
      assign read_row   = raddr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_row
      assign tile_waddr = TileAddrWidth'(waddr_i);
      assign tile_raddr = TileAddrWidth'(raddr_i);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        cb_ram_1r1w_macro #(
            .Macro    (Macro),
            .TileDepth(TileDepth),
            .TileWidth(TileWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .we_i   (we_i && (write_row == RowWidth'(row))),
            .waddr_i(tile_waddr),
            .wdata_i(wdata_padded[col*TileWidth+:TileWidth]),
            .re_i   (re_i && (read_row == RowWidth'(row))),
            .raddr_i(tile_raddr),
            .rdata_o(row_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // Spare rows repeat the last one, so a row index never leaves the array.
    for (genvar row = Rows; row < RowSlots; row++) begin : g_spare_row
      assign row_rdata[row] = row_rdata[LastRow];
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];

  end else begin : g_model

    // SIMULATION MODEL
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

`ifndef SYNTHESIS
    // ERROR INJECTION
    // As in cb_ram_sp: the flip lands at the next clock edge, after any read in
    // that cycle, and a write to the word in that cycle overwrites it.
    // verilator lint_off PROCASSINIT
    int unsigned                 inject_requests = 0;
    int unsigned                 inject_applied_q = 0;
    // verilator lint_on PROCASSINIT
    logic        [AddrWidth-1:0] inject_addr;
    logic        [    Width-1:0] inject_mask;

    task automatic inject_error(input logic [AddrWidth-1:0] addr, input logic [Width-1:0] mask);
      inject_addr = addr;
      inject_mask = mask;
      inject_requests++;
    endtask
`endif

    always_ff @(posedge clk_i) begin
`ifndef SYNTHESIS
      if (inject_applied_q != inject_requests) begin
        memory_q[inject_addr] <= memory_q[inject_addr] ^ inject_mask;
        inject_applied_q <= inject_requests;
      end
`endif
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  // ASSERTIONS
  if (Depth < 2) begin : g_depth_check
    $error("cb_ram_1r1w needs a depth of at least two");
  end

  // The enables come from reset logic, which may hold any value at the first
  // edge of a reset whose synchronizer started low, so the checks wait for it.
  write_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Depth);

  read_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Depth);

  known_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(waddr_i));

  known_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i));

endmodule
