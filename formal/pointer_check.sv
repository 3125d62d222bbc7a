// Forward and reverse pointers of one slice form a bijection, and no line is placed twice.
module pointer_check
  import cb_pkg::*;
#(
    parameter int unsigned Sets      = 4,
    parameter int unsigned Ways      = 2,
    parameter int unsigned Clusters  = 2,
    parameter int unsigned Lines     = 2,  // per cluster
    parameter int unsigned TagCodeW  = 68,
    parameter int unsigned RptrCodeW = 24
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  quiet_i,  // no write in flight
    // verilator lint_off UNUSEDSIGNAL
    // The check bits are not read.
    input logic [NumSkews-1:0][Sets-1:0][Ways-1:0][TagCodeW-1:0] tag_code_i,
    input logic [Clusters-1:0][Lines-1:0][RptrCodeW-1:0]         rptr_code_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Entries = NumSkews * Sets * Ways;
  localparam int unsigned DataLines = Clusters * Lines;
  localparam int unsigned OffsetW = $clog2(Lines);

  // DECODED STATE
  cb_tag_entry_t [Entries-1:0]   entry;
  cb_tag_loc_t   [Entries-1:0]   entry_loc;
  cb_rptr_t      [DataLines-1:0] rptr;
  line_idx_t     [DataLines-1:0] rptr_line;

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_skew
    for (genvar set = 0; set < Sets; set++) begin : g_set
      for (genvar way = 0; way < Ways; way++) begin : g_way
        localparam int unsigned Index = (skew * Sets + set) * Ways + way;
        assign entry[Index] = cb_tag_entry_t'(tag_code_i[skew][set][way]);
        assign entry_loc[Index] = '{skew: 1'(skew), set: set_t'(set), way: way_t'(way)};
      end
    end
  end

  for (genvar cluster = 0; cluster < Clusters; cluster++) begin : g_cluster
    for (genvar line = 0; line < Lines; line++) begin : g_line
      localparam int unsigned Index = cluster * Lines + line;
      assign rptr[Index] = cb_rptr_t'(rptr_code_i[cluster][line]);
      assign rptr_line[Index] = line_idx_t'((cluster << LineInClusterW) | line);
    end
  end

  function automatic logic fwd_in_range(line_idx_t line);
    return 32'(line[LineIdxW-1:LineInClusterW]) < Clusters &&
        32'(line[LineInClusterW-1:0]) < Lines;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Only the cluster and the offset bits that a cluster holds are read.
  function automatic int unsigned data_index(line_idx_t line);
    return 32'(line[LineIdxW-1:LineInClusterW]) * Lines + 32'(line[OffsetW-1:0]);
  endfunction

  function automatic int unsigned entry_index(cb_tag_loc_t loc);
    return (32'(loc.skew) * Sets + 32'(loc.set)) * Ways + 32'(loc.way);
  endfunction

  function automatic logic loc_in_range(cb_tag_loc_t loc);
    return 32'(loc.set) < Sets && 32'(loc.way) < Ways;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // FORWARD POINTERS
  // A valid tag points at a line whose reverse pointer names the tag.
  for (genvar index = 0; index < Entries; index++) begin : g_forward
    logic holds;

    assign holds = !entry[index].valid || (fwd_in_range(entry[index].fwd) &&
        rptr[data_index(entry[index].fwd)].valid &&
        rptr[data_index(entry[index].fwd)].loc == entry_loc[index]);

    forward_pointer_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !quiet_i || holds);
  end

  // REVERSE POINTERS
  for (genvar index = 0; index < DataLines; index++) begin : g_reverse
    logic holds;

    assign holds = !rptr[index].valid || (loc_in_range(rptr[index].loc) &&
        entry[entry_index(rptr[index].loc)].valid &&
        entry[entry_index(rptr[index].loc)].fwd == rptr_line[index]);

    reverse_pointer_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !quiet_i || holds);
  end

  // ONE PLACEMENT PER LINE
  // Tags of both epochs count, so a relocated line must leave its old place.
  for (genvar first = 0; first < Entries; first++) begin : g_first
    logic [Entries-1:0] same_line;

    for (genvar second = 0; second < Entries; second++) begin : g_second
      if (second > first) begin : g_pair
        assign same_line[second] = entry[second].valid &&
            entry[second].line == entry[first].line;
      end else begin : g_none
        assign same_line[second] = 1'b0;
      end
    end

    placed_once_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !quiet_i || !entry[first].valid || same_line == '0);
  end

endmodule
