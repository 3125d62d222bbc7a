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
    output logic             [NumPorts-1:0] rsp_rd_dest_o,
    output logic                            rsp_wr_valid_o,
    output cb_slc_wrack_t                   rsp_wr_o,
    input  logic                            rsp_wr_ready_i,
    output logic             [NumPorts-1:0] rsp_wr_dest_o,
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
    output logic           [           1:0] mem_err_o,  // write, read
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
  logic [Entries-1:0] active_q;
  logic [Entries-1:0] taken_q;
  logic [Entries-1:0] fetch_need_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [Entries-1:0] fetch_wait_q;  // read by the formal harness
  // verilator lint_on UNUSEDSIGNAL
  logic [Entries-1:0] filled_q;
  logic [Entries-1:0][1:0] resp_q;
  mshr_inst_e [Entries-1:0] inst_q;
  strb_t [Entries-1:0] mask_q;
  line_idx_t [Entries-1:0] dline_q;
  logic [Entries-1:0] wr_need_q;
  logic [Entries-1:0] wr_wait_q;
  logic [Entries-1:0][1:0] wr_resp_q;
  mshr_vic_e [Entries-1:0] vic_q;
  line_addr_t [Entries-1:0] vic_line_q;
  logic [Entries-1:0] vic_poison_q;
  logic [Entries-1:0][Targets-1:0] tgt_valid_q;
  cb_mshr_target_t [Entries-1:0][Targets-1:0] tgt_q;
  logic [Entries-1:0][Targets-1:0] tgt_due_q;
  logic [Entries-1:0][Targets-1:0] tgt_lost_q;
  logic [Entries-1:0] retire;
  logic [Entries-1:0] vic_send;
  logic [Entries-1:0] vic_none;

  // WRITEBACK BUFFER
  logic wb_free_any;
  wb_id_t wb_free_id;
  logic wb_reserve;
  logic wb_resolve;
  logic wb_release;
  logic wb_match;
  wb_id_t wb_match_id;
  logic [MaxWb-1:0] wb_busy;
  logic wb_wr_valid;
  cb_mem_wr_t wb_wr;
  logic wb_wr_take;
  logic wb_poison;
  logic wb_wr_maint;
  line_addr_t wb_poison_line;
  line_addr_t wb_b_line;
  line_addr_t wb_sent_line;
  logic wb_sent_corr;
  logic wb_sent_uncorr;

  // K STAGE
  logic commit_k1;
  cb_pipe_t k1_q;
  logic k1_valid;
  logic [Entries-1:0] k1_fill_match;
  logic [Entries-1:0] k1_vic_match;
  logic k1_wb_match;
  wb_id_t k1_wb_match_id;
  logic k1_decl;
  logic k1_line_ok;
  logic k1_same_line;
  logic prev_alloc;
  logic [IdxW-1:0] prev_idx;
  logic prev_sae;
  line_addr_t prev_sae_line;
  logic retry_ahead;
  pid_t retry_pid;
  logic maint_block;
  logic [IdxW-1:0] inst_idx;
  logic part_alloc;
  logic part_retry;
  logic k1_wbuf_read;
  logic k1_fill_read;
  logic [IdxW-1:0] k1_buf_idx;
  logic k1_write;
  logic [IdxW-1:0] k1_write_idx;
  strb_t k1_held_mask;
  strb_t k1_inst_mask;
  logic sae_commit;
  logic take_any;
  logic [NumParts-1:0] wake;
  logic hit_q;
  logic d1_lost;
  logic [IdxW-1:0] d1_idx;
  logic [TgtW-1:0] d1_tgt;
  strb_t d1_new_bytes;
  logic d1_alloc;
  logic [Entries-1:0] d1_new;

  // K1 DECISION
  logic is_request;
  logic stale;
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

  // BUFFERS, RESPONSES AND MEMORY
  line_t d1_line;
  line_words_t d1_bad;
  logic d1_first;
  logic d1_corr;
  logic d1_merge_bad;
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
  logic mw_req;
  logic mw_victim;
  logic [IdxW-1:0] mw_idx;
  logic rd_take;
  logic [IdxW-1:0] rd_idx;
  logic wr_take;
  logic wr_offer_victim;
  logic [IdxW-1:0] wr_offer_idx;
  logic rd_clear;
  logic [IdxW-1:0] rd_clear_idx;
  logic [TgtW-1:0] rd_clear_tgt;
  logic wr_clear;
  logic [IdxW-1:0] wr_clear_idx;
  logic [TgtW-1:0] wr_clear_tgt;
  logic r_here;
  logic victim_we;
  strb_t ans_mask;
  strb_t mw_mask;

  // K0, K1 AND THE K REGISTER
  cb_mshr_k #(
      .Cfg(Cfg)
  ) u_k (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_back_i     (hold_back_i),
      .t3_i            (t3_i),
      .valid_i         (valid_q),
      .active_i        (active_q),
      .line_i          (line_q),
      .vic_i           (vic_q),
      .vic_line_i      (vic_line_q),
      .mask_i          (mask_q),
      .wb_match_i      (wb_match),
      .wb_match_id_i   (wb_match_id),
      .decl_hit_i      (decl_hit_i),
      .line_ok_i       (line_ok_i),
      .wd_rd_o         (wd_rd_o),
      .wd_rd_data_i    (wd_rd_data_i),
      .wd_rd_uncorr_i  (wd_rd_uncorr_i),
      .k1_valid_o      (k1_valid),
      .k1_o            (k1_q),
      .fill_match_o    (k1_fill_match),
      .vic_match_o     (k1_vic_match),
      .wb_match_o      (k1_wb_match),
      .wb_match_id_o   (k1_wb_match_id),
      .decl_o          (k1_decl),
      .line_ok_o       (k1_line_ok),
      .same_line_o     (k1_same_line),
      .prev_alloc_o    (prev_alloc),
      .prev_idx_o      (prev_idx),
      .prev_sae_o      (prev_sae),
      .prev_sae_line_o (prev_sae_line),
      .retry_ahead_o   (retry_ahead),
      .retry_pid_o     (retry_pid),
      .maint_block_o   (maint_block),
      .is_request_i    (is_request),
      .stale_i         (stale),
      .act_i           (act),
      .retry_cause_i   (retry_cause),
      .alloc_new_i     (alloc_new),
      .new_idx_i       (new_idx),
      .match_idx_i     (match_idx),
      .next_target_i   (next_target),
      .any_fill_match_i(any_fill_match),
      .merge_write_i   (merge_write),
      .alloc_rsp_i     (alloc_rsp_i),
      .commit_k1_o     (commit_k1),
      .inst_idx_o      (inst_idx),
      .part_pop_o      (part_pop_o),
      .part_pop_pid_o  (part_pop_pid_o),
      .part_alloc_o    (part_alloc),
      .part_retry_o    (part_retry),
      .k1_wbuf_read_o  (k1_wbuf_read),
      .k1_fill_read_o  (k1_fill_read),
      .k1_buf_idx_o    (k1_buf_idx),
      .k1_write_o      (k1_write),
      .k1_write_idx_o  (k1_write_idx),
      .k1_held_mask_o  (k1_held_mask),
      .k1_inst_mask_o  (k1_inst_mask),
      .take_any_i      (take_any),
      .maint_wb_take_i (maint_wb_take_i),
      .reloc_wb_take_i (reloc_wb_take_i),
      .wb_reserve_o    (wb_reserve),
      .wb_resolve_o    (wb_resolve),
      .wb_release_o    (wb_release),
      .sae_commit_o    (sae_commit),
      .wake_i          (wake),
      .commit_o        (commit_o),
      .hit_pid_o       (hit_pid_o),
      .miss_pid_o      (miss_pid_o),
      .wake_o          (wake_o),
      .hit_o           (hit_q),
      .miss_o          (miss_o),
      .d1_line_i       (d1_line),
      .d1_bad_i        (d1_bad),
      .k_o             (k_o),
      .d1_lost_o       (d1_lost),
      .d1_idx_o        (d1_idx),
      .d1_tgt_o        (d1_tgt),
      .d1_new_bytes_o  (d1_new_bytes),
      .d1_alloc_o      (d1_alloc),
      .d1_new_o        (d1_new)
  );

  assign hit_o = hit_q;
  assign wb_free_any_o = wb_free_any;
  assign wb_free_id_o = wb_free_id;

  cb_mshr_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .k1_valid_i      (k1_valid),
      .k1_i            (k1_q),
      .part_gen_i      (part_gen_i),
      .retry_ahead_i   (retry_ahead),
      .retry_pid_i     (retry_pid),
      .fill_match_i    (k1_fill_match),
      .vic_match_i     (k1_vic_match),
      .wb_match_i      (k1_wb_match),
      .wb_match_id_i   (k1_wb_match_id),
      .decl_i          (k1_decl),
      .line_ok_i       (k1_line_ok),
      .same_line_i     (k1_same_line),
      .prev_alloc_i    (prev_alloc),
      .prev_idx_i      (prev_idx),
      .prev_sae_i      (prev_sae),
      .prev_sae_line_i (prev_sae_line),
      .maint_block_i   (maint_block),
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

  // MEMORY READS AND WRITES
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

  // LINE BUFFERS
  cb_mshr_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hold_back_i   (hold_back_i),
      .k1_wbuf_read_i(k1_wbuf_read),
      .k1_fill_read_i(k1_fill_read),
      .k1_idx_i      (k1_buf_idx),
      .k1_write_i    (k1_write),
      .k1_alloc_i    (alloc_new),
      .k1_write_idx_i(k1_write_idx),
      .k1_mask_i     (k1_q.op.mask),
      .k1_held_mask_i(k1_held_mask),
      .k1_inst_mask_i(k1_inst_mask),
      .d1_wdata_i    (k_o.wdata),
      .d1_lost_i     (k_o.wd_lost),
      .d1_line_o     (d1_line),
      .d1_bad_o      (d1_bad),
      .d1_first_o    (d1_first),
      .d1_corr_o     (d1_corr),
      .d1_merge_bad_o(d1_merge_bad),
      .busy_o        (line_busy),
      .fill_we_i     (r_here),
      .fill_idx_i    (IdxW'(mem_rret_i.id)),
      .fill_data_i   (mem_rret_i.data),
      .victim_we_i   (victim_we),
      .victim_idx_i  (IdxW'(victim_i.mshr)),
      .victim_data_i (victim_i.data),
      .ans_req_i     (ans_req),
      .ans_idx_i     (ans_idx),
      .ans_gnt_o     (ans_gnt),
      .ans_mask_i    (ans_mask),
      .ans_line_o    (ans_line),
      .ans_bad_o     (ans_bad),
      .ans_corr_o    (ans_corr),
      .mw_req_i      (mw_req),
      .mw_victim_i   (mw_victim),
      .mw_idx_i      (mw_idx),
      .mw_gnt_o      (mw_gnt),
      .mw_mask_i     (mw_mask),
      .mw_line_o     (mw_line),
      .mw_bad_o      (mw_bad),
      .mw_corr_o     (mw_corr)
  );

  // RESPONSES
  cb_mshr_rsp #(
      .Cfg(Cfg)
  ) u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .due_i          (tgt_due_q),
      .target_i       (tgt_q),
      .rd_resp_i      (resp_q),
      .wr_resp_i      (wr_resp_q),
      .tgt_lost_i     (tgt_lost_q),
      .line_busy_i    (line_busy),
      .ans_req_o      (ans_req),
      .ans_idx_o      (ans_idx),
      .ans_gnt_i      (ans_gnt),
      .ans_stage_idx_o(ans_stage_idx),
      .ans_line_i     (ans_line),
      .ans_bad_i      (ans_bad),
      .hold_back_i    (hold_back_i),
      .k_i            (k_o),
      .rd_pending_i   (rd_pending_i),
      .wr_pending_i   (wr_pending_i),
      .d_rd_valid_i   (d_rd_valid_i),
      .d_rd_i         (d_rd_i),
      .d_wr_valid_i   (d_wr_valid_i),
      .d_wr_i         (d_wr_i),
      .rsp_rd_valid_o (rsp_rd_valid_o),
      .rsp_rd_o       (rsp_rd_o),
      .rsp_rd_ready_i (rsp_rd_ready_i),
      .rsp_rd_dest_o  (rsp_rd_dest_o),
      .rsp_wr_valid_o (rsp_wr_valid_o),
      .rsp_wr_o       (rsp_wr_o),
      .rsp_wr_ready_i (rsp_wr_ready_i),
      .rsp_wr_dest_o  (rsp_wr_dest_o),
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
      .op_i            (k1_q.op),
      .alloc_i         (alloc_new),
      .alloc_kind_i    (alloc_kind),
      .new_idx_i       (new_idx),
      .alloc_line_i    (alloc_rsp_i.line),
      .alloc_victim_i  (alloc_rsp_i.victim),
      .rand_head_i     (rand_head_i),
      .merge_read_i    (merge_read),
      .merge_write_i   (merge_write),
      .match_idx_i     (match_idx),
      .next_target_i   (next_target),
      .inst_idx_i      (inst_idx),
      .ahead_valid_i   (k_o.valid),
      .ahead_act_i     (k_o.act),
      .ahead_line_i    (k_o.aline),
      .ahead_mshr_i    (k_o.kmshr),
      .d1_lost_i       (d1_lost),
      .d1_merge_bad_i  (d1_merge_bad),
      .d1_alloc_i      (d1_alloc),
      .d1_idx_i        (d1_idx),
      .d1_tgt_i        (d1_tgt),
      .d1_new_bytes_i  (d1_new_bytes),
      .d1_new_i        (d1_new),
      .mem_rret_i      (mem_rret_i),
      .mem_bret_i      (mem_bret_i),
      .r_here_o        (r_here),
      .rd_take_i       (rd_take),
      .rd_idx_i        (rd_idx),
      .wr_take_i       (wr_take),
      .wr_take_bad_i   (mw_bad),
      .wr_victim_i     (wr_offer_victim),
      .wr_idx_i        (wr_offer_idx),
      .victim_i        (victim_i),
      .victim_we_o     (victim_we),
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
      .ans_idx_i       (ans_stage_idx),
      .ans_mask_o      (ans_mask),
      .mw_mask_o       (mw_mask),
      .vic_send_o      (vic_send),
      .vic_none_o      (vic_none),
      .mshr_valid_o    (mshr_valid_o),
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
      .tgt_lost_o      (tgt_lost_q),
      .retire_o        (retire)
  );

  // PARTITION QUOTAS, BLOCKING AND WAKE-UP
  cb_mshr_part #(
      .Cfg(Cfg)
  ) u_part (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .part_cfg_i      (part_cfg_i),
      .alloc_i         (part_alloc),
      .alloc_pid_i     (k1_q.op.pid),
      .retire_i        (retire),
      .entry_pid_i     (pid_q),
      .entry_valid_i   (valid_q),
      .retry_i         (part_retry),
      .retry_pid_i     (k1_q.op.pid),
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
      .reserve_id_i   (wb_free_id),
      .reserve_maint_i(maint_wb_take_i),
      .release_i      (wb_release),
      .release_id_i   (k1_q.op.wb),
      .maint_idle_o   (maint_wb_idle_o),
      .wr_maint_o     (wb_wr_maint),
      .resolve_i      (wb_resolve),
      .resolve_id_i   (k1_q.op.wb),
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
  cb_mshr_stat #(
      .Cfg(Cfg)
  ) u_stat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pid_i           (pid_q),
      .line_i          (line_q),
      .kind_i          (kind_q),
      .dline_i         (dline_q),
      .vic_i           (vic_q),
      .vic_line_i      (vic_line_q),
      .vic_poison_i    (vic_poison_q),
      .k_i             (k_o),
      .d1_first_i      (d1_first),
      .d1_bad_i        (d1_bad),
      .d1_corr_i       (d1_corr),
      .ans_bad_i       (ans_bad),
      .ans_corr_i      (ans_corr),
      .ans_idx_i       (ans_stage_idx),
      .wr_take_i       (wr_take),
      .wr_victim_i     (wr_offer_victim),
      .wr_idx_i        (wr_offer_idx),
      .mw_bad_i        (mw_bad),
      .mw_corr_i       (mw_corr),
      .wb_wr_take_i    (wb_wr_take),
      .wb_wr_pid_i     (wb_wr.pid),
      .wb_wr_maint_i   (wb_wr_maint),
      .wb_poison_i     (wb_poison),
      .wb_poison_line_i(wb_poison_line),
      .wb_b_line_i     (wb_b_line),
      .wb_sent_corr_i  (wb_sent_corr),
      .wb_sent_uncorr_i(wb_sent_uncorr),
      .wb_sent_line_i  (wb_sent_line),
      .mem_rret_i      (mem_rret_i),
      .mem_bret_i      (mem_bret_i),
      .wback_o         (wback_o),
      .wback_pid_o     (wback_pid_o),
      .mem_err_o       (mem_err_o),
      .ecc_corr_o      (ecc_corr_o),
      .ecc_uncorr_o    (ecc_uncorr_o),
      .err_o           (err_o)
  );

  // ASSERTIONS
  if (Entries > 64) begin : g_entries_check
    $error("cb_mshr supports at most 64 MSHRs per slice");
  end

  one_miss_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && alloc_new |-> !any_fill_match);

  merge_into_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && act == ActMerge && !alloc_new |-> valid_q[match_idx] && !targets_full);

  install_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && k1_q.op.kind == OpInstall |->
      valid_q[inst_idx] && inst_q[inst_idx] == InstIssued);

  maint_take_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_wb_take_i |-> !take_any && !reloc_wb_take_i && wb_free_any);

  reloc_take_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reloc_wb_take_i |-> !take_any && wb_free_any);

  stale_request_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale |-> is_request);

  sae_relocation_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_k1 && k1_q.op.kind == OpReloc && k1_q.sae |-> k1_q.op.wb_valid);

endmodule
