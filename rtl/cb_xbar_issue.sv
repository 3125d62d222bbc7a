// Issue stage of one slice: credits, refill cycles, arbiter and queue words.
module cb_xbar_issue
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned WbufSlotW = (Cfg.WdataSlots > 1) ? $clog2(Cfg.WdataSlots) : 1,
    localparam int unsigned QueuePtrW = (Cfg.PartQueueDepth > 1) ? $clog2(Cfg.PartQueueDepth) : 1,
    localparam int unsigned QueueRowW = PidW + QueuePtrW,
    localparam int unsigned RouteW = 1 + PortW + RobTagW + WSlotW,
    localparam int unsigned RouteCodeW = RouteW + secded_check_width(RouteW),
    localparam int unsigned RequestW = 1 + LineAddrW + StrbW,
    localparam int unsigned RequestCodeW = RequestW + secded_check_width(RequestW),
    localparam int unsigned QueueCodeW = RequestCodeW + 2 * RouteCodeW,
    localparam int unsigned ReleaseW = 1 + PortW + WbufSlotW,
    localparam int unsigned ReleaseCodeW = ReleaseW + secded_check_width(ReleaseW),
    localparam int unsigned ReleaseWordW = 2 * ReleaseCodeW
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // configuration
    input  cb_part_cfg_t   [    NumParts-1:0]                part_cfg_i,
    input  logic           [      ShareW-1:0]                rekey_share_i,
    // slice
    input  logic                                             credit_i,
    input  logic                                             issue_stop_i,
    input  logic                                             rekey_mode_i,
    output logic                                             issue_valid_o,
    output cb_op_t                                           issue_op_o,
    output logic                                             issue_refill_o,
    // verilator lint_off UNUSEDSIGNAL
    // The retry cause is counted by the slice, not here.
    input  cb_commit_t                                       commit_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cb_inst_offer_t [    NumParts-1:0]                inst_offer_i,
    output logic           [    NumParts-1:0]                inst_take_o,
    input  logic                                             svc_valid_i,
    input  cb_op_t                                           svc_op_i,
    output logic                                             svc_take_o,
    // partition queues
    input  logic           [    NumParts-1:0]                queue_ready_i,
    input  gen_t           [    NumParts-1:0]                part_gen_i,
    input  logic           [    NumParts-1:0][QueueRowW-1:0] issue_row_i,
    input  logic           [    NumParts-1:0][QueueRowW-1:0] commit_row_i,
    output logic           [    NumParts-1:0]                eligible_o,
    output logic                                             part_grant_valid_o,
    output logic           [    NumParts-1:0]                part_grant_o,
    output logic           [    NumParts-1:0]                queue_issue_o,
    // staged enqueue
    input  logic                                             stage_valid_i,
    input  logic           [   QueueRowW-1:0]                stage_row_i,
    input  op_kind_e                                         stage_kind_i,
    input  line_addr_t                                       stage_line_i,
    input  rob_tag_t                                         stage_tag_i,
    input  wslot_t                                           stage_wslot_i,
    input  port_id_t                                         stage_port_i,
    input  strb_t                                            stage_mask_i,
    // queue and release RAMs
    output logic                                             queue_we_o,
    output logic           [   QueueRowW-1:0]                queue_waddr_o,
    output logic           [  QueueCodeW-1:0]                queue_wdata_o,
    output logic                                             queue_re_o,
    output logic           [   QueueRowW-1:0]                queue_raddr_o,
    input  logic           [  QueueCodeW-1:0]                queue_rdata_i,
    output logic                                             release_we_o,
    output logic           [ReleaseWordW-1:0]                release_wdata_o,
    output logic                                             release_re_o,
    output logic           [   QueueRowW-1:0]                release_raddr_o,
    input  logic           [ReleaseWordW-1:0]                release_rdata_i,
    // write-slot release
    output logic                                             release_valid_o,
    output port_id_t                                         release_port_o,
    output logic           [   WbufSlotW-1:0]                release_slot_o,
    // write-data check, reported here
    input  logic                                             wd_corrected_i,
    input  logic                                             wd_uncorrectable_i,
    input  port_id_t                                         wd_port_i,
    input  logic           [   WbufSlotW-1:0]                wd_slot_i,
    output logic                                             ecc_corr_o,
    output logic                                             ecc_uncorr_o,
    output cb_err_evt_t                                      err_o
);

  localparam int unsigned RoundSlots = 16;
  localparam int unsigned CreditW = $clog2(Cfg.FrontBufDepth + 1);
  localparam logic [ShareW-1:0] MaxShare = ShareW'(RoundSlots);

  // The routing part of a queue word is stored twice, and the release word
  // too, so a single lost code word neither leaves a request unanswered nor
  // a write slot busy.
  typedef struct packed {
    logic     write;
    port_id_t port;
    rob_tag_t tag;
    wslot_t   wslot;
  } route_t;

  typedef struct packed {
    logic       stash;
    line_addr_t line;
    strb_t      mask;
  } request_t;

  typedef struct packed {
    logic                 write;
    port_id_t             port;
    logic [WbufSlotW-1:0] slot;
  } release_t;

  typedef logic [QueueRowW-1:0] queue_row_t;

  // CREDITS
  // One credit per place of the slice's front buffer. An issue of any kind
  // takes one and every registered pulse from the slice returns one.
  logic [CreditW-1:0] credit_q;
  logic               can_issue;
  logic               issued;

  assign can_issue = (credit_q != '0) && !issue_stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(Cfg.FrontBufDepth);
    end else if (issued && !credit_i) begin
      credit_q <= credit_q - 1'b1;
    end else if (credit_i && !issued) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // REFILL CYCLES
  // During a rekey the first REKEY_SHARE cycles of every 16 belong to the
  // cipher's refill. The counter runs whatever is issued or stalled, so no
  // partition's traffic can move the rotation.
  logic [       3:0] refill_slot_q;
  logic [ShareW-1:0] refill_share_q;
  logic              refill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_slot_q  <= '0;
      refill_share_q <= '0;
    end else begin
      refill_slot_q <= refill_slot_q + 1'b1;
      if (refill_slot_q == 4'd15) begin
        refill_share_q <= (rekey_share_i > MaxShare) ? MaxShare : rekey_share_i;
      end
    end
  end

  assign refill = rekey_mode_i && (ShareW'(refill_slot_q) < refill_share_q);

  // ISSUE ARBITER
  // Refill cycles take the service ops that leave the cipher's first
  // datapath free (walk-reads, relocations and maintenance by line) and then
  // installs, by their own round robin, so the partition arbiter sees them as
  // cycles without a slot and keeps its pointer. During a rekey maintenance by
  // address takes the ordinary service share, because it needs both datapaths.
  logic [NumParts-1:0]              offer_valid;
  logic [NumParts-1:0][WeightW-1:0] weights;
  logic                             svc_walk;
  logic                             refill_svc;
  logic                             refill_install;
  logic [NumParts-1:0]              refill_grant;
  pid_t                             refill_pid;
  logic                             slot;
  logic                             svc_grant;
  logic                             part_grant_valid;
  logic [NumParts-1:0]              part_grant;
  pid_t                             part_grant_idx;
  logic [NumParts-1:0]              queue_issue;
  logic                             any_offer;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      offer_valid[part] = inst_offer_i[part].valid;
      weights[part]     = part_cfg_i[part].weight;
    end
  end

  assign eligible_o = offer_valid | queue_ready_i;
  assign any_offer = |offer_valid;
  assign svc_walk   = (svc_op_i.kind == OpWalk) || (svc_op_i.kind == OpReloc) ||
      (svc_op_i.kind == OpMaintLine);
  assign refill_svc = can_issue && refill && svc_valid_i && svc_walk;
  assign refill_install = can_issue && refill && !refill_svc && any_offer;
  assign slot = can_issue && !refill;

  cb_rr_arb #(
      .N(NumParts)
  ) u_refill_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (offer_valid),
      .take_i   (refill_install),
      .gnt_o    (refill_grant),
      .gnt_idx_o(refill_pid),
      // verilator lint_off PINCONNECTEMPTY
      // Any offer is the same as a valid grant.
      .valid_o  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  cb_issue_arb #(
      .NumReq    (NumParts),
      .WeightW   (WeightW),
      .ShareW    (ShareW),
      .RoundSlots(RoundSlots)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_i            (slot),
      .eligible_i        (eligible_o),
      .weight_i          (weights),
      .svc_valid_i       (svc_valid_i && !(rekey_mode_i && svc_walk)),
      .share_i           (rekey_share_i),
      .svc_grant_o       (svc_grant),
      .part_grant_valid_o(part_grant_valid),
      .part_grant_o      (part_grant),
      .part_grant_idx_o  (part_grant_idx)
  );

  // A partition offers its install ahead of its queued requests. The takes
  // use the one-hot grant, so no select of the offers sits on their path.
  assign queue_issue        = part_grant & ~offer_valid;
  assign inst_take_o        = (part_grant & offer_valid) | (refill_install ? refill_grant : '0);
  assign svc_take_o         = svc_grant || refill_svc;
  assign issued             = svc_take_o || part_grant_valid || refill_install;

  // A partition's grant includes its install taken in a refill cycle, while
  // the grant valid stays that of the DRR arbiter, whose grants alone count
  // towards a partition's wait bound.
  assign part_grant_valid_o = part_grant_valid;
  assign part_grant_o       = part_grant | (refill_install ? refill_grant : '0);
  assign queue_issue_o      = queue_issue;

  // QUEUE WORD WRITE
  route_t                      stage_route;
  request_t                    stage_request;
  release_t                    stage_release;
  logic     [  QueueCodeW-1:0] queue_wcode;
  logic     [  RouteCodeW-1:0] route_wcode;
  logic     [RequestCodeW-1:0] request_wcode;
  logic     [ReleaseCodeW-1:0] release_wcode;

  always_comb begin
    stage_route.write   = stage_kind_i != OpRead;
    stage_route.port    = stage_port_i;
    stage_route.tag     = stage_tag_i;
    stage_route.wslot   = stage_wslot_i;
    stage_request.stash = stage_kind_i == OpStash;
    stage_request.line  = stage_line_i;
    stage_request.mask  = stage_mask_i;
    stage_release.write = stage_kind_i != OpRead;
    stage_release.port  = stage_port_i;
    stage_release.slot  = stage_wslot_i[WbufSlotW-1:0];
  end

  cb_secded_enc #(
      .DataWidth(RouteW)
  ) u_route_enc (
      .data_i(stage_route),
      .code_o(route_wcode)
  );

  cb_secded_enc #(
      .DataWidth(RequestW)
  ) u_enc (
      .data_i(stage_request),
      .code_o(request_wcode)
  );

  cb_secded_enc #(
      .DataWidth(ReleaseW)
  ) u_release_enc (
      .data_i(stage_release),
      .code_o(release_wcode)
  );

  assign queue_wcode     = {route_wcode, route_wcode, request_wcode};

  assign queue_we_o      = stage_valid_i;
  assign queue_waddr_o   = stage_row_i;
  assign queue_wdata_o   = queue_wcode;
  assign release_we_o    = stage_valid_i;
  assign release_wdata_o = {release_wcode, release_wcode};

  // QUEUE READ
  // A grant in the cycle the staged word reaches the RAM takes the staged
  // word. Which partition would read the staged row is known before the grant.
  logic [  NumParts-1:0] stage_hit;
  logic                  bypass_q;
  logic [QueueCodeW-1:0] bypass_code_q;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      stage_hit[part] = stage_valid_i && (issue_row_i[part] == stage_row_i);
    end
  end

  assign queue_re_o    = |queue_issue;
  assign queue_raddr_o = issue_row_i[part_grant_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= |(queue_issue & stage_hit);
    end
  end

  always_ff @(posedge clk_i) begin
    bypass_code_q <= queue_wcode;
  end

  // RELEASE READ
  // A commit without retry reads the slot of its write, which is released in
  // the next cycle. A retried write is issued again and reads its data again.
  logic       release_read_q;
  queue_row_t release_row_q;
  release_t   release_first;
  release_t   release_second;
  logic       release_first_corrected;
  logic       release_second_corrected;
  logic       release_first_lost;
  logic       release_second_lost;
  logic       release_both_lost;
  release_t   released;

  assign release_re_o    = commit_i.valid && !commit_i.retry;
  assign release_raddr_o = commit_row_i[commit_i.pid];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_read_q <= 1'b0;
    end else begin
      release_read_q <= release_re_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_re_o) begin
      release_row_q <= release_raddr_o;
    end
  end

  cb_secded_dec #(
      .DataWidth(ReleaseW)
  ) u_release_dec (
      .code_i         (release_read_q ? release_rdata_i[ReleaseCodeW-1:0] : '0),
      .data_o         (release_first),
      .corrected_o    (release_first_corrected),
      .uncorrectable_o(release_first_lost)
  );

  cb_secded_dec #(
      .DataWidth(ReleaseW)
  ) u_release_copy_dec (
      .code_i         (release_read_q ? release_rdata_i[ReleaseWordW-1:ReleaseCodeW] : '0),
      .data_o         (release_second),
      .corrected_o    (release_second_corrected),
      .uncorrectable_o(release_second_lost)
  );

  // Only a release whose two copies are both lost leaves its slot busy.
  assign release_both_lost = release_first_lost && release_second_lost;
  assign released          = release_first_lost ? release_second : release_first;
  assign release_valid_o   = release_read_q && released.write && !release_both_lost;
  assign release_port_o    = released.port;
  assign release_slot_o    = released.slot;

  // ISSUE REGISTER
  // The registered RAM output stands in for the queue fields of the issue
  // register. The slice takes every op in the cycle it is presented.
  logic       issue_valid_q;
  logic       issue_queued_q;  // queue fields come from the RAM
  logic       issue_refill_q;
  queue_row_t issue_row_q;
  cb_op_t     issue_op_q;
  cb_op_t     granted_op;
  logic       grant_install;
  pid_t       install_pid;

  assign grant_install = refill_install || (part_grant_valid && offer_valid[part_grant_idx]);
  assign install_pid   = refill_install ? refill_pid : part_grant_idx;

  // verilator lint_off UNUSEDSIGNAL
  // The offer's valid bit is known from the grant.
  cb_inst_offer_t offer;
  // verilator lint_on UNUSEDSIGNAL

  assign offer = inst_offer_i[install_pid];

  always_comb begin
    granted_op = '0;
    if (svc_take_o) begin
      granted_op = svc_op_i;
    end else if (grant_install) begin
      granted_op.kind     = OpInstall;
      granted_op.pid      = install_pid;
      granted_op.line     = offer.line;
      granted_op.mshr     = offer.mshr;
      granted_op.dline    = offer.dline;
      granted_op.tie      = offer.tie;
      granted_op.dirty    = offer.dirty;
      granted_op.wb_valid = 1'b1;
      granted_op.wb       = offer.wb;
    end else begin
      granted_op.pid = part_grant_idx;
      granted_op.gen = part_gen_i[part_grant_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= 1'b0;
      issue_queued_q <= 1'b0;
      issue_refill_q <= 1'b0;
    end else begin
      issue_valid_q  <= issued;
      issue_queued_q <= queue_re_o;
      issue_refill_q <= refill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issued) begin
      issue_op_q <= granted_op;
    end
    if (queue_re_o) begin
      issue_row_q <= queue_raddr_o;
    end
  end

  // QUEUE WORD CHECK
  // The decoders see zeros, a valid code word, while no queued op is
  // presented, because the RAM output holds no written word before the first
  // read.
  logic     [QueueCodeW-1:0] issued_code;
  route_t                    route_first;
  route_t                    route_second;
  route_t                    route;
  request_t                  issued_request;
  logic                      route_first_corrected;
  logic                      route_second_corrected;
  logic                      route_first_lost;
  logic                      route_second_lost;
  logic                      route_lost;
  logic                      request_corrected;
  logic                      request_lost;
  logic                      issue_taken;

  assign issued_code = issue_queued_q ? (bypass_q ? bypass_code_q : queue_rdata_i) : '0;
  assign issue_taken = issue_valid_q && issue_queued_q;

  cb_secded_dec #(
      .DataWidth(RouteW)
  ) u_route_dec (
      .code_i         (issued_code[RequestCodeW+:RouteCodeW]),
      .data_o         (route_first),
      .corrected_o    (route_first_corrected),
      .uncorrectable_o(route_first_lost)
  );

  cb_secded_dec #(
      .DataWidth(RouteW)
  ) u_route_copy_dec (
      .code_i         (issued_code[QueueCodeW-1-:RouteCodeW]),
      .data_o         (route_second),
      .corrected_o    (route_second_corrected),
      .uncorrectable_o(route_second_lost)
  );

  cb_secded_dec #(
      .DataWidth(RequestW)
  ) u_dec (
      .code_i         (issued_code[RequestCodeW-1:0]),
      .data_o         (issued_request),
      .corrected_o    (request_corrected),
      .uncorrectable_o(request_lost)
  );

  assign route_lost = route_first_lost && route_second_lost;
  assign route      = route_first_lost ? route_second : route_first;

  // Only queued requests carry a requester and a byte mask, so those fields
  // are not registered. A request that lost its own fields or its first
  // routing copy is refused at K with SLVERR. One that lost both routing
  // copies cannot be answered, and is dropped at K so that its queue can
  // move on.
  always_comb begin
    issue_op_o        = issue_op_q;
    issue_op_o.port   = '0;
    issue_op_o.tag    = '0;
    issue_op_o.wslot  = '0;
    issue_op_o.mask   = '0;
    issue_op_o.refuse = 1'b0;
    issue_op_o.drop   = 1'b0;
    if (issue_queued_q) begin
      issue_op_o.line = issued_request.line;
      if (route_lost) begin
        issue_op_o.kind = OpRead;
        issue_op_o.drop = 1'b1;
      end else begin
        issue_op_o.port  = route.port;
        issue_op_o.tag   = route.tag;
        issue_op_o.wslot = route.wslot;
        if (request_lost || route_first_lost) begin
          issue_op_o.kind   = route.write ? OpWrite : OpRead;
          issue_op_o.refuse = 1'b1;
        end else begin
          issue_op_o.mask = issued_request.mask;
          if (!route.write) begin
            issue_op_o.kind = OpRead;
          end else if (issued_request.stash) begin
            issue_op_o.kind = OpStash;
          end else begin
            issue_op_o.kind = OpWrite;
          end
        end
      end
    end
  end

  assign issue_valid_o  = issue_valid_q;
  assign issue_refill_o = issue_refill_q;

  // ERROR REPORTS
  // Each counter takes one event a cycle, so errors of two stores in one
  // cycle count once, and only the first in this order is logged. An entry
  // that lost both copies is logged as its own kind.
  logic       issue_corrected;
  logic       issue_route_bad;
  logic       issue_request_bad;
  logic       release_bad;
  logic       release_corrected;
  pid_t       issue_pid;
  pid_t       release_pid;
  logic [4:0] issue_position;
  logic [4:0] release_position;

  assign issue_corrected = issue_taken &&
      (route_first_corrected || route_second_corrected || request_corrected);
  assign issue_route_bad = issue_taken && (route_first_lost || route_second_lost);
  assign issue_request_bad = issue_taken && request_lost;
  assign release_bad = release_read_q && (release_first_lost || release_second_lost);
  assign release_corrected = release_read_q &&
      (release_first_corrected || release_second_corrected);
  assign issue_pid = issue_row_q[QueueRowW-1:QueuePtrW];
  assign release_pid = release_row_q[QueueRowW-1:QueuePtrW];
  assign issue_position = 5'(issue_row_q[QueuePtrW-1:0]);
  assign release_position = 5'(release_row_q[QueuePtrW-1:0]);

  always_comb begin
    ecc_corr_o   = issue_corrected || release_corrected || wd_corrected_i;
    ecc_uncorr_o = issue_route_bad || issue_request_bad || release_bad || wd_uncorrectable_i;
    err_o        = '0;
    if (issue_taken && route_lost) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrLost,
          where: xbar_err_where(XbarQueueRoute, '0, issue_pid, issue_position)
      };
    end else if (release_read_q && release_both_lost) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrLost,
          where: xbar_err_where(XbarRelease, '0, release_pid, release_position)
      };
    end else if (issue_route_bad) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrXbar,
          where: xbar_err_where(XbarQueueRoute, '0, issue_pid, issue_position)
      };
    end else if (issue_request_bad) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrXbar,
          where: xbar_err_where(XbarQueueRequest, '0, issue_pid, issue_position)
      };
    end else if (release_bad) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrXbar,
          where: xbar_err_where(XbarRelease, '0, release_pid, release_position)
      };
    end else if (wd_uncorrectable_i) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrXbar,
          where: xbar_err_where(XbarWriteData, wd_port_i, '0, 5'(wd_slot_i))
      };
    end
  end

  // ASSERTIONS
  credit_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(Cfg.FrontBufDepth));

  issue_needs_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued |-> credit_q != '0);

  no_credit_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_i && !issued |-> credit_q < CreditW'(Cfg.FrontBufDepth));

  no_issue_in_stop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_stop_i |-> !issued);

  refill_kinds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issued && refill |-> (svc_take_o && svc_walk) || (inst_take_o != '0));

  one_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {svc_take_o, inst_take_o, queue_issue}
  ));

  install_take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (inst_take_o & ~offer_valid) == '0);

  svc_take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) svc_take_o |-> svc_valid_i);

  commit_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(commit_i.valid));

endmodule
