// Eligibility and grants of one partition at the slice queues and issue stage.
module slice_grants
  import cb_pkg::*;
#(
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned Reach = 0,  // see reach_goals
    parameter int unsigned Credits = 2  // issue credits, 14 in the design
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic           [NumPorts-1:0]  lreq_valid_i,
    input cb_lreq_t       [NumPorts-1:0]  lreq_i,
    input cb_part_cfg_t   [NumParts-1:0]  part_cfg_i,
    input logic           [  ShareW-1:0]  rekey_share_i,
    input logic                           credit_i,
    input logic                           issue_stop_i,
    input logic                           rekey_mode_i,
    input cb_commit_t                     commit_i,
    input logic           [NumParts-1:0]  wake_i,
    input cb_inst_offer_t [NumParts-1:0]  inst_offer_i,
    input logic                           svc_valid_i,
    input cb_op_t                         svc_op_i,
    input pid_t                           watch_i
);

  function automatic cb_cfg_t formal_cfg();
    cb_cfg_t cfg;
    cfg = CbCfgReduced;
    cfg.PartQueueDepth = QueueDepth;
    cfg.IngressDepth = 2;
    cfg.WdataSlots = 2;
    cfg.FrontBufDepth = Credits;
    return cfg;
  endfunction

  localparam cb_cfg_t Cfg = formal_cfg();

  // DESIGN
  logic  [NumPorts-1:0] lreq_ready;
  logic                 issue_valid;
  cb_op_t               issue_op;
  gen_t  [NumParts-1:0] part_gen;
  logic  [NumParts-1:0] inst_take;
  logic                 svc_take;
  line_t                wd_rd_data;
  logic  [NumParts-1:0] stall_full;
  logic                 issue_refill;
  logic  [NumPorts-1:0][NumParts-1:0] lreq_part;

  for (genvar port = 0; port < NumPorts; port++) begin : g_lreq_part
    assign lreq_part[port] = NumParts'(1) << lreq_i[port].pid;
  end

  // RESET
  logic unit_rst_n;

  unit_reset u_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .unit_rst_no(unit_rst_n)
  );

  cb_xbar_slice #(
      .Cfg    (Cfg),
      .SliceId(0)
  ) u_slice (
      .clk_i        (clk_i),
      .rst_ni       (unit_rst_n),
      .lreq_valid_i (lreq_valid_i),
      .lreq_i       (lreq_i),
      .lreq_part_i  (lreq_part),
      .lreq_data_i  ('0),
      .lreq_ready_o (lreq_ready),
      .part_cfg_i   (part_cfg_i),
      .rekey_share_i(rekey_share_i),
      .issue_valid_o(issue_valid),
      .issue_op_o   (issue_op),
      .issue_refill_o(issue_refill),
      .credit_i     (credit_i),
      .issue_stop_i (issue_stop_i),
      .rekey_mode_i (rekey_mode_i),
      .part_gen_o   (part_gen),
      .commit_i     (commit_i),
      .wake_i       (wake_i),
      .inst_offer_i (inst_offer_i),
      .inst_take_o  (inst_take),
      .svc_valid_i  (svc_valid_i),
      .svc_op_i     (svc_op_i),
      .svc_take_o   (svc_take),
      .wd_rd_i      ('0),
      .wd_rd_data_o (wd_rd_data),
      .stall_full_o (stall_full)
  );

  // QUEUE STATE
  logic [NumParts-1:0] issued_any;

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    assign issued_any[part] =
        (u_slice.g_part[part].u_queue.issue_q != u_slice.g_part[part].u_queue.commit_q);
  end

  // INPUT CONTRACT
  // Weights, share and the watched partition are set in reset and then hold.
  // Partition numbers stay below the package's count, which matters only when
  // the package is narrowed.
  // A credit returns only for an op that is out, and the stop and the rekey
  // mode are free.
  // Only the oldest issued request of a partition commits or retries, an
  // install offer stays until it is taken, and a line request stays until it
  // is accepted. Wakes, issue slots and service work are free.
  logic                          first_q = 1'b1;  // formal start only
  cb_part_cfg_t [NumParts-1:0]   part_cfg_q;
  logic         [  ShareW-1:0]   share_q;
  pid_t                          watch_q;
  logic         [NumParts-1:0]   offer_q;
  logic         [NumPorts-1:0]   lreq_wait_q;
  cb_lreq_t     [NumPorts-1:0]   lreq_q;

  always_ff @(posedge clk_i) begin
    first_q     <= 1'b0;
    part_cfg_q  <= part_cfg_i;
    share_q     <= rekey_share_i;
    watch_q     <= watch_i;
    lreq_q      <= lreq_i;
    lreq_wait_q <= lreq_valid_i & ~lreq_ready;
    for (int unsigned part = 0; part < NumParts; part++) begin
      offer_q[part] <= inst_offer_i[part].valid && !inst_take[part];
    end
  end

  always_comb begin
    assume (rekey_share_i < ShareW'(16));
    assume (32'(watch_i) < NumParts && 32'(commit_i.pid) < NumParts);
    assume (!commit_i.valid || issued_any[commit_i.pid]);
    assume (!credit_i || issue_valid ||
            32'(u_slice.u_issue.credit_q) < Cfg.FrontBufDepth);
    for (int unsigned part = 0; part < NumParts; part++) begin
      if (offer_q[part]) assume (inst_offer_i[part].valid);
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      assume (lreq_i[port].mask == '0 && 32'(lreq_i[port].pid) < NumParts);
      if (lreq_wait_q[port]) assume (lreq_valid_i[port] && lreq_i[port] == lreq_q[port]);
    end
    if (!first_q) begin
      assume (part_cfg_i == part_cfg_q);
      assume (rekey_share_i == share_q);
      assume (watch_i == watch_q);
    end
  end

  // WATCHED PARTITION
  // The bound on grants to others follows from the arbiter proof, so only the
  // eligibility and grant properties are checked here.
  slice_grant_check #(
      .CheckBound(1'b0)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .part_i            (watch_i),
      .eligible_i        (u_slice.eligible),
      .part_grant_i      (u_slice.part_grant),
      .part_grant_valid_i(u_slice.part_grant_valid),
      .queue_issue_i     (u_slice.queue_issue),
      .inst_take_i       (inst_take),
      .commit_i          (commit_i),
      .part_cfg_i        (part_cfg_i)
  );

  // REACHABILITY
  // The watched partition is granted its queued request after waiting through
  // grants to others, is granted an install, and is retried and then granted
  // again.
  logic retried_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) retried_q <= 1'b0;
    else if (commit_i.valid && commit_i.retry && commit_i.pid == watch_i) retried_q <= 1'b1;
  end

  localparam int unsigned Goals = 3;

  logic [Goals-1:0] goal;

  assign goal[0] = u_check.granted && u_slice.queue_issue[watch_i] &&
      u_check.waited_grants_q >= 2;
  assign goal[1] = u_check.granted && inst_take[watch_i];
  assign goal[2] = u_check.granted && retried_q;

  reach_goals #(
      .Goals(Goals),
      .Reach(Reach)
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .goal_i(goal)
  );

endmodule
