// Commit stage, MSHR file, writeback buffer and response merge of one slice.
module cb_mshr
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // pipeline
    input  cb_pipe_t                        t3_i,
    input  logic                            hold_back_i,
    output logic                            rsp_hold_o,
    output cb_pipe_t                        k_o,
    // crossbar
    input  gen_t           [  NumParts-1:0] part_gen_i,
    input  cb_part_cfg_t   [  NumParts-1:0] part_cfg_i,
    output cb_commit_t                      commit_o,
    output logic           [  NumParts-1:0] wake_o,
    output cb_inst_offer_t [  NumParts-1:0] inst_offer_o,
    input  logic           [  NumParts-1:0] inst_take_i,
    output cb_wd_rd_t                       wd_rd_o,
    // maintenance
    output logic                            wb_free_any_o,
    output wb_id_t                          wb_free_id_o,
    input  logic                            maint_wb_take_i,   // a maintenance op took wb_free_id_o
    input  logic                            reloc_wb_take_i,   // a relocation took wb_free_id_o
    output logic                            maint_wb_idle_o,
    output logic           [   MaxMshr-1:0] mshr_valid_o,
    input  line_t                           wd_rd_data_i,
    input  logic                            wd_rd_uncorr_i,  // a word of wd_rd_data_i is lost
    // randomness and placement
    input  logic           [NumStreams-1:0] rand_avail_i,
    input  rand_t          [NumStreams-1:0] rand_head_i,
    output logic                            part_pop_o,
    output pid_t                            part_pop_pid_o,
    output cb_alloc_req_t                   alloc_req_o,
    input  cb_alloc_rsp_t                   alloc_rsp_i,
    // data unit
    input  logic                            decl_hit_i,
    input  logic                            line_ok_i,
    input  cb_victim_t                      victim_i,
    output logic                            fill_fail_o,
    output mshr_id_t                        fill_fail_mshr_o,
    input  logic                            rd_pending_i,
    input  logic                            wr_pending_i,
    input  logic                            d_rd_valid_i,
    input  cb_slc_rdrsp_t                   d_rd_i,
    input  logic                            d_wr_valid_i,
    input  cb_slc_wrack_t                   d_wr_i,
    // responses
    output logic                            rsp_rd_valid_o,
    output cb_slc_rdrsp_t                   rsp_rd_o,
    input  logic                            rsp_rd_ready_i,
    output logic                            rsp_wr_valid_o,
    output cb_slc_wrack_t                   rsp_wr_o,
    input  logic                            rsp_wr_ready_i,
    // memory
    output cb_mem_rd_t                      mem_rd_o,
    input  logic                            mem_rd_ready_i,
    output cb_mem_wr_t                      mem_wr_o,
    input  logic                            mem_wr_ready_i,
    input  cb_mem_rret_t                    mem_rret_i,
    input  cb_mem_bret_t                    mem_bret_i,
    input  logic           [  NumParts-1:0] rd_token_ok_i,
    input  logic           [  NumParts-1:0] wr_token_ok_i,
    output logic           [  NumParts-1:0] rd_wait_o,
    output logic           [  NumParts-1:0] wr_wait_o,
    // statistics
    output logic                            hit_o,
    output pid_t                            hit_pid_o,
    output logic                            miss_o,
    output pid_t                            miss_pid_o,
    output logic                            wback_o,
    output pid_t                            wback_pid_o,
    output logic           [  NumParts-1:0] stall_quota_o,
    output logic           [  NumParts-1:0] stall_hazard_o,
    output logic           [  NumParts-1:0] stall_rand_o,
    output logic                            mem_err_o,
    output logic                            ecc_corr_o,
    output logic                            ecc_uncorr_o,
    output cb_err_evt_t                     err_o
);

  localparam int unsigned Entries = Cfg.NumMshr;
  localparam int unsigned Targets = Cfg.MshrTargets;
  localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned TgtW = (Targets > 1) ? $clog2(Targets) : 1;

  // ENTRY STATE
  // The entries keep their register names here, where the MSHR checkers bind.
  logic [Entries-1:0] valid_q;
  pid_t [Entries-1:0] pid_q;
  line_addr_t [Entries-1:0] line_q;
  mshr_kind_e [Entries-1:0] kind_q;
  logic [Entries-1:0] active_q;  // lookups of line_q meet this entry
  logic [Entries-1:0] taken_q;  // a later miss took the reserved line
  logic [Entries-1:0] fetch_need_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [Entries-1:0] fetch_wait_q;  // read by the formal harness
  // verilator lint_on UNUSEDSIGNAL
  logic [Entries-1:0] filled_q;
  logic [Entries-1:0][1:0] resp_q;  // answer code of read targets
  mshr_inst_e [Entries-1:0] inst_q;
  strb_t [Entries-1:0] mask_q;
  line_idx_t [Entries-1:0] dline_q;
  logic [Entries-1:0] wr_need_q;
  logic [Entries-1:0] wr_wait_q;
  logic [Entries-1:0][1:0] wr_resp_q;  // answer code of write targets
  mshr_vic_e [Entries-1:0] vic_q;
  line_addr_t [Entries-1:0] vic_line_q;
  logic [Entries-1:0] vic_poison_q;
  logic [Entries-1:0][Targets-1:0] tgt_valid_q;
  cb_mshr_target_t [Entries-1:0][Targets-1:0] tgt_q;
  logic [Entries-1:0][Targets-1:0] tgt_due_q;
  logic [Entries-1:0] retire;

  // WRITEBACK BUFFER
  logic wb_free_any;
  wb_id_t wb_free_id;
  logic wb_reserve;
  wb_id_t wb_reserve_id;
  logic wb_resolve;
  logic wb_match;
  wb_id_t wb_match_id;
  logic [MaxWb-1:0] wb_busy;
  logic wb_wr_valid;
  cb_mem_wr_t wb_wr;
  logic wb_wr_take;
  logic wb_poison;
  logic wb_wr_maint;
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t wb_poison_line;  // low bits go to the error log
  line_addr_t wb_b_line;
  line_addr_t wb_sent_line;
  // verilator lint_on UNUSEDSIGNAL
  logic wb_sent_corr;
  logic wb_sent_uncorr;

  // K0: CAPTURE, ADDRESS MATCH, WRITE-DATA READ
  // K1 decides on state sampled at K0, corrected for the one op ahead of it
  // (now in D1), whose allocation or SAE entry the K0 match could not see.
  logic advance;
  cb_pipe_t k1_q;
  logic k1_valid_q;
  logic [Entries-1:0] k1_fill_match_q;
  logic [Entries-1:0] k1_vic_match_q;
  logic k1_wb_match_q;
  wb_id_t k1_wb_match_id_q;
  logic k1_decl_q;
  logic k1_line_ok_q;
  logic k1_same_line_q;  // same line as the op ahead
  logic k1_fresh_q;  // write data arrives this cycle
  line_t k1_wdata_q;
  logic k1_wd_uncorr_q;
  logic prev_alloc_q;  // the op ahead allocated prev_idx_q for its line
  logic [IdxW-1:0] prev_idx_q;
  logic prev_sae_q;  // the op ahead sent an SAE victim to the writeback buffer
  logic sae_commit;
  line_addr_t prev_sae_line_q;

  logic [Entries-1:0] k0_fill_match;
  logic [Entries-1:0] k0_vic_match;

  assign advance = !hold_back_i;

  for (genvar i = 0; i < Entries; i++) begin : gen_k0_match
    assign k0_fill_match[i] = valid_q[i] && active_q[i] && (line_q[i] == t3_i.op.line);
    assign k0_vic_match[i] = valid_q[i] && (vic_q[i] == VicSend || vic_q[i] == VicWaitB) &&
        (vic_line_q[i] == t3_i.op.line);
  end

  always_comb begin
    wd_rd_o = '0;
    wd_rd_o.valid = t3_i.valid && (t3_i.op.kind == OpWrite || t3_i.op.kind == OpStash);
    wd_rd_o.port = t3_i.op.port;
    wd_rd_o.slot = t3_i.op.wslot;
  end

  // K1 DECISION
  // verilator lint_off UNUSEDSIGNAL
  cb_op_t op;  // the old tag location is not used here
  // verilator lint_on UNUSEDSIGNAL
  logic k1_valid;
  logic is_request;
  logic stale;
  line_t wdata;
  logic any_fill_match;
  logic [IdxW-1:0] match_idx;
  logic [NumParts-1:0] quota_ok;
  logic [TgtW-1:0] next_target;
  logic targets_full;
  k_act_e act;
  retry_e retry_cause;
  logic retry_wait_wb;
  logic [IdxW-1:0] retry_wait_idx;
  logic alloc_new;
  mshr_kind_e alloc_kind;
  logic [IdxW-1:0] new_idx;
  logic merge_read;
  logic merge_write;
  logic [IdxW-1:0] inst_idx;
  logic is_maint;
  cb_commit_t commit;
  cb_commit_t commit_q;
  logic retry_q;  // the crossbar takes this retry in the current cycle
  logic [NumParts-1:0] wake;
  logic [NumParts-1:0] wake_q;
  logic k1_hit;
  logic k1_miss;
  logic hit_q;
  logic miss_q;

  assign op = k1_q.op;
  assign k1_valid = k1_valid_q;
  assign wdata = k1_fresh_q ? wd_rd_data_i : k1_wdata_q;

  // A write whose data came back uncorrectable is refused
  cb_pipe_t k1_checked;

  always_comb begin
    k1_checked = k1_q;
    if (op.kind == OpWrite || op.kind == OpStash) begin
      k1_checked.op.refuse = op.refuse || (k1_fresh_q ? wd_rd_uncorr_i : k1_wd_uncorr_q);
    end
  end
  assign inst_idx = IdxW'(op.mshr);
  assign is_maint = op.kind == OpMaintAddr || op.kind == OpMaintLine;

  cb_mshr_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .k1_valid_i      (k1_valid),
      .k1_i            (k1_checked),
      .part_gen_i      (part_gen_i),
      .retry_ahead_i   (retry_q),
      .retry_pid_i     (commit_q.pid),
      .fill_match_i    (k1_fill_match_q),
      .vic_match_i     (k1_vic_match_q),
      .wb_match_i      (k1_wb_match_q),
      .wb_match_id_i   (k1_wb_match_id_q),
      .decl_i          (k1_decl_q),
      .line_ok_i       (k1_line_ok_q),
      .same_line_i     (k1_same_line_q),
      .prev_alloc_i    (prev_alloc_q),
      .prev_idx_i      (prev_idx_q),
      .prev_sae_i      (prev_sae_q),
      .prev_sae_line_i (prev_sae_line_q),
      .ahead_i         (k_o),
      .valid_i         (valid_q),
      .active_i        (active_q),
      .kind_i          (kind_q),
      .taken_i         (taken_q),
      .inst_i          (inst_q),
      .filled_i        (filled_q),
      .resp_i          (resp_q),
      .dline_i         (dline_q),
      .vic_i           (vic_q),
      .tgt_valid_i     (tgt_valid_q),
      .tgt_due_i       (tgt_due_q),
      .tgt_i           (tgt_q),
      .wb_busy_i       (wb_busy),
      .quota_ok_i      (quota_ok),
      .rand_avail_i    (rand_avail_i),
      .rand_head_i     (rand_head_i),
      .alloc_req_o     (alloc_req_o),
      .alloc_ok_i      (alloc_rsp_i.ok),
      .no_cluster_i    (alloc_rsp_i.no_cluster),
      .is_request_o    (is_request),
      .stale_o         (stale),
      .act_o           (act),
      .retry_cause_o   (retry_cause),
      .retry_wait_wb_o (retry_wait_wb),
      .retry_wait_idx_o(retry_wait_idx),
      .alloc_new_o     (alloc_new),
      .alloc_kind_o    (alloc_kind),
      .new_idx_o       (new_idx),
      .merge_read_o    (merge_read),
      .merge_write_o   (merge_write),
      .any_fill_match_o(any_fill_match),
      .match_idx_o     (match_idx),
      .next_target_o   (next_target),
      .targets_full_o  (targets_full)
  );

  // K1 COMMIT
  logic commit_k1;  // K1 leaves this cycle with a decision that changes state

  assign commit_k1 = advance && k1_valid;

  // The crossbar sees the commit and the wake a cycle after K1, so its
  // generation count is a cycle late for the op right behind a retry. That op
  // is made stale here from retry_q instead. The hit and miss events leave
  // with the commit, so a checker sees both in one cycle.
  always_comb begin
    commit = '0;
    commit.valid = commit_k1 && is_request && !stale;
    commit.pid = op.pid;
    commit.retry = act == ActRetry;
    commit.cause = retry_cause;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
      wake_q   <= '0;
      hit_q    <= 1'b0;
      miss_q   <= 1'b0;
    end else begin
      commit_q <= commit;
      wake_q   <= wake;
      hit_q    <= k1_hit;
      miss_q   <= k1_miss;
    end
  end

  assign retry_q = commit_q.valid && commit_q.retry;
  assign commit_o = commit_q;
  assign wake_o = wake_q;

  assign part_pop_o = commit_k1 && act == ActAlloc;
  assign part_pop_pid_o = op.pid;

  // K REGISTER (D1 input)
  logic k_valid_q;
  k_act_e k_act_q;
  cb_pipe_t k_payload_q;
  line_t d1_line;  // an install's line, read from the buffers at K1
  line_words_t d1_bad;
  logic d1_first;
  logic d1_corr;
  logic k1_wbuf_read;
  logic k1_write;
  logic [IdxW-1:0] k1_buf_idx;
  logic [Entries-1:0] line_busy;
  logic ans_req;
  logic [IdxW-1:0] ans_idx;
  logic ans_gnt;
  logic [IdxW-1:0] ans_stage_idx;
  line_t ans_line;
  logic ans_bad;
  logic ans_corr;
  logic mw_gnt;
  line_t mw_line;
  logic mw_bad;
  logic mw_corr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_valid_q <= 1'b0;
      k_act_q   <= ActNone;
    end else if (advance) begin
      k_valid_q <= k1_valid && act != ActNone;
      k_act_q   <= act;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      k_payload_q <= k1_q;
      k_payload_q.retry <= retry_cause;
      k_payload_q.kmshr <= alloc_new ? mshr_id_t'(new_idx) :
          (op.kind == OpInstall ? mshr_id_t'(inst_idx) : mshr_id_t'(match_idx));
      k_payload_q.aline <= alloc_rsp_i.line;
      k_payload_q.avictim <= alloc_rsp_i.victim;
      k_payload_q.wdata <= wdata;
      k_payload_q.op.dirty <= (op.kind == OpInstall) ? (|mask_q[inst_idx]) : op.dirty;
    end
  end

  always_comb begin
    k_o = k_payload_q;
    k_o.valid = k_valid_q;
    k_o.act = k_act_q;
    k_o.poison = '0;
    if (k_payload_q.op.kind == OpInstall) begin
      k_o.wdata  = d1_line;
      k_o.poison = d1_bad;
    end
  end

  // K0 -> K1 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_valid_q   <= 1'b0;
      k1_fresh_q   <= 1'b0;
      prev_alloc_q <= 1'b0;
      prev_sae_q   <= 1'b0;
    end else begin
      k1_fresh_q <= 1'b0;
      if (advance) begin
        k1_valid_q <= t3_i.valid;
        k1_fresh_q <= t3_i.valid;
        prev_alloc_q <= commit_k1 && alloc_new;
        prev_sae_q <= commit_k1 && sae_commit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (k1_fresh_q) k1_wdata_q <= wd_rd_data_i;
    if (k1_fresh_q) k1_wd_uncorr_q <= wd_rd_uncorr_i;
    if (advance) begin
      k1_q <= t3_i;
      k1_fill_match_q <= k0_fill_match;
      k1_vic_match_q <= k0_vic_match;
      k1_wb_match_q <= wb_match;
      k1_wb_match_id_q <= wb_match_id;
      k1_decl_q <= decl_hit_i;
      k1_line_ok_q <= line_ok_i;
      k1_same_line_q <= k1_valid && (op.line == t3_i.op.line);
      prev_idx_q <= new_idx;
      prev_sae_line_q <= k1_q.sae_line;
    end
  end

  logic take_any;

  assign wb_reserve = take_any || maint_wb_take_i || reloc_wb_take_i;
  assign wb_reserve_id = wb_free_id;

  // An install carries out its SAE even when dropped. A late relocation
  // takes its own line only if it commits, and otherwise frees its entry.
  assign sae_commit = k1_q.sae && (op.kind == OpInstall || act == ActReloc);
  assign wb_resolve = commit_k1 && (op.kind == OpInstall || (op.kind == OpReloc && op.wb_valid));
  assign wb_free_any_o = wb_free_any;
  assign wb_free_id_o = wb_free_id;
  assign mshr_valid_o = MaxMshr'(valid_q);

  // A maintenance op that does no D work gives its writeback entry back here
  logic wb_maint_release;

  assign wb_maint_release = commit_k1 && is_maint && op.wb_valid && act != ActMaint;

  // MEMORY READS AND WRITES
  logic rd_take;
  logic [IdxW-1:0] rd_idx;
  logic wr_take;
  logic wr_offer_victim;
  logic [IdxW-1:0] wr_offer_idx;
  logic mw_req;
  logic mw_victim;
  logic [IdxW-1:0] mw_idx;
  logic [Entries-1:0] vic_send;
  logic [Entries-1:0] vic_none;

  for (genvar i = 0; i < Entries; i++) begin : gen_vic_flags
    assign vic_send[i] = vic_q[i] == VicSend;
    assign vic_none[i] = vic_q[i] == VicNone;
  end

  cb_mshr_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pid_i         (pid_q),
      .line_i        (line_q),
      .mask_i        (mask_q),
      .vic_line_i    (vic_line_q),
      .fetch_need_i  (fetch_need_q),
      .wr_need_i     (wr_need_q),
      .wr_wait_i     (wr_wait_q),
      .vic_send_i    (vic_send),
      .vic_none_i    (vic_none),
      .line_busy_i   (line_busy),
      .mw_req_o      (mw_req),
      .mw_victim_o   (mw_victim),
      .mw_idx_o      (mw_idx),
      .mw_gnt_i      (mw_gnt),
      .mw_line_i     (mw_line),
      .wb_wr_valid_i (wb_wr_valid),
      .wb_wr_i       (wb_wr),
      .wb_wr_take_o  (wb_wr_take),
      .mem_rd_o      (mem_rd_o),
      .mem_rd_ready_i(mem_rd_ready_i),
      .mem_wr_o      (mem_wr_o),
      .mem_wr_ready_i(mem_wr_ready_i),
      .rd_token_ok_i (rd_token_ok_i),
      .wr_token_ok_i (wr_token_ok_i),
      .rd_wait_o     (rd_wait_o),
      .wr_wait_o     (wr_wait_o),
      .rd_take_o     (rd_take),
      .rd_idx_o      (rd_idx),
      .wr_take_o     (wr_take),
      .offer_victim_o(wr_offer_victim),
      .offer_idx_o   (wr_offer_idx)
  );

  // MEMORY RETURNS
  logic r_here;
  logic b_here;
  logic [IdxW-1:0] r_idx;
  logic [IdxW-1:0] b_idx;

  assign r_here = mem_rret_i.valid && (mem_rret_i.id < MemIdW'(Entries));
  assign b_here = mem_bret_i.valid && (mem_bret_i.id < MemIdW'(Entries));
  assign r_idx = IdxW'(mem_rret_i.id);
  assign b_idx = IdxW'(mem_bret_i.id);

  // LINE BUFFERS
  assign k1_wbuf_read = k1_valid && (op.kind == OpInstall ||
                                     (is_request && op.kind != OpRead && any_fill_match));
  assign k1_write = k1_valid && ((act == ActMerge && merge_write) ||
                                 (alloc_new && op.kind != OpRead));
  assign k1_buf_idx = (op.kind == OpInstall) ? inst_idx : match_idx;

  cb_mshr_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (advance),
      .k1_wbuf_read_i(k1_wbuf_read),
      .k1_fill_read_i(k1_valid && op.kind == OpInstall),
      .k1_idx_i      (k1_buf_idx),
      .k1_write_i    (k1_write),
      .k1_merge_i    (!alloc_new),
      .k1_write_idx_i(alloc_new ? new_idx : match_idx),
      .k1_mask_i     (op.mask),
      .k1_held_mask_i(mask_q[match_idx]),
      .k1_inst_mask_i(mask_q[inst_idx]),
      .d1_wdata_i    (k_payload_q.wdata),
      .d1_line_o     (d1_line),
      .d1_bad_o      (d1_bad),
      .d1_first_o    (d1_first),
      .d1_corr_o     (d1_corr),
      .busy_o        (line_busy),
      .fill_we_i     (r_here),
      .fill_idx_i    (r_idx),
      .fill_data_i   (mem_rret_i.data),
      .victim_we_i   (victim_i.valid && victim_i.kind == VictimMiss),
      .victim_idx_i  (IdxW'(victim_i.mshr)),
      .victim_data_i (victim_i.data),
      .ans_req_i     (ans_req),
      .ans_idx_i     (ans_idx),
      .ans_gnt_o     (ans_gnt),
      .ans_mask_i    (mask_q[ans_stage_idx]),
      .ans_line_o    (ans_line),
      .ans_bad_o     (ans_bad),
      .ans_corr_o    (ans_corr),
      .mw_req_i      (mw_req),
      .mw_victim_i   (mw_victim),
      .mw_idx_i      (mw_idx),
      .mw_gnt_o      (mw_gnt),
      .mw_mask_i     (mask_q[wr_offer_idx]),
      .mw_line_o     (mw_line),
      .mw_bad_o      (mw_bad),
      .mw_corr_o     (mw_corr)
  );

  // RESPONSES
  logic rd_clear;
  logic [IdxW-1:0] rd_clear_idx;
  logic [TgtW-1:0] rd_clear_tgt;
  logic wr_clear;
  logic [IdxW-1:0] wr_clear_idx;
  logic [TgtW-1:0] wr_clear_tgt;

  cb_mshr_rsp #(
      .Cfg(Cfg)
  ) u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .due_i          (tgt_due_q),
      .target_i       (tgt_q),
      .rd_resp_i      (resp_q),
      .wr_resp_i      (wr_resp_q),
      .line_ready_i   (~line_busy),
      .ans_req_o      (ans_req),
      .ans_idx_o      (ans_idx),
      .ans_gnt_i      (ans_gnt),
      .ans_stage_idx_o(ans_stage_idx),
      .ans_line_i     (ans_line),
      .ans_bad_i      (ans_bad),
      .rd_pending_i   (rd_pending_i),
      .wr_pending_i   (wr_pending_i),
      .d_rd_valid_i   (d_rd_valid_i),
      .d_rd_i         (d_rd_i),
      .d_wr_valid_i   (d_wr_valid_i),
      .d_wr_i         (d_wr_i),
      .rsp_rd_valid_o (rsp_rd_valid_o),
      .rsp_rd_o       (rsp_rd_o),
      .rsp_rd_ready_i (rsp_rd_ready_i),
      .rsp_wr_valid_o (rsp_wr_valid_o),
      .rsp_wr_o       (rsp_wr_o),
      .rsp_wr_ready_i (rsp_wr_ready_i),
      .rsp_hold_o     (rsp_hold_o),
      .rd_clear_o     (rd_clear),
      .rd_clear_idx_o (rd_clear_idx),
      .rd_clear_tgt_o (rd_clear_tgt),
      .wr_clear_o     (wr_clear),
      .wr_clear_idx_o (wr_clear_idx),
      .wr_clear_tgt_o (wr_clear_tgt)
  );

  // ENTRIES
  cb_mshr_entry #(
      .Cfg(Cfg)
  ) u_entry (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_i        (commit_k1),
      .act_i           (act),
      .op_i            (op),
      .alloc_i         (alloc_new),
      .alloc_kind_i    (alloc_kind),
      .new_idx_i       (new_idx),
      .alloc_line_i    (alloc_rsp_i.line),
      .alloc_victim_i  (alloc_rsp_i.victim),
      .alloc_tie_i     (rand_head_i[$clog2(NumStreams)'(op.pid)][DrawTieBit]),
      .merge_read_i    (merge_read),
      .merge_write_i   (merge_write),
      .match_idx_i     (match_idx),
      .next_target_i   (next_target),
      .inst_idx_i      (inst_idx),
      .ahead_alloc_i   (k_o.valid && k_o.act == ActAlloc),
      .ahead_line_i    (k_o.aline),
      .ahead_mshr_i    (k_o.kmshr),
      .r_here_i        (r_here),
      .r_idx_i         (r_idx),
      .r_resp_i        (mem_rret_i.resp),
      .b_here_i        (b_here),
      .b_idx_i         (b_idx),
      .b_resp_i        (mem_bret_i.resp),
      .rd_take_i       (rd_take),
      .rd_idx_i        (rd_idx),
      .wr_take_i       (wr_take),
      .wr_take_bad_i   (mw_bad),
      .wr_victim_i     (wr_offer_victim),
      .wr_idx_i        (wr_offer_idx),
      .victim_i        (victim_i),
      .line_busy_i     (line_busy),
      .fill_fail_o     (fill_fail_o),
      .fill_fail_mshr_o(fill_fail_mshr_o),
      .wb_free_any_i   (wb_free_any),
      .wb_free_id_i    (wb_free_id),
      .inst_offer_o    (inst_offer_o),
      .inst_take_i     (inst_take_i),
      .take_any_o      (take_any),
      .rd_clear_i      (rd_clear),
      .rd_clear_idx_i  (rd_clear_idx),
      .rd_clear_tgt_i  (rd_clear_tgt),
      .wr_clear_i      (wr_clear),
      .wr_clear_idx_i  (wr_clear_idx),
      .wr_clear_tgt_i  (wr_clear_tgt),
      .valid_o         (valid_q),
      .pid_o           (pid_q),
      .line_o          (line_q),
      .kind_o          (kind_q),
      .active_o        (active_q),
      .taken_o         (taken_q),
      .fetch_need_o    (fetch_need_q),
      .fetch_wait_o    (fetch_wait_q),
      .filled_o        (filled_q),
      .resp_o          (resp_q),
      .inst_o          (inst_q),
      .mask_o          (mask_q),
      .dline_o         (dline_q),
      .wr_need_o       (wr_need_q),
      .wr_wait_o       (wr_wait_q),
      .wr_resp_o       (wr_resp_q),
      .vic_o           (vic_q),
      .vic_line_o      (vic_line_q),
      .vic_poison_o    (vic_poison_q),
      .tgt_valid_o     (tgt_valid_q),
      .tgt_o           (tgt_q),
      .tgt_due_o       (tgt_due_q),
      .retire_o        (retire)
  );

  // PARTITION QUOTAS, BLOCKING AND WAKE-UP
  cb_mshr_part #(
      .Cfg(Cfg)
  ) u_part (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .part_cfg_i      (part_cfg_i),
      .alloc_i         (commit_k1 && alloc_new),
      .alloc_pid_i     (op.pid),
      .retire_i        (retire),
      .entry_pid_i     (pid_q),
      .entry_valid_i   (valid_q),
      .retry_i         (commit_k1 && is_request && !stale && act == ActRetry),
      .retry_pid_i     (op.pid),
      .retry_cause_i   (retry_cause),
      .retry_wait_wb_i (retry_wait_wb),
      .retry_wait_idx_i(retry_wait_idx),
      .rand_avail_i    (rand_avail_i[NumParts-1:0]),
      .wb_busy_i       (wb_busy),
      .quota_ok_o      (quota_ok),
      .wake_o          (wake),
      .stall_quota_o   (stall_quota_o),
      .stall_hazard_o  (stall_hazard_o),
      .stall_rand_o    (stall_rand_o)
  );

  // WRITEBACK BUFFER
  cb_mshr_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_any_o     (wb_free_any),
      .free_id_o      (wb_free_id),
      .reserve_i      (wb_reserve),
      .reserve_id_i   (wb_reserve_id),
      .reserve_maint_i(maint_wb_take_i),
      .release_i      (wb_maint_release),
      .release_id_i   (op.wb),
      .maint_idle_o   (maint_wb_idle_o),
      .wr_maint_o     (wb_wr_maint),
      .resolve_i      (wb_resolve),
      .resolve_id_i   (op.wb),
      .resolve_sae_i  (sae_commit),
      .resolve_line_i (k1_q.sae_line),
      .victim_i       (victim_i),
      .match_line_i   (t3_i.op.line),
      .match_o        (wb_match),
      .match_id_o     (wb_match_id),
      .busy_o         (wb_busy),
      .wr_valid_o     (wb_wr_valid),
      .wr_o           (wb_wr),
      .wr_take_i      (wb_wr_take),
      .bret_i         (mem_bret_i),
      .poison_o       (wb_poison),
      .poison_line_o  (wb_poison_line),
      .b_line_o       (wb_b_line),
      .sent_corr_o    (wb_sent_corr),
      .sent_uncorr_o  (wb_sent_uncorr),
      .sent_line_o    (wb_sent_line)
  );

  // STATISTICS AND ERRORS
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t b_line;  // low bits go to the error log
  // verilator lint_on UNUSEDSIGNAL

  assign b_line = !b_here ? wb_b_line :
      (vic_q[b_idx] == VicWaitB ? vic_line_q[b_idx] : line_q[b_idx]);

  // Line buffer check bits, counted where a line leaves the buffers
  logic install_new;
  logic install_bad;
  logic sent_bad;

  assign install_new = k_valid_q && k_act_q == ActInstall && d1_first;
  assign install_bad = install_new && (|d1_bad);
  assign sent_bad = wr_take && ((wr_offer_victim && vic_poison_q[wr_offer_idx]) || mw_bad);
  assign ecc_corr_o = (install_new && d1_corr) || ans_corr || (wr_take && mw_corr) || wb_sent_corr;
  assign ecc_uncorr_o = install_bad || ans_bad || (wr_take && mw_bad) || wb_sent_uncorr;

  assign k1_hit = commit_k1 && is_request && !stale &&
      (act == ActReadHit || act == ActWriteHit || (act == ActMerge && !alloc_new));
  assign k1_miss = commit_k1 && is_request && !stale && (alloc_new || act == ActTagErr);

  always_comb begin
    hit_o = hit_q;
    hit_pid_o = commit_q.pid;
    miss_o = miss_q;
    miss_pid_o = commit_q.pid;
    wback_o = (wr_take && wr_offer_victim) || (wb_wr_take && wb_wr_maint);
    wback_pid_o = wb_wr_take ? wb_wr.pid : pid_q[wr_offer_idx];
    mem_err_o = (mem_rret_i.valid && mem_rret_i.resp != RespOkay) ||
        (mem_bret_i.valid && mem_bret_i.resp != RespOkay);
    err_o = '0;
    if (r_here && mem_rret_i.resp != RespOkay) begin
      err_o = '{valid: 1'b1, kind: ErrMemRead, where: line_q[r_idx][31:0]};
    end else if (mem_bret_i.valid && mem_bret_i.resp != RespOkay) begin
      err_o = '{valid: 1'b1, kind: ErrMemWrite, where: b_line[31:0]};
    end else if (wb_poison) begin
      err_o = '{valid: 1'b1, kind: ErrPoisonWb, where: wb_poison_line[31:0]};
    end else if (wb_sent_uncorr) begin
      err_o = '{valid: 1'b1, kind: ErrPoisonWb, where: wb_sent_line[31:0]};
    end else if (sent_bad) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrPoisonWb,
          where: wr_offer_victim ? vic_line_q[wr_offer_idx][31:0] : line_q[wr_offer_idx][31:0]
      };
    end else if (install_bad) begin
      err_o = '{valid: 1'b1, kind: ErrData, where: 32'(k_payload_q.op.dline)};
    end else if (ans_bad) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrData,
          where: (kind_q[ans_stage_idx] == KindThru) ? '0 : 32'(dline_q[ans_stage_idx])
      };
    end
  end

  // ASSERTIONS
  one_miss_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && alloc_new |-> !any_fill_match);

  merge_into_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && act == ActMerge && !alloc_new |-> valid_q[match_idx] && !targets_full);

  install_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && op.kind == OpInstall |-> valid_q[inst_idx] && inst_q[inst_idx] == InstIssued);

  maint_take_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_wb_take_i |-> !take_any && !reloc_wb_take_i && wb_free_any);

  reloc_take_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reloc_wb_take_i |-> !take_any && wb_free_any);

  // One commit message per op that leaves K1, whatever hold_back does next,
  // and only queued requests are ever stale.
  commit_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_q.valid |-> $past(
      commit_k1 && is_request
  ));

  stale_request_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale |-> is_request);

  sae_relocation_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && op.kind == OpReloc && k1_q.sae |-> op.wb_valid);

endmodule
