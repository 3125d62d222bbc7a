// Single-port RAM with registered read data that holds until the next read.
module cb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned Copies = 1  // equal copies of the controls, each for a group of columns
) (
    input  logic                                 clk_i,
    input  logic [Copies-1:0]                    req_i,
    input  logic [Copies-1:0]                    we_i,
    input  logic [Copies-1:0][$clog2(Depth)-1:0] addr_i,
    input  logic [ Width-1:0]                    wdata_i,
    output logic [ Width-1:0]                    rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  // MACRO TABLE
  // Must match the instances in cb_ram_sp_macro. Areas are footprints with the 2 um
  // placement halo, in 1/1000 um2, so that many small tiles are not preferred.
  localparam int unsigned MacroCount = 8;

  // These functions run only at elaboration, so they are left out of coverage.
  // verilator coverage_off
  function automatic int unsigned macro_depth(int unsigned macro);
    case (macro)
      0: return 2048;
      1, 2, 3, 4, 5: return 256;
      6: return 128;
      default: return 512;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      0: return 39;
      1: return 256;
      2: return 128;
      3, 6: return 64;
      4: return 34;
      5: return 32;
      default: return 8;
    endcase
  endfunction

  function automatic longint unsigned macro_area(int unsigned macro);
    case (macro)
      0: return 4150698;
      1: return 3278000;
      2: return 1823360;
      3: return 953120;
      4: return 594780;
      5: return 568560;
      6: return 530432;
      default: return 376280;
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

    logic [Cols*TileWidth-1:0]                    wdata_padded;
    logic [Cols*TileWidth-1:0]                    row_rdata    [RowSlots];
    logic [        Copies-1:0][TileAddrWidth-1:0] tile_addr;
    logic [        Copies-1:0][     RowWidth-1:0] addr_row;

    assign wdata_padded = (Cols * TileWidth)'(wdata_i);

    for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
      if (Rows > 1) begin : g_rows
        assign tile_addr[copy] = addr_i[copy][TileAddrWidth-1:0];
        assign addr_row[copy]  = addr_i[copy][AddrWidth-1:TileAddrWidth];
      end else begin : g_one_row
        assign tile_addr[copy] = TileAddrWidth'(addr_i[copy]);
        assign addr_row[copy]  = '0;
      end
    end

    // Column col takes its controls from copy col * Copies / Cols.
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        localparam int unsigned Copy = col * Copies / Cols;

        cb_ram_sp_macro #(
            .Macro    (Macro),
            .TileDepth(TileDepth),
            .TileWidth(TileWidth)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (req_i[Copy] && (addr_row[Copy] == RowWidth'(row))),
            .we_i   (we_i[Copy]),
            .addr_i (tile_addr[Copy]),
            .wdata_i(wdata_padded[col*TileWidth+:TileWidth]),
            .rdata_o(row_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // Spare rows repeat the last one, so a row index never leaves the array.
    for (genvar row = Rows; row < RowSlots; row++) begin : g_spare_row
      assign row_rdata[row] = row_rdata[LastRow];
    end

    // The row of the last read picks the output, so rdata_o holds like a single
    // macro. One row of tiles needs no choice, and no register on the access.
    if (Rows > 1) begin : g_read_row
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i[0] && !we_i[0]) begin
          read_row_q <= addr_row[0];
        end
      end

      assign rdata_o = row_rdata[read_row_q][Width-1:0];
    end else begin : g_one_row_out
      assign rdata_o = row_rdata[0][Width-1:0];
    end

  end else begin : g_model

    // SIMULATION MODEL
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

`ifndef SYNTHESIS
    // ERROR INJECTION
    // A testbench calls inject_error to flip stored bits, as a soft error would. The
    // flip lands at the next clock edge, after any read in that cycle, and a write to
    // the word in that cycle overwrites it. The two counters start equal by their
    // initial values, which exist in simulation only.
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

    // Returns the stored word without a port access, so that a testbench can
    // build a mask from codewords the design wrote.
    function automatic logic [Width-1:0] stored_word(input logic [AddrWidth-1:0] addr);
      return memory_q[addr];
    endfunction
`endif

    always_ff @(posedge clk_i) begin
`ifndef SYNTHESIS
      if (inject_applied_q != inject_requests) begin
        memory_q[inject_addr] <= memory_q[inject_addr] ^ inject_mask;
        inject_applied_q <= inject_requests;
      end
`endif
      if (req_i[0]) begin
        if (we_i[0]) begin
          memory_q[addr_i[0]] <= wdata_i;
        end else begin
          rdata_q <= memory_q[addr_i[0]];
        end
      end
    end

    assign rdata_o = rdata_q;

  end

  // ASSERTIONS
  if (Depth < 2) begin : g_depth_check
    $error("cb_ram_sp needs a depth of at least two");
  end

  address_in_range_a :
  assert property (@(posedge clk_i) req_i[0] |-> 32'(addr_i[0]) < Depth);

  known_controls_a :
  assert property (@(posedge clk_i) req_i[0] |-> !$isunknown({we_i[0], addr_i[0]}));

  copies_agree_a :
  assert property (@(posedge clk_i) req_i == {Copies{req_i[0]}} &&
                   (!req_i[0] || (we_i == {Copies{we_i[0]}} && addr_i == {Copies{addr_i[0]}})));

endmodule
