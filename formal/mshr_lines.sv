// MSHR file at two MSHRs under tag misses, with its checker.
module mshr_lines
  import cb_pkg::*;
#(
    parameter int unsigned NumMshr = 2,
    parameter int unsigned Reach = 0  // see reach_goals
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input cb_pipe_t                             t3_i,
    input logic                                 hold_back_i,
    input gen_t           [  NumParts-1:0]      part_gen_i,
    input cb_part_cfg_t   [  NumParts-1:0]      part_cfg_i,
    input logic           [  NumParts-1:0]      inst_take_i,
    input line_t                                wd_rd_data_i,
    input logic           [NumStreams-1:0]      rand_avail_i,
    input rand_t          [NumStreams-1:0]      rand_head_i,
    input cb_alloc_rsp_t                        alloc_rsp_i,
    input logic                                 decl_hit_i,
    input logic                                 line_ok_i,
    input cb_victim_t                           victim_i,
    input logic                                 rd_pending_i,
    input logic                                 wr_pending_i,
    input logic                                 d_rd_valid_i,
    input cb_slc_rdrsp_t                        d_rd_i,
    input logic                                 d_wr_valid_i,
    input cb_slc_wrack_t                        d_wr_i,
    input logic                                 rsp_rd_ready_i,
    input logic                                 rsp_wr_ready_i,
    input logic                                 mem_rd_ready_i,
    input logic                                 mem_wr_ready_i,
    input cb_mem_rret_t                         mem_rret_i,
    input cb_mem_bret_t                         mem_bret_i,
    input logic           [  NumParts-1:0]      rd_token_ok_i,
    input logic           [  NumParts-1:0]      wr_token_ok_i
);

  // LOCAL CONFIGURATION
  // The reduced configuration with two MSHRs and two targets each, the fewest at
  // which two misses meet on one line and a merge can fill an MSHR.
  function automatic cb_cfg_t formal_cfg();
    cb_cfg_t cfg;
    cfg = CbCfgReduced;
    cfg.NumMshr = NumMshr;
    cfg.MshrTargets = 2;
    cfg.NumWb = 2;
    return cfg;
  endfunction

  localparam cb_cfg_t Cfg = formal_cfg();
  localparam int unsigned Targets = Cfg.MshrTargets;

  logic                            rsp_hold;
  cb_pipe_t                        k;
  cb_commit_t                      commit;
  logic           [NumParts-1:0]   wake;
  cb_inst_offer_t [NumParts-1:0]   inst_offer;
  cb_wd_rd_t                       wd_rd;
  logic                            part_pop;
  pid_t                            part_pop_pid;
  cb_alloc_req_t                   alloc_req;
  logic                            rsp_rd_valid;
  cb_slc_rdrsp_t                   rsp_rd;
  logic                            rsp_wr_valid;
  cb_slc_wrack_t                   rsp_wr;
  cb_mem_rd_t                      mem_rd;
  cb_mem_wr_t                      mem_wr;
  logic           [NumParts-1:0]   rd_wait;
  logic           [NumParts-1:0]   wr_wait;
  logic                            hit;
  pid_t                            hit_pid;
  logic                            miss;
  pid_t                            miss_pid;
  logic                            wback;
  pid_t                            wback_pid;
  logic           [NumParts-1:0]   stall_quota;
  logic           [NumParts-1:0]   stall_hazard;
  logic           [NumParts-1:0]   stall_rand;
  logic           [         1:0]   mem_err;
  cb_err_evt_t                     err;

  cb_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .t3_i          (t3_i),
      .hold_back_i   (hold_back_i),
      .rsp_hold_o    (rsp_hold),
      .k_o           (k),
      .part_gen_i    (part_gen_i),
      .part_cfg_i    (part_cfg_i),
      .commit_o      (commit),
      .wake_o        (wake),
      .inst_offer_o  (inst_offer),
      .inst_take_i   (inst_take_i),
      .wd_rd_o       (wd_rd),
      .wd_rd_data_i  (wd_rd_data_i),
      .wd_rd_uncorr_i(1'b0),
      .rand_avail_i  (rand_avail_i),
      .rand_head_i   (rand_head_i),
      .part_pop_o    (part_pop),
      .part_pop_pid_o(part_pop_pid),
      .alloc_req_o   (alloc_req),
      .alloc_rsp_i   (alloc_rsp_i),
      .decl_hit_i    (decl_hit_i),
      .line_ok_i     (line_ok_i),
      .victim_i      (victim_i),
      .rd_pending_i  (rd_pending_i),
      .wr_pending_i  (wr_pending_i),
      .d_rd_valid_i  (d_rd_valid_i),
      .d_rd_i        (d_rd_i),
      .d_wr_valid_i  (d_wr_valid_i),
      .d_wr_i        (d_wr_i),
      .rsp_rd_valid_o(rsp_rd_valid),
      .rsp_rd_o      (rsp_rd),
      .rsp_rd_ready_i(rsp_rd_ready_i),
      .rsp_wr_valid_o(rsp_wr_valid),
      .rsp_wr_o      (rsp_wr),
      .rsp_wr_ready_i(rsp_wr_ready_i),
      .mem_rd_o      (mem_rd),
      .mem_rd_ready_i(mem_rd_ready_i),
      .mem_wr_o      (mem_wr),
      .mem_wr_ready_i(mem_wr_ready_i),
      .mem_rret_i    (mem_rret_i),
      .mem_bret_i    (mem_bret_i),
      .rd_token_ok_i (rd_token_ok_i),
      .wr_token_ok_i (wr_token_ok_i),
      .rd_wait_o     (rd_wait),
      .wr_wait_o     (wr_wait),
      .hit_o         (hit),
      .hit_pid_o     (hit_pid),
      .miss_o        (miss),
      .miss_pid_o    (miss_pid),
      .wback_o       (wback),
      .wback_pid_o   (wback_pid),
      .stall_quota_o (stall_quota),
      .stall_hazard_o(stall_hazard),
      .stall_rand_o  (stall_rand),
      .mem_err_o     (mem_err),
      .err_o         (err)
  );

  // INPUT CONTRACT
  // Requests arrive as tag misses with no SAE. Installs, victim messages and
  // maintenance are left out of this proof. Memory answers only a fetch or a
  // write that is outstanding, and the configuration holds still.
  logic                          first_q = 1'b1;  // formal start only
  cb_part_cfg_t [NumParts-1:0]   part_cfg_q;

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    part_cfg_q <= part_cfg_i;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    assume (t3_i.op.kind inside {OpNone, OpRead, OpWrite, OpStash});
    assume (t3_i.valid || t3_i.op.kind == OpNone);
    assume (!t3_i.hit && !t3_i.sae && !t3_i.tag_uncorr);
    assume (!t3_i.op.drop && !t3_i.op.refuse);  // no lost queue word
    assume (!victim_i.valid);
    assume (!alloc_rsp_i.victim);
    assume (!d_rd_valid_i && !d_wr_valid_i && !rd_pending_i && !wr_pending_i);
    assume (!mem_rret_i.valid || ((mem_rret_i.id < MemIdW'(NumMshr)) &&
        u_mshr.fetch_wait_q[mem_rret_i.id[$clog2(NumMshr)-1:0]]));
    assume (!mem_bret_i.valid || ((mem_bret_i.id < MemIdW'(NumMshr)) &&
        u_mshr.wr_wait_q[mem_bret_i.id[$clog2(NumMshr)-1:0]]));
    assume (!(mem_rret_i.valid && mem_bret_i.valid &&
        (mem_rret_i.id == mem_bret_i.id)));
    if (!first_q) begin
      assume (part_cfg_i == part_cfg_q);
    end
  end

  mshr_lines_check #(
      .Entries(NumMshr),
      .Targets(Targets)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_q     (u_mshr.valid_q),
      .active_q    (u_mshr.active_q),
      .line_q      (u_mshr.line_q),
      .retire      (u_mshr.retire),
      .tgt_valid_q (u_mshr.tgt_valid_q),
      .tgt_due_q   (u_mshr.tgt_due_q),
      .commit_k1   (u_mshr.commit_k1),
      .is_request  (u_mshr.is_request),
      .stale       (u_mshr.stale),
      .hit         (u_mshr.k1_q.hit),
      .act         (u_mshr.act),
      .alloc_new   (u_mshr.alloc_new),
      .new_idx     (u_mshr.new_idx),
      .match_idx   (u_mshr.match_idx),
      .next_target (u_mshr.next_target),
      .rd_clear    (u_mshr.rd_clear),
      .rd_clear_idx(u_mshr.rd_clear_idx),
      .rd_clear_tgt(u_mshr.rd_clear_tgt),
      .wr_clear    (u_mshr.wr_clear),
      .wr_clear_idx(u_mshr.wr_clear_idx),
      .wr_clear_tgt(u_mshr.wr_clear_tgt)
  );

  // REACHABILITY
  // Both MSHRs hold lines together, a second request merges into an MSHR, a
  // read target is answered, and an MSHR retires that held two targets.
  logic [NumMshr-1:0] two_targets;

  for (genvar entry = 0; entry < NumMshr; entry++) begin : g_entry
    assign two_targets[entry] = u_mshr.tgt_valid_q[entry] == '1;
  end

  localparam int unsigned Goals = 4;

  logic [Goals-1:0] goal;

  assign goal[0] = u_mshr.valid_q == '1;
  assign goal[1] = u_check.merged;
  assign goal[2] = u_mshr.rd_clear;
  assign goal[3] = (u_mshr.retire & two_targets) != '0;

  reach_goals #(
      .Goals(Goals),
      .Reach(Reach)
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .goal_i(goal)
  );

endmodule
