// Commit stage registers of one slice: K0 capture, K1 commit and the K register into D1.
module cb_mshr_k
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned TgtW = (Targets > 1) ? $clog2(Targets) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               hold_back_i,
    // K0
    input  cb_pipe_t                           t3_i,
    input  logic                [ Entries-1:0] valid_i,
    input  logic                [ Entries-1:0] active_i,
    input  line_addr_t          [ Entries-1:0] line_i,
    input  mshr_vic_e           [ Entries-1:0] vic_i,
    input  line_addr_t          [ Entries-1:0] vic_line_i,
    input  strb_t               [ Entries-1:0] mask_i,
    input  logic                               wb_match_i,
    input  wb_id_t                             wb_match_id_i,
    input  logic                               decl_hit_i,
    input  logic                               line_ok_i,
    output cb_wd_rd_t                          wd_rd_o,
    input  line_t                              wd_rd_data_i,
    input  logic                               wd_rd_uncorr_i,
    // K1, to the decision
    output logic                               k1_valid_o,
    output cb_pipe_t                           k1_o,
    output logic                [ Entries-1:0] fill_match_o,
    output logic                [ Entries-1:0] vic_match_o,
    output logic                               wb_match_o,
    output wb_id_t                             wb_match_id_o,
    output logic                               decl_o,
    output logic                               line_ok_o,
    output logic                               same_line_o,
    output logic                               prev_alloc_o,
    output logic                [    IdxW-1:0] prev_idx_o,
    output logic                               prev_sae_o,
    output line_addr_t                         prev_sae_line_o,
    output logic                               retry_ahead_o,
    output pid_t                               retry_pid_o,
    output logic                               maint_block_o,
    // K1, the decision
    input  logic                               is_request_i,
    input  logic                               stale_i,
    input  k_act_e                             act_i,
    input  retry_e                             retry_cause_i,
    input  logic                               alloc_new_i,
    input  logic                [    IdxW-1:0] new_idx_i,
    input  logic                [    IdxW-1:0] match_idx_i,
    input  logic                [    TgtW-1:0] next_target_i,
    input  logic                               any_fill_match_i,
    input  logic                               merge_write_i,
    // Only the claimed line and its victim flag are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cb_alloc_rsp_t                      alloc_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    // K1, what the commit does
    output logic                               commit_k1_o,
    output logic                [    IdxW-1:0] inst_idx_o,
    output logic                               part_pop_o,      // one cycle after K1
    output pid_t                               part_pop_pid_o,
    output logic                               part_alloc_o,
    output logic                               part_retry_o,
    output logic                               k1_wbuf_read_o,
    output logic                               k1_fill_read_o,
    output logic                [    IdxW-1:0] k1_buf_idx_o,
    output logic                               k1_write_o,
    output logic                [    IdxW-1:0] k1_write_idx_o,
    output strb_t                              k1_held_mask_o,
    output strb_t                              k1_inst_mask_o,
    // writeback entries
    input  logic                               take_any_i,
    input  logic                               maint_wb_take_i,
    input  logic                               reloc_wb_take_i,
    output logic                               wb_reserve_o,
    output logic                               wb_resolve_o,
    output logic                               wb_release_o,
    output logic                               sae_commit_o,
    // commit message and wake, one cycle after K1
    input  logic                [NumParts-1:0] wake_i,
    output cb_commit_t                         commit_o,
    output pid_t                               hit_pid_o,
    output pid_t                               miss_pid_o,
    output logic                [NumParts-1:0] wake_o,
    output logic                               hit_o,
    output logic                               miss_o,
    // D1
    input  line_t                              d1_line_i,
    input  line_words_t                        d1_bad_i,
    output cb_pipe_t                           k_o,
    output logic                               d1_lost_o,
    output logic                [    IdxW-1:0] d1_idx_o,
    output logic                [    TgtW-1:0] d1_tgt_o,
    output strb_t                              d1_new_bytes_o,
    output logic                               d1_alloc_o,
    output logic                [ Entries-1:0] d1_new_o         // d1_idx_o one-hot
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  logic advance;
  logic commit_k1;

  assign advance = !hold_back_i;

  // K0 MATCH
  logic [Entries-1:0] k0_fill_match;
  logic [Entries-1:0] k0_vic_match;

  for (genvar i = 0; i < Entries; i++) begin : gen_k0_match
    assign k0_fill_match[i] = valid_i[i] && active_i[i] && (line_i[i] == t3_i.op.line);
    assign k0_vic_match[i] = valid_i[i] && (vic_i[i] == VicSend || vic_i[i] == VicWaitB) &&
        (vic_line_i[i] == t3_i.op.line);
  end

  always_comb begin
    wd_rd_o = '0;
    wd_rd_o.valid = t3_i.valid && (t3_i.op.kind == OpWrite || t3_i.op.kind == OpStash);
    wd_rd_o.port = t3_i.op.port;
    wd_rd_o.slot = t3_i.op.wslot;
  end

  // K0 -> K1 REGISTERS
  // K1 decides on state sampled at K0, corrected for the one op ahead of it
  // (now in D1), whose allocation or SAE entry the K0 match could not see.
  cb_pipe_t k1_q;
  logic k1_valid_q;
  logic k1_fresh_q;  // write data arrives this cycle
  line_t k1_wdata_q;
  logic k1_wd_lost_q;
  logic prev_alloc_q;
  logic [IdxW-1:0] prev_idx_q;
  logic prev_sae_q;
  line_addr_t prev_sae_line_q;
  logic prev_maint_wait_q;  // the op ahead is a maintenance op that waits on its line
  logic k1_maint_match_q;
  logic maint_wait_q;
  line_addr_t maint_line_q;
  logic sae_commit;
  logic maint_wait_set;
  logic maint_wait_clear;

  // verilator lint_off UNUSEDSIGNAL
  cb_op_t op;  // the old tag location is not used here
  // verilator lint_on UNUSEDSIGNAL

  assign op = k1_q.op;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      k1_valid_q        <= 1'b0;
      k1_fresh_q        <= 1'b0;
      prev_alloc_q      <= 1'b0;
      prev_sae_q        <= 1'b0;
      prev_maint_wait_q <= 1'b0;
    end else begin
      k1_fresh_q <= 1'b0;
      if (advance) begin
        k1_valid_q        <= t3_i.valid;
        k1_fresh_q        <= t3_i.valid;
        prev_alloc_q      <= commit_k1 && alloc_new_i;
        prev_sae_q        <= commit_k1 && sae_commit;
        prev_maint_wait_q <= maint_wait_set;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (k1_fresh_q) begin
      k1_wdata_q   <= wd_rd_data_i;
      k1_wd_lost_q <= wd_rd_uncorr_i;
    end
    if (advance) begin
      k1_q             <= t3_i;
      fill_match_o     <= k0_fill_match;
      vic_match_o      <= k0_vic_match;
      wb_match_o       <= wb_match_i;
      wb_match_id_o    <= wb_match_id_i;
      decl_o           <= decl_hit_i;
      line_ok_o        <= line_ok_i;
      same_line_o      <= k1_valid_q && (op.line == t3_i.op.line);
      k1_maint_match_q <= maint_wait_q && (maint_line_q == t3_i.op.line);
      prev_idx_q       <= new_idx_i;
      prev_sae_line_q  <= k1_q.sae_line;
    end
  end

  assign k1_valid_o = k1_valid_q;
  assign k1_o = k1_q;
  assign prev_alloc_o = prev_alloc_q;
  assign prev_idx_o = prev_idx_q;
  assign prev_sae_o = prev_sae_q;
  assign prev_sae_line_o = prev_sae_line_q;

  // MAINTENANCE WAIT
  // Once an op by address has retried on its line, requests that miss on that
  // line retry behind it, so no new MSHR or write can keep the line busy. The
  // op behind the retrying one is covered by its registered line compare.
  assign maint_wait_set = commit_k1 && op.kind == OpMaintAddr && act_i == ActRetry;
  assign maint_wait_clear = commit_k1 && op.kind == OpMaintAddr && act_i != ActRetry;
  assign maint_block_o = k1_maint_match_q || (prev_maint_wait_q && same_line_o);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      maint_wait_q <= 1'b0;
      maint_line_q <= '0;
    end else begin
      if (maint_wait_set) begin
        maint_wait_q <= 1'b1;
        maint_line_q <= op.line;
      end else if (maint_wait_clear) begin
        maint_wait_q <= 1'b0;
      end
    end
  end

  // K1 COMMIT
  logic is_write;
  logic wd_lost;
  line_t wdata;
  logic [IdxW-1:0] inst_idx;
  logic is_maint;
  logic lost_view;  // the op in D1 drops bytes that the masks still show

  assign commit_k1 = advance && k1_valid_q;
  assign is_write = op.kind == OpWrite || op.kind == OpStash;
  assign wd_lost = is_write && (k1_fresh_q ? wd_rd_uncorr_i : k1_wd_lost_q);
  assign wdata = k1_fresh_q ? wd_rd_data_i : k1_wdata_q;
  assign inst_idx = IdxW'(op.mshr);
  assign is_maint = op.kind == OpMaintAddr || op.kind == OpMaintLine;

  assign commit_k1_o = commit_k1;
  assign inst_idx_o = inst_idx;
  assign part_alloc_o = commit_k1 && alloc_new_i;
  assign part_retry_o = commit_k1 && is_request_i && !stale_i && act_i == ActRetry;

  // DRAW POP
  // The stream pops the draw of an allocating miss a cycle after K1, from
  // these flops, so hold_back goes no further than this register. Until then
  // the slice shows K1 the draw that follows the pending one.
  logic part_pop_q;
  pid_t part_pop_pid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      part_pop_q     <= 1'b0;
      part_pop_pid_q <= '0;
    end else begin
      part_pop_q     <= commit_k1 && act_i == ActAlloc;
      part_pop_pid_q <= op.pid;
    end
  end

  assign part_pop_o = part_pop_q;
  assign part_pop_pid_o = part_pop_pid_q;

  // The crossbar sees the commit and the wake a cycle after K1, so its
  // generation count is a cycle late for the op right behind a retry. That op
  // is made stale from the registered retry instead. The hit and miss events
  // leave with the commit, so a checker sees both in one cycle.
  cb_commit_t commit;
  cb_commit_t commit_q;
  logic k1_hit;
  logic k1_miss;

  always_comb begin
    commit = '0;
    commit.valid = commit_k1 && is_request_i && !stale_i;
    commit.pid = op.pid;
    commit.retry = act_i == ActRetry;
    commit.cause = retry_cause_i;
  end

  assign k1_hit = commit_k1 && is_request_i && !stale_i &&
      (act_i == ActReadHit || act_i == ActWriteHit || (act_i == ActMerge && !alloc_new_i));
  assign k1_miss = commit_k1 && is_request_i && !stale_i && (alloc_new_i || act_i == ActTagErr);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
      wake_o   <= '0;
      hit_o    <= 1'b0;
      miss_o   <= 1'b0;
    end else begin
      commit_q <= commit;
      wake_o   <= wake_i;
      hit_o    <= k1_hit;
      miss_o   <= k1_miss;
    end
  end

  assign commit_o = commit_q;
  assign hit_pid_o = commit_q.pid;
  assign miss_pid_o = commit_q.pid;
  assign retry_ahead_o = commit_q.valid && commit_q.retry;
  assign retry_pid_o = commit_q.pid;

  // LINE BUFFER ACCESS
  // The masks that K1 reads leave out the bytes that the op in D1 drops.
  strb_t held_mask;
  strb_t inst_mask;

  assign held_mask = mask_i[match_idx_i] &
      ((lost_view && d1_idx_o == match_idx_i) ? ~d1_new_bytes_o : '1);
  assign inst_mask = mask_i[inst_idx] &
      ((lost_view && d1_idx_o == inst_idx) ? ~d1_new_bytes_o : '1);

  assign k1_wbuf_read_o = k1_valid_q &&
      (op.kind == OpInstall || (is_request_i && op.kind != OpRead && any_fill_match_i));
  assign k1_fill_read_o = k1_valid_q && op.kind == OpInstall;
  assign k1_buf_idx_o = (op.kind == OpInstall) ? inst_idx : match_idx_i;
  assign k1_write_o = k1_valid_q &&
      ((act_i == ActMerge && merge_write_i) || (alloc_new_i && op.kind != OpRead));
  assign k1_write_idx_o = alloc_new_i ? new_idx_i : match_idx_i;
  assign k1_held_mask_o = held_mask;
  assign k1_inst_mask_o = inst_mask;

  // WRITEBACK ENTRIES
  // An install carries out its SAE even when dropped. A late relocation
  // takes its own line only if it commits, and otherwise frees its entry. A
  // maintenance op that does no D work gives its entry back here.
  assign sae_commit = k1_q.sae && (op.kind == OpInstall || act_i == ActReloc);
  assign sae_commit_o = sae_commit;
  assign wb_reserve_o = take_any_i || maint_wb_take_i || reloc_wb_take_i;
  assign wb_resolve_o = commit_k1 &&
      (op.kind == OpInstall || (op.kind == OpReloc && op.wb_valid));
  assign wb_release_o = commit_k1 && is_maint && op.wb_valid && act_i != ActMaint;

  // K REGISTER (D1 input)
  logic k_valid_q;
  k_act_e k_act_q;
  cb_pipe_t k_payload_q;
  logic d1_lost_q;  // a write into an MSHR whose data came back lost
  logic [IdxW-1:0] d1_idx_q;
  logic [TgtW-1:0] d1_tgt_q;
  strb_t d1_new_bytes_q;
  logic d1_alloc_q;
  logic [Entries-1:0] d1_new_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      k_valid_q  <= 1'b0;
      k_act_q    <= ActNone;
      d1_lost_q  <= 1'b0;
      d1_alloc_q <= 1'b0;
      d1_new_q   <= '0;
    end else if (advance) begin
      k_valid_q  <= k1_valid_q && act_i != ActNone;
      k_act_q    <= act_i;
      d1_lost_q  <= k1_valid_q && wd_lost && (act_i == ActMerge || act_i == ActAlloc ||
                                              act_i == ActReadThru);
      d1_alloc_q <= k1_valid_q && alloc_new_i;
      d1_new_q   <= (k1_valid_q && alloc_new_i) ? (Entries'(1) << new_idx_i) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      k_payload_q <= k1_q;
      k_payload_q.retry <= retry_cause_i;
      k_payload_q.kmshr <= alloc_new_i ? mshr_id_t'(new_idx_i) :
          (op.kind == OpInstall ? mshr_id_t'(inst_idx) : mshr_id_t'(match_idx_i));
      k_payload_q.aline <= alloc_rsp_i.line;
      k_payload_q.avictim <= alloc_rsp_i.victim;
      k_payload_q.wdata <= wdata;
      k_payload_q.wd_lost <= wd_lost;
      k_payload_q.op.dirty <= (op.kind == OpInstall) ? (|inst_mask) : op.dirty;
      d1_idx_q <= alloc_new_i ? new_idx_i : match_idx_i;
      d1_tgt_q <= alloc_new_i ? '0 : next_target_i;
      d1_new_bytes_q <= alloc_new_i ? op.mask : (op.mask & ~held_mask);
    end
  end

  always_comb begin
    k_o = k_payload_q;
    k_o.valid = k_valid_q;
    k_o.act = k_act_q;
    k_o.poison = '0;
    if (k_payload_q.op.kind == OpInstall) begin
      k_o.wdata  = d1_line_i;
      k_o.poison = d1_bad_i;
    end
  end

  assign lost_view = k_valid_q && d1_lost_q;
  assign d1_lost_o = advance && lost_view;
  assign d1_idx_o = d1_idx_q;
  assign d1_tgt_o = d1_tgt_q;
  assign d1_new_bytes_o = d1_new_bytes_q;
  assign d1_alloc_o = k_valid_q && d1_alloc_q;
  assign d1_new_o = k_valid_q ? d1_new_q : '0;

  // ASSERTIONS
  commit_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) commit_q.valid |-> $past(
      commit_k1 && is_request_i
  ));

  maint_wait_one_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      maint_wait_set && maint_wait_q |-> op.line == maint_line_q);

  d1_new_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      d1_new_o == (d1_alloc_o ? (Entries'(1) << d1_idx_o) : '0));

  lost_only_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      lost_view |-> k_payload_q.op.kind == OpWrite || k_payload_q.op.kind == OpStash);

endmodule
