// Posted tag writes, retired in order, searchable by location and by set.
module cb_tag_wbuf
  import cb_pkg::*;
#(
    parameter int unsigned Depth = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    parameter int unsigned Lanes = 2,
    parameter int unsigned Probes = NumSkews,
    localparam int unsigned SlotWidth = $clog2(Depth)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // a lower lane is older than a higher one in the same cycle
    input  logic          [     Lanes-1:0] push_i,
    input  cb_tag_loc_t   [     Lanes-1:0] push_loc_i,
    input  cb_tag_entry_t [     Lanes-1:0] push_entry_i,
    input  logic                           pop_i,
    output logic                           head_valid_o,
    output cb_tag_loc_t                    head_loc_o,
    output cb_tag_entry_t                  head_entry_o,
    output logic          [CountWidth-1:0] count_o,
    // youngest pending write to one location
    input  cb_tag_loc_t                    find_loc_i,
    output logic                           find_hit_o,
    output cb_tag_entry_t                  find_entry_o,
    // any pending write to one set per probe
    input  logic          [    Probes-1:0] probe_skew_i,
    input  set_t          [    Probes-1:0] probe_set_i,
    output logic          [    Probes-1:0] probe_hit_o
);

  cb_tag_loc_t   loc_q   [Depth];
  cb_tag_entry_t entry_q [Depth];
  cb_tag_loc_t   loc_d   [Depth];
  cb_tag_entry_t entry_d [Depth];
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] base;
  logic [CountWidth-1:0] slot_next;
  logic [Depth-1:0] occupied;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      occupied[slot] = (CountWidth'(slot) < count_q);
    end
  end

  // SHIFT AND APPEND
  // Entries stay in age order with the oldest at slot 0, so the youngest match
  // of a search is the highest matching slot.
  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (pop_i && slot + 1 < Depth) begin
        loc_d[slot]   = loc_q[slot+1];
        entry_d[slot] = entry_q[slot+1];
      end else begin
        loc_d[slot]   = loc_q[slot];
        entry_d[slot] = entry_q[slot];
      end
    end

    base      = count_q - CountWidth'(pop_i);
    slot_next = base;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (push_i[lane]) begin
        loc_d[SlotWidth'(slot_next)]   = push_loc_i[lane];
        entry_d[SlotWidth'(slot_next)] = push_entry_i[lane];
        slot_next = slot_next + 1'b1;
      end
    end

    count_d = slot_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      loc_q[slot]   <= loc_d[slot];
      entry_q[slot] <= entry_d[slot];
    end
  end

  assign head_valid_o = (count_q != '0);
  assign head_loc_o   = loc_q[0];
  assign head_entry_o = entry_q[0];
  assign count_o      = count_q;

  // SEARCHES
  always_comb begin
    find_hit_o   = 1'b0;
    find_entry_o = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (occupied[slot] && loc_q[slot] == find_loc_i) begin
        find_hit_o   = 1'b1;
        find_entry_o = entry_q[slot];
      end
    end
  end

  always_comb begin
    probe_hit_o = '0;
    for (int unsigned probe = 0; probe < Probes; probe++) begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (occupied[slot] && loc_q[slot].skew == probe_skew_i[probe] &&
            loc_q[slot].set == probe_set_i[probe]) begin
          probe_hit_o[probe] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  pop_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) - 32'(pop_i) + 32'($countones(push_i)) <= Depth);

  count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);

endmodule
