// Posted tag writes, retired in order, searchable by location and by set.
module cb_tag_wbuf
  import cb_pkg::*;
#(
    parameter int unsigned Depth = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    parameter int unsigned Lanes = 2,
    parameter int unsigned Probes = NumSkews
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
    output logic          [CountWidth-1:0] count_o,       // staged writes included
    // youngest pending write to one location, answered in the next cycle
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
  logic [CountWidth-1:0] slot_next;
  logic [Depth-1:0] occupied;

  // STAGE
  // A push waits here for one cycle and is appended from the register, so that
  // no search result reaches the slot enables in the cycle it is formed.
  // Searches take the stage as younger than every slot.
  logic          [Lanes-1:0] stage_valid_q;
  cb_tag_loc_t   [Lanes-1:0] stage_loc_q;
  cb_tag_entry_t [Lanes-1:0] stage_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_loc_q   <= push_loc_i;
    stage_entry_q <= push_entry_i;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      occupied[slot] = (CountWidth'(slot) < count_q);
    end
  end

  // SHIFT AND APPEND
  // Entries stay in age order with the oldest at slot 0, so the youngest match
  // of a search is the highest matching slot. The retirement comes from an
  // invalidation read late in the cycle, so every slot's next value is formed
  // from registers both with and without a retirement, and the pop only picks
  // one of the two.
  logic [Lanes-1:0][CountWidth-1:0] place;  // slot of each staged write if none retires
  cb_tag_loc_t keep_loc[Depth];
  cb_tag_entry_t keep_entry[Depth];
  cb_tag_loc_t shift_loc[Depth];
  cb_tag_entry_t shift_entry[Depth];

  always_comb begin
    slot_next = count_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      place[lane] = slot_next;
      if (stage_valid_q[lane]) slot_next = slot_next + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      keep_loc[slot]    = loc_q[slot];
      keep_entry[slot]  = entry_q[slot];
      shift_loc[slot]   = loc_q[(slot+1)%Depth];
      shift_entry[slot] = entry_q[(slot+1)%Depth];
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (stage_valid_q[lane] && place[lane] == CountWidth'(slot)) begin
          keep_loc[slot]   = stage_loc_q[lane];
          keep_entry[slot] = stage_entry_q[lane];
        end
        if (stage_valid_q[lane] && place[lane] == CountWidth'(slot + 1)) begin
          shift_loc[slot]   = stage_loc_q[lane];
          shift_entry[slot] = stage_entry_q[lane];
        end
      end
      loc_d[slot]   = pop_i ? shift_loc[slot] : keep_loc[slot];
      entry_d[slot] = pop_i ? shift_entry[slot] : keep_entry[slot];
    end
    count_d = slot_next - CountWidth'(pop_i);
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
  assign count_o      = count_q + CountWidth'($countones(stage_valid_q));

  // SEARCHES
  // The search by location is registered. In the next cycle only the stage is
  // compared again, because it then holds every write posted since the search,
  // and a match there is younger than the registered one.
  logic find_hit;
  cb_tag_entry_t find_entry;
  logic find_hit_q;
  cb_tag_loc_t find_loc_q;
  cb_tag_entry_t find_entry_q;

  always_comb begin
    find_hit   = 1'b0;
    find_entry = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (occupied[slot] && loc_q[slot] == find_loc_i) begin
        find_hit   = 1'b1;
        find_entry = entry_q[slot];
      end
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (stage_valid_q[lane] && stage_loc_q[lane] == find_loc_i) begin
        find_hit   = 1'b1;
        find_entry = stage_entry_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      find_hit_q <= 1'b0;
    end else begin
      find_hit_q <= find_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    find_loc_q   <= find_loc_i;
    find_entry_q <= find_entry;
  end

  always_comb begin
    find_hit_o   = find_hit_q;
    find_entry_o = find_entry_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (stage_valid_q[lane] && stage_loc_q[lane] == find_loc_q) begin
        find_hit_o   = 1'b1;
        find_entry_o = stage_entry_q[lane];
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
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (stage_valid_q[lane] && stage_loc_q[lane].skew == probe_skew_i[probe] &&
            stage_loc_q[lane].set == probe_set_i[probe]) begin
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
      32'(count_o) - 32'(pop_i) + 32'($countones(push_i)) <= Depth);

  count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth);

  staged_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= Depth);

endmodule
