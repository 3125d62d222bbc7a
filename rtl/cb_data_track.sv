// Ops waiting on a tag invalidation, and declared victim lines.
module cb_data_track
  import cb_pkg::*;
#(
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned TailDepth  = 12,
    parameter  int unsigned TailCycles = 7,
    parameter  int unsigned Watchers   = 5,
    localparam int unsigned PtrW       = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic push_i,
    input logic push_need_rsp_i,  // a tinv was sent with this entry; a miss victim checks its answer
    input logic push_victim_i,  // send a victim message on completion
    input victim_kind_e push_kind_i,
    input mshr_id_t push_mshr_i,
    input wb_id_t push_wb_i,
    input pid_t push_pid_i,
    input logic push_dirty_i,
    input logic push_uncorr_i,
    input line_addr_t push_addr_i,  // SAE victims; a miss victim takes the tag's
    input cb_tag_loc_t push_loc_i,  // tag location named by the reverse pointer
    input line_t push_data_i,
    input logic push_decl_i,
    input line_idx_t push_decl_line_i,
    output logic full_o,
    output logic full_next_o,  // full_o of the next cycle
    input cb_tinv_rsp_t tinv_rsp_i,
    input logic [Watchers-1:0] sae_valid_i,  // SAE installs between K and D3
    input cb_tag_loc_t [Watchers-1:0] sae_loc_i,
    input line_idx_t [Watchers-1:0] sae_dline_i,
    input line_addr_t [Watchers-1:0] sae_addr_i,
    output cb_victim_t victim_o,
    output cb_err_evt_t err_o,
    output logic uncorr_o,
    input line_idx_t [1:0] decl_query_i,
    output logic [1:0] decl_hit_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  typedef struct packed {
    logic         need_rsp;
    logic         got_rsp;
    logic         victim;
    victim_kind_e kind;
    mshr_id_t     mshr;
    wb_id_t       wb;
    pid_t         pid;
    logic         dirty;
    logic         uncorr;
    line_addr_t   addr;
    cb_tag_loc_t  loc;
    logic         match;
    logic         patched;
    logic         decl;
    line_idx_t    decl_line;
  } entry_t;

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned TailW = $clog2(TailCycles + 1);

  entry_t [ Depth-1:0] entry_q;
  logic   [ Depth-1:0] live_q;
  line_t  [ Depth-1:0] data_q;
  logic   [  PtrW-1:0] head_q;
  logic   [  PtrW-1:0] tail_ptr_q;
  logic   [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // SAE TAKEOVER
  // A younger install can pick the victim's tag as its SAE victim and
  // overwrite it before the invalidation reads it, so the invalidation finds
  // another line. That install carries the evicted address, so it is taken
  // from there and the dirty data is still written back once. The install is
  // matched while it is between K and the stage after D3, which covers the
  // race because the request leaves a cycle after D3 and the tag stage
  // answers it two cycles later.
  logic       [Depth-1:0] patch_hit;
  line_addr_t [Depth-1:0] patch_addr;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      patch_hit[i]  = 1'b0;
      patch_addr[i] = '0;
      for (int unsigned j = 0; j < Watchers; j++) begin
        if (live_q[i] && entry_q[i].victim && entry_q[i].kind != VictimSae &&
            entry_q[i].need_rsp && !entry_q[i].patched && sae_valid_i[j] &&
            sae_dline_i[j] == entry_q[i].decl_line && sae_loc_i[j] == entry_q[i].loc) begin
          patch_hit[i]  = 1'b1;
          patch_addr[i] = sae_addr_i[j];
        end
      end
    end
  end

  // RESPONSE MATCH
  // Responses come in request order, so each goes to the oldest entry that
  // still waits for one.
  logic [PtrW-1:0] rsp_slot;
  logic            rsp_slot_found;

  always_comb begin
    logic [PtrW-1:0] slot;
    rsp_slot       = head_q;
    rsp_slot_found = 1'b0;
    slot           = head_q;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (!rsp_slot_found && 32'(i) < 32'(count_q) &&
          entry_q[slot].need_rsp && !entry_q[slot].got_rsp) begin
        rsp_slot       = slot;
        rsp_slot_found = 1'b1;
      end
      slot = next_ptr(slot);
    end
  end

  // COMPLETION
  // The head copy leaves the tag location unread.
  // verilator lint_off UNUSEDSIGNAL
  entry_t head;
  // verilator lint_on UNUSEDSIGNAL
  logic   head_done;
  logic   pop;

  always_comb begin
    head = entry_q[head_q];
    if (tinv_rsp_i.valid && rsp_slot_found && rsp_slot == head_q) begin
      head.got_rsp = 1'b1;
      head.match   = tinv_rsp_i.match && !tinv_rsp_i.uncorr;
      if (!head.patched && head.kind != VictimSae) head.addr = tinv_rsp_i.entry.line;
    end
    if (patch_hit[head_q]) begin
      head.patched = 1'b1;
      head.addr    = patch_addr[head_q];
    end
  end

  assign head_done = (count_q != '0) && (!head.need_rsp || head.got_rsp);
  assign pop       = head_done;

  always_comb begin
    victim_o = '0;
    err_o    = '0;
    uncorr_o = 1'b0;
    if (pop && head.victim) begin
      victim_o.valid = 1'b1;
      victim_o.kind  = head.kind;
      victim_o.mshr  = head.mshr;
      victim_o.wb    = head.wb;
      victim_o.pid   = head.pid;
      victim_o.line  = head.addr;
      victim_o.data  = data_q[head_q];
      if (head.need_rsp && head.kind != VictimSae) begin
        victim_o.dirty  = head.dirty && (head.match || head.patched);
        victim_o.uncorr = head.uncorr || !(head.match || head.patched);
      end else begin
        victim_o.dirty  = head.dirty;
        victim_o.uncorr = head.uncorr;
      end
    end
    // A tag that did not point back at the victim line means the pointers
    // disagreed, so the line is dropped without a writeback and logged.
    if (pop && head.victim && head.kind != VictimSae && head.need_rsp && !head.match &&
        !head.patched) begin
      err_o.valid = 1'b1;
      err_o.kind  = ErrRptr;
      err_o.where = 32'(head.decl_line);
      uncorr_o    = 1'b1;
    end
  end

  // QUEUE
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      entry_q    <= '0;
      live_q     <= '0;
      head_q     <= '0;
      tail_ptr_q <= '0;
      count_q    <= '0;
    end else begin
      if (tinv_rsp_i.valid && rsp_slot_found) begin
        entry_q[rsp_slot].got_rsp <= 1'b1;
        entry_q[rsp_slot].match   <= tinv_rsp_i.match && !tinv_rsp_i.uncorr;
        if (!entry_q[rsp_slot].patched && !patch_hit[rsp_slot] &&
            entry_q[rsp_slot].kind != VictimSae) begin
          entry_q[rsp_slot].addr <= tinv_rsp_i.entry.line;
        end
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        if (patch_hit[i]) begin
          entry_q[i].patched <= 1'b1;
          entry_q[i].addr    <= patch_addr[i];
        end
      end
      if (push_i) begin
        entry_q[tail_ptr_q] <= '{
            need_rsp: push_need_rsp_i,
            got_rsp: 1'b0,
            victim: push_victim_i,
            kind: push_kind_i,
            mshr: push_mshr_i,
            wb: push_wb_i,
            pid: push_pid_i,
            dirty: push_dirty_i,
            uncorr: push_uncorr_i,
            addr: push_addr_i,
            loc: push_loc_i,
            match: 1'b0,
            patched: 1'b0,
            decl: push_decl_i,
            decl_line: push_decl_line_i
        };
        tail_ptr_q <= next_ptr(tail_ptr_q);
      end
      if (pop) begin
        head_q <= next_ptr(head_q);
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        if (push_i && tail_ptr_q == PtrW'(i)) begin
          live_q[i] <= 1'b1;
        end else if (pop && head_q == PtrW'(i)) begin
          live_q[i] <= 1'b0;
        end
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      data_q[tail_ptr_q] <= push_data_i;
    end
  end

  assign full_o = (32'(count_q) == Depth);
  assign full_next_o = (32'(count_q) + 32'(push_i) - 32'(pop) == Depth);

  // DECLARATION TAIL
  // An op that read a tag just before its invalidation is still on its way,
  // so the line stays declared for TailCycles more cycles in which the slice
  // advances. The longest case is an SAE install that picked the tag at T3
  // as the invalidation was requested: it reaches D3 seven cycles later,
  // five after the answer. One more cycle covers the request, which leaves
  // from a register a cycle after its op left D3.
  logic      [TailDepth-1:0]            tail_valid_q;
  line_idx_t [TailDepth-1:0]            tail_line_q;
  logic      [TailDepth-1:0][TailW-1:0] tail_count_q;
  logic      [TailDepth-1:0]            tail_free;
  logic      [TailDepth-1:0]            tail_pick;
  logic                                 tail_push;

  assign tail_push = pop && head.decl;

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned i = 0; i < TailDepth; i++) begin
      tail_free[i] = !tail_valid_q[i];
      tail_pick[i] = tail_free[i] && !taken;
      taken        = taken || tail_free[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q <= '0;
      tail_line_q  <= '0;
      tail_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TailDepth; i++) begin
        if (tail_push && tail_pick[i]) begin
          tail_valid_q[i] <= 1'b1;
          tail_line_q[i]  <= head.decl_line;
          tail_count_q[i] <= TailW'(TailCycles);
        end else if (tail_valid_q[i] && advance_i) begin
          tail_count_q[i] <= tail_count_q[i] - 1'b1;
          if (tail_count_q[i] == TailW'(1)) begin
            tail_valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // DECLARED LINE LOOKUP
  always_comb begin
    decl_hit_o = '0;
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (live_q[i] && entry_q[i].decl && entry_q[i].decl_line == decl_query_i[q]) begin
          decl_hit_o[q] = 1'b1;
        end
      end
      for (int unsigned i = 0; i < TailDepth; i++) begin
        if (tail_valid_q[i] && tail_line_q[i] == decl_query_i[q]) begin
          decl_hit_o[q] = 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) push_i |-> !full_o || pop);

  response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) tinv_rsp_i.valid |-> rsp_slot_found);

  // The tag a victim's reverse pointer names points back at the victim line,
  // unless a younger SAE install took the tag over first.
  victim_pointers_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pop && head.victim && head.kind == VictimMiss && head.need_rsp |-> head.match || head.patched);

  live_matches_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) $countones(live_q) == 32'(count_q));

  tail_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) tail_push |-> |tail_free);
  // verilator lint_on SYNCASYNCNET

endmodule
