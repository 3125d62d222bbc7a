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
  logic [ Entries-1:0]               has_next_q;
  logic [ Entries-1:0][IdxWidth-1:0] next_q;
  logic [ Entries-1:0][ IdWidth-1:0] id_q;

  // FREE ENTRY
  // The lowest free entry is offered from a register, found a cycle ahead,
  // because a search behind the valid flops fed the whole list update and
  // missed the clock. The search leaves out the entry released in the same
  // cycle, which is offered a cycle later, so the release arbiter of the
  // reorder buffer stays off this path too.
  logic [ Entries-1:0]               alloc_onehot;
  logic [ Entries-1:0]               free_next;
  logic [IdxWidth-1:0]               free_idx_q;
  logic                              free_valid_q;
  logic [IdxWidth-1:0]               lowest_free;

  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[free_idx_q] = alloc_i;
  end

  assign free_next = ~valid_q & ~alloc_onehot;

  always_comb begin
    lowest_free = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (free_next[entry]) lowest_free = IdxWidth'(entry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_idx_q   <= '0;
      free_valid_q <= 1'b1;
    end else begin
      free_idx_q   <= lowest_free;
      free_valid_q <= |free_next;
    end
  end

  assign alloc_idx_o = free_idx_q;
  assign free_o      = free_valid_q;

  // TAIL OF THE SAME ID
  // An entry released in this cycle is no longer a tail to link behind.
  logic [Entries-1:0] tail_match;
  logic               linked;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      tail_match[entry] = valid_q[entry] && tail_q[entry] && (id_q[entry] == alloc_id_i) &&
          !(release_i && (release_idx_i == IdxWidth'(entry)));
    end
  end

  assign linked = |tail_match;

  // LISTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      has_next_q <= '0;
      next_q     <= '0;
      id_q       <= '0;
    end else begin
      if (release_i) begin
        valid_q[release_idx_i]    <= 1'b0;
        head_q[release_idx_i]     <= 1'b0;
        tail_q[release_idx_i]     <= 1'b0;
        has_next_q[release_idx_i] <= 1'b0;
        if (has_next_q[release_idx_i]) begin
          head_q[next_q[release_idx_i]] <= 1'b1;
        end
      end
      if (alloc_i) begin
        valid_q[alloc_idx_o]    <= 1'b1;
        head_q[alloc_idx_o]     <= !linked;
        tail_q[alloc_idx_o]     <= 1'b1;
        has_next_q[alloc_idx_o] <= 1'b0;
        id_q[alloc_idx_o]       <= alloc_id_i;
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          if (tail_match[entry]) begin
            tail_q[entry]     <= 1'b0;
            has_next_q[entry] <= 1'b1;
            next_q[entry]     <= alloc_idx_o;
          end
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign head_o  = head_q;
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

  release_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> valid_q[release_idx_i] && head_q[release_idx_i]);

  flags_need_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((head_q | tail_q | has_next_q) & ~valid_q) == '0);

  tail_has_no_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tail_q & has_next_q) == '0);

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
