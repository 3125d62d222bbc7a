// Entry pool that keeps allocation order per AXI ID as linked lists.
module cb_port_order #(
    parameter  int unsigned Entries  = 64,
    parameter  int unsigned IdWidth  = 8,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             alloc_i,
    input  logic [ IdWidth-1:0]              alloc_id_i,
    input  logic [ IdWidth-1:0]              stay_id_i,      // alloc_id_i of the next cycle
    input  logic [ IdWidth-1:0]              pop_id_i,       // the same after a pop
    input  logic                             pop_i,          // the address queue pops its head
    output logic                             free_o,
    output logic [IdxWidth-1:0]              alloc_idx_o,
    input  logic                             release_i,
    input  logic [IdxWidth-1:0]              release_idx_i,
    output logic [ Entries-1:0]              valid_o,
    output logic [ Entries-1:0]              head_o,
    output logic [ Entries-1:0][IdWidth-1:0] id_o
);

  localparam int unsigned CountWidth = $clog2(Entries + 1);

  logic [ Entries-1:0]               valid_q;
  logic [ Entries-1:0]               head_q;
  logic [ Entries-1:0]               tail_q;
  logic [ Entries-1:0][IdxWidth-1:0] prev_q;  // the entry ahead, for an entry that is not a head
  logic [ Entries-1:0][ IdWidth-1:0] id_q;
  logic                              release_q;
  logic [IdxWidth-1:0]               release_idx_q;
  logic [ Entries-1:0]               released;
  logic [ Entries-1:0]               promote;

  // FREE ENTRY
  // The lowest free entry is offered from a register, found a cycle ahead. Both
  // outcomes of this cycle's allocation are searched, so it only picks one.
  logic [ Entries-1:0]               free_taken;
  logic [IdxWidth-1:0]               free_idx_q;
  logic                              free_valid_q;

  function automatic logic [IdxWidth-1:0] lowest(logic [Entries-1:0] flags);
    lowest = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (flags[entry]) lowest = IdxWidth'(entry);
    end
  endfunction

  always_comb begin
    free_taken = ~valid_q;
    free_taken[free_idx_q] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_idx_q   <= '0;
      free_valid_q <= 1'b1;
    end else begin
      free_idx_q   <= alloc_i ? lowest(free_taken) : lowest(~valid_q);
      free_valid_q <= alloc_i ? |free_taken : |(~valid_q);
    end
  end

  assign alloc_idx_o = free_idx_q;
  assign free_o      = free_valid_q;

  // SAME ID
  // Which entries hold the ID of the next allocation is registered a cycle
  // ahead. The compares are made for both next heads of the address queue,
  // and the late pop and allocation only choose among them.
  logic [Entries-1:0] same_id_q;
  logic [Entries-1:0] stay_match;
  logic [Entries-1:0] pop_match;
  logic               alloc_stay_match;
  logic               alloc_pop_match;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      stay_match[entry] = id_q[entry] == stay_id_i;
      pop_match[entry]  = id_q[entry] == pop_id_i;
    end
    alloc_stay_match = alloc_id_i == stay_id_i;
    alloc_pop_match  = alloc_id_i == pop_id_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_id_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (alloc_i && (alloc_idx_o == IdxWidth'(entry))) begin
          same_id_q[entry] <= pop_i ? alloc_pop_match : alloc_stay_match;
        end else begin
          same_id_q[entry] <= pop_i ? pop_match[entry] : stay_match[entry];
        end
      end
    end
  end

  // TAIL OF THE SAME ID
  // A tail whose release is pending is not linked behind.
  logic [ Entries-1:0] tail_match;
  logic [ Entries-1:0] release_pending;
  logic [IdxWidth-1:0] tail_idx;
  logic                linked;

  always_comb begin
    release_pending = '0;
    release_pending[release_idx_q] = release_q;
    tail_idx = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      tail_match[entry] = valid_q[entry] && tail_q[entry] && same_id_q[entry];
      tail_idx |= tail_match[entry] ? IdxWidth'(entry) : '0;
    end
  end

  assign linked = |(tail_match & ~release_pending);

  // LISTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      prev_q  <= '0;
      id_q    <= '0;
    end else begin
      head_q <= head_q | promote;
      if (release_q) begin
        valid_q[release_idx_q] <= 1'b0;
        head_q[release_idx_q]  <= 1'b0;
        tail_q[release_idx_q]  <= 1'b0;
      end
      if (alloc_i) begin
        valid_q[alloc_idx_o] <= 1'b1;
        head_q[alloc_idx_o]  <= !linked;
        tail_q[alloc_idx_o]  <= 1'b1;
        prev_q[alloc_idx_o]  <= tail_idx;
        id_q[alloc_idx_o]    <= alloc_id_i;
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          if (tail_match[entry]) tail_q[entry] <= 1'b0;
        end
      end
    end
  end

  // RELEASE
  // A release reaches the lists a cycle later, from a register, because the release
  // index comes late from an arbiter and every entry reads it. Until then the outputs
  // show the entry gone and its successor, whose predecessor matches, as the head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q     <= 1'b0;
      release_idx_q <= '0;
    end else begin
      release_q     <= release_i;
      release_idx_q <= release_idx_i;
    end
  end

  always_comb begin
    released = '0;
    released[release_idx_q] = release_q;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      promote[entry] = release_q && valid_q[entry] && !head_q[entry] &&
          (prev_q[entry] == release_idx_q);
    end
  end

  assign valid_o = valid_q & ~released;
  assign head_o  = (head_q | promote) & ~released;
  assign id_o    = id_q;

  // ASSERTIONS
  logic [CountWidth-1:0] valid_count;
  logic [CountWidth-1:0] head_count;
  logic [CountWidth-1:0] tail_count;

  always_comb begin
    valid_count = '0;
    head_count  = '0;
    tail_count  = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      valid_count += CountWidth'(valid_q[entry]);
      head_count += CountWidth'(head_q[entry]);
      tail_count += CountWidth'(tail_q[entry]);
    end
  end

  alloc_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_o);

  offer_is_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_o |-> !valid_q[alloc_idx_o]);

  // Only the entry released in the previous cycle can be free and not offered.
  no_free_entry_lost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_o |-> $countones(~valid_q) <= 1);

  one_tail_per_id_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> $onehot0(tail_match));

  logic [Entries-1:0] id_match;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      id_match[entry] = id_q[entry] == alloc_id_i;
    end
  end

  early_id_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> ((same_id_q ^ id_match) & valid_q) == '0);

  release_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> valid_o[release_idx_i] && head_o[release_idx_i]);

  flags_need_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((head_q | tail_q) & ~valid_q) == '0);

  // A waiting entry always has its predecessor in the pool, of the same ID.
  for (genvar entry = 0; entry < Entries; entry++) begin : g_prev_check
    predecessor_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[entry] && !head_q[entry] |->
        valid_q[prev_q[entry]] && id_q[prev_q[entry]] == id_q[entry]);
  end

  one_promotion_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(promote));

  // Every list has exactly one head and one tail.
  heads_match_tails_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_count == tail_count);

  lists_cover_entries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_count == '0) == (head_count == '0));

  successor_not_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i && linked |=> !head_q[$past(
      alloc_idx_o
  )]);

endmodule
