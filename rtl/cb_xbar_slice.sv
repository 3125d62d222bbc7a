// Crossbar ingress, partition queues and issue stage of one slice.
module cb_xbar_slice
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // upstream ports, valid only for requests routed here
    input  logic           [NumPorts-1:0] lreq_valid_i,
    input  cb_lreq_t       [NumPorts-1:0] lreq_i,
    input  line_t          [NumPorts-1:0] lreq_data_i,
    output logic           [NumPorts-1:0] lreq_ready_o,
    // configuration
    input  cb_part_cfg_t   [NumParts-1:0] part_cfg_i,
    input  logic           [  ShareW-1:0] rekey_share_i,
    // issue
    output logic                          issue_valid_o,
    output cb_op_t                        issue_op_o,
    input  logic                          issue_ready_i,
    output gen_t           [NumParts-1:0] part_gen_o,
    // commit
    // verilator lint_off UNUSEDSIGNAL
    // The retry cause is counted by the slice, not here.
    input  cb_commit_t                    commit_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [NumParts-1:0] wake_i,
    // installs and service ops
    input  cb_inst_offer_t [NumParts-1:0] inst_offer_i,
    output logic           [NumParts-1:0] inst_take_o,
    input  logic                          svc_valid_i,
    input  cb_op_t                        svc_op_i,
    output logic                          svc_take_o,
    // write data
    input  cb_wd_rd_t                     wd_rd_i,
    output line_t                         wd_rd_data_o,
    output logic           [NumParts-1:0] stall_full_o,
    // queue RAM check, at the issue handshake
    output logic                          ecc_corr_o,
    output logic                          ecc_uncorr_o
);

  localparam int unsigned WbufSlotW = (Cfg.WdataSlots > 1) ? $clog2(Cfg.WdataSlots) : 1;
  localparam int unsigned QueueDepth = Cfg.PartQueueDepth;
  localparam int unsigned QueuePtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned QueueRows = NumParts * QueueDepth;
  localparam int unsigned QueueRowW = $clog2(QueueRows);

  typedef logic [QueueRowW-1:0] queue_row_t;

  // Queue RAM word. The port is the RAM that holds it.
  typedef struct packed {
    op_kind_e   kind;
    line_addr_t line;
    rob_tag_t   tag;
    wslot_t     wslot;
  } queue_entry_t;

  localparam int unsigned QueueEntryW = $bits(queue_entry_t);
  localparam int unsigned QueueCodeW = QueueEntryW + secded_check_width(QueueEntryW);

  typedef logic [QueueCodeW-1:0] queue_code_t;

  // Kept in flops for every queue position
  typedef struct packed {
    logic     write;  // holds a write-data slot
    port_id_t port;
  } queue_side_t;

  typedef struct packed {
    pid_t         pid;
    queue_entry_t entry;
  } ingress_entry_t;

  // INGRESS AND WRITE DATA
  logic           [NumPorts-1:0]             ingress_full;
  logic           [NumPorts-1:0]             ingress_empty;
  ingress_entry_t [NumPorts-1:0]             ingress_in;
  ingress_entry_t [NumPorts-1:0]             ingress_head;
  logic           [NumPorts-1:0]             accepted;
  logic           [NumPorts-1:0]             ingress_push;
  logic           [NumPorts-1:0]             ingress_pop;
  ingress_entry_t [NumPorts-1:0]             front;
  logic           [NumPorts-1:0]             front_valid;
  logic           [NumPorts-1:0]             enqueued;
  logic           [NumPorts-1:0]             wbuf_free;
  logic           [NumPorts-1:0][WSlotW-1:0] wbuf_slot;
  logic           [NumPorts-1:0]             wbuf_alloc;
  logic           [NumPorts-1:0]             wbuf_release;
  logic           [NumPorts-1:0]             wbuf_read;
  line_t          [NumPorts-1:0]             wbuf_data;
  strb_t          [NumPorts-1:0]             wbuf_mask;
  logic           [NumPorts-1:0]             wbuf_tag;
  queue_row_t     [NumPorts-1:0]             enqueue_row;
  queue_code_t    [NumPorts-1:0]             queue_wcode;
  queue_code_t    [NumPorts-1:0]             queue_rcode;
  queue_entry_t                              issued_entry;
  queue_row_t                                release_row;
  logic                                      commit_release;
  port_id_t                                  commit_release_port;
  port_id_t                                  read_port_q;
  logic                                      out_of_reset_q;

  // No request is accepted in reset or in the cycle it ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic is_write;

    assign is_write = lreq_i[port].write;
    assign lreq_ready_o[port] = out_of_reset_q && !ingress_full[port] &&
        (!is_write || wbuf_free[port]);
    assign accepted[port] = lreq_valid_i[port] && lreq_ready_o[port];
    assign wbuf_alloc[port] = accepted[port] && is_write;

    // A request that meets an empty FIFO goes straight to its partition queue
    // and is stored only if that queue cannot take it this cycle.
    assign front[port] = ingress_empty[port] ? ingress_in[port] : ingress_head[port];
    assign front_valid[port] = !ingress_empty[port] || accepted[port];
    assign ingress_push[port] = accepted[port] && !(ingress_empty[port] && enqueued[port]);
    assign ingress_pop[port] = enqueued[port] && !ingress_empty[port];

    always_comb begin
      ingress_in[port].pid         = lreq_i[port].pid;
      ingress_in[port].entry.line  = lreq_i[port].line;
      ingress_in[port].entry.tag   = lreq_i[port].tag;
      ingress_in[port].entry.wslot = is_write ? wslot_t'(wbuf_slot[port]) : '0;
      if (!is_write) begin
        ingress_in[port].entry.kind = OpRead;
      end else if (lreq_i[port].stash) begin
        ingress_in[port].entry.kind = OpStash;
      end else begin
        ingress_in[port].entry.kind = OpWrite;
      end
    end

    cb_fifo #(
        .T    (ingress_entry_t),
        .Depth(Cfg.IngressDepth)
    ) u_ingress (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (ingress_push[port]),
        .data_i (ingress_in[port]),
        .full_o (ingress_full[port]),
        .pop_i  (ingress_pop[port]),
        .data_o (ingress_head[port]),
        .empty_o(ingress_empty[port]),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed, full and empty suffice.
        .count_o()
        // verilator lint_on PINCONNECTEMPTY
    );

    assign wbuf_tag[port]     = enqueued[port] && (front[port].entry.kind != OpRead);
    assign wbuf_release[port] = (commit_release_port == port_id_t'(port)) && commit_release;
    assign wbuf_read[port]    = wd_rd_i.valid && (wd_rd_i.port == port_id_t'(port));

    cb_xbar_wbuf #(
        .Slots(Cfg.WdataSlots),
        .Width(DataW),
        .MaskW(StrbW),
        .RowW (QueueRowW)
    ) u_wbuf (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .free_o       (wbuf_free[port]),
        .alloc_slot_o (wbuf_slot[port][WbufSlotW-1:0]),
        .alloc_i      (wbuf_alloc[port]),
        .alloc_data_i (lreq_data_i[port]),
        .alloc_mask_i (lreq_i[port].mask),
        .tag_i        (wbuf_tag[port]),
        .tag_slot_i   (front[port].entry.wslot[WbufSlotW-1:0]),
        .tag_row_i    (enqueue_row[port]),
        .mask_slot_i  (issued_entry.wslot[WbufSlotW-1:0]),
        .mask_o       (wbuf_mask[port]),
        .release_i    (wbuf_release[port]),
        .release_row_i(release_row),
        .read_i       (wbuf_read[port]),
        .read_slot_i  (wd_rd_i.slot[WbufSlotW-1:0]),
        .read_data_o  (wbuf_data[port])
    );

    if (WbufSlotW < WSlotW) begin : g_slot_pad
      assign wbuf_slot[port][WSlotW-1:WbufSlotW] = '0;
    end
  end

  // WRITE DATA READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_port_q <= '0;
    end else if (wd_rd_i.valid) begin
      read_port_q <= wd_rd_i.port;
    end
  end

  assign wd_rd_data_o = wbuf_data[read_port_q];

  // ENQUEUE
  // Every partition queue takes one request a cycle, so ports aimed at
  // different partitions move together and ports aimed at one take turns.
  logic [NumParts-1:0]               queue_full;
  logic [NumParts-1:0][NumPorts-1:0] enqueue_request;
  logic [NumParts-1:0][NumPorts-1:0] enqueue_grant;
  logic [NumParts-1:0]               enqueue_valid;
  logic [NumParts-1:0][   PortW-1:0] enqueue_port;
  logic [NumParts-1:0][NumPorts-1:0] head_aims;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        head_aims[part][port] = front_valid[port] && (front[port].pid == pid_t'(part));
        enqueue_request[part][port] = head_aims[part][port] && !queue_full[part];
      end
    end
  end

  always_comb begin
    enqueued = '0;
    for (int unsigned part = 0; part < NumParts; part++) begin
      enqueued |= enqueue_grant[part];
    end
  end

  // PARTITION QUEUES
  logic        [NumParts-1:0]                queue_ready;
  queue_side_t [NumParts-1:0]                queue_issue_side;
  queue_side_t [NumParts-1:0]                queue_commit_side;
  queue_side_t [NumParts-1:0]                queue_push_side;
  logic        [NumParts-1:0]                queue_issue;
  logic        [NumParts-1:0]                queue_commit;
  logic        [NumParts-1:0]                queue_retry;
  logic        [NumParts-1:0][QueuePtrW-1:0] write_ptr;
  logic        [NumParts-1:0][QueuePtrW-1:0] issue_ptr;
  logic        [NumParts-1:0][QueuePtrW-1:0] commit_ptr;
  queue_row_t  [NumParts-1:0]                write_row;
  queue_row_t  [NumParts-1:0]                issue_row;
  queue_row_t  [NumParts-1:0]                commit_row;

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    localparam queue_row_t RowBase = QueueRowW'(part * QueueDepth);

    cb_rr_arb #(
        .N(NumPorts)
    ) u_enqueue_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (enqueue_request[part]),
        .take_i   (1'b1),
        .gnt_o    (enqueue_grant[part]),
        .gnt_idx_o(enqueue_port[part]),
        .valid_o  (enqueue_valid[part])
    );

    assign queue_commit[part] = commit_i.valid && !commit_i.retry && (commit_i.pid == pid_t'(part));
    assign queue_retry[part] = commit_i.valid && commit_i.retry && (commit_i.pid == pid_t'(part));
    assign queue_push_side[part].write = front[enqueue_port[part]].entry.kind != OpRead;
    assign queue_push_side[part].port = enqueue_port[part];

    cb_part_queue #(
        .entry_t(queue_side_t),
        .Depth  (QueueDepth)
    ) u_queue (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .push_i        (enqueue_valid[part]),
        .push_entry_i  (queue_push_side[part]),
        .full_o        (queue_full[part]),
        .ready_o       (queue_ready[part]),
        .issue_entry_o (queue_issue_side[part]),
        .issue_i       (queue_issue[part]),
        .commit_i      (queue_commit[part]),
        .retry_i       (queue_retry[part]),
        .commit_entry_o(queue_commit_side[part]),
        .wake_i        (wake_i[part]),
        .gen_o         (part_gen_o[part]),
        .write_ptr_o   (write_ptr[part]),
        .issue_ptr_o   (issue_ptr[part]),
        .commit_ptr_o  (commit_ptr[part])
    );

    // Rows are formed beside the arbiter, so the grant only selects one.
    assign write_row[part] = RowBase + QueueRowW'(write_ptr[part]);
    assign issue_row[part] = RowBase + QueueRowW'(issue_ptr[part]);
    assign commit_row[part] = RowBase + QueueRowW'(commit_ptr[part]);

    assign stall_full_o[part] = queue_full[part] && (|head_aims[part]);
  end

  // Each port's RAM row is that of the partition queue that took its request.
  always_comb begin
    enqueue_row = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        if (enqueue_grant[part][port]) enqueue_row[port] |= write_row[part];
      end
    end
  end

  // WRITE SLOT RELEASE
  // A slot is released only by a commit without retry, because a retried
  // write is issued again and reads its data again.
  assign commit_release      = commit_i.valid && !commit_i.retry && queue_commit_side[commit_i.pid].write;
  assign commit_release_port = queue_commit_side[commit_i.pid].port;
  assign release_row = commit_row[commit_i.pid];

  // ISSUE ARBITER
  logic           [NumParts-1:0]              eligible;
  logic           [NumParts-1:0][WeightW-1:0] weights;
  logic                                       slot;
  logic                                       svc_grant;
  logic                                       part_grant_valid;
  logic           [NumParts-1:0]              part_grant;
  pid_t                                       part_grant_idx;
  logic                                       grant_install;
  cb_inst_offer_t                             granted_offer;
  port_id_t                                   granted_port;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      eligible[part] = inst_offer_i[part].valid || queue_ready[part];
      weights[part]  = part_cfg_i[part].weight;
    end
  end

  cb_issue_arb #(
      .NumReq    (NumParts),
      .WeightW   (WeightW),
      .ShareW    (ShareW),
      .RoundSlots(16)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_i            (slot),
      .eligible_i        (eligible),
      .weight_i          (weights),
      .svc_valid_i       (svc_valid_i),
      .share_i           (rekey_share_i),
      .svc_grant_o       (svc_grant),
      .part_grant_valid_o(part_grant_valid),
      .part_grant_o      (part_grant),
      .part_grant_idx_o  (part_grant_idx)
  );

  // A partition offers its install ahead of its queued requests.
  assign granted_offer = inst_offer_i[part_grant_idx];
  assign granted_port  = queue_issue_side[part_grant_idx].port;
  assign grant_install = granted_offer.valid;
  assign inst_take_o   = part_grant & {NumParts{grant_install}};
  assign queue_issue   = part_grant & {NumParts{!grant_install}};
  assign svc_take_o    = svc_grant;

  // QUEUE RAMS
  // One per port, so every port can enqueue in the same cycle. The registered
  // read data stands in for the queue fields of the issue register.
  logic       [NumPorts-1:0] queue_read;
  queue_row_t                queue_read_row;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      queue_read[port] = (|queue_issue) && (granted_port == port_id_t'(port));
    end
  end

  assign queue_read_row = issue_row[part_grant_idx];

  for (genvar port = 0; port < NumPorts; port++) begin : g_queue_ram
    cb_secded_enc #(
        .DataWidth(QueueEntryW)
    ) u_enc (
        .data_i(front[port].entry),
        .code_o(queue_wcode[port])
    );

    cb_ram_1r1w #(
        .Depth(QueueRows),
        .Width(QueueCodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (enqueued[port]),
        .waddr_i(enqueue_row[port]),
        .wdata_i(queue_wcode[port]),
        .re_i   (queue_read[port]),
        .raddr_i(queue_read_row),
        .rdata_o(queue_rcode[port])
    );

    // A row is read only once its request was written in an earlier cycle.
    no_read_of_written_row_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(enqueued[port] && queue_read[port] && (enqueue_row[port] == queue_read_row)));
  end

  // ISSUE REGISTER
  logic     issue_valid_q;
  logic     issue_queued_q;  // queue fields come from a RAM
  port_id_t issue_port_q;
  cb_op_t   issue_op_q;
  cb_op_t   granted_op;
  logic     issued_corrected;
  logic     issued_uncorrectable;

  assign slot = !issue_valid_q || issue_ready_i;

  always_comb begin
    granted_op = '0;
    if (svc_grant) begin
      granted_op = svc_op_i;
    end else if (grant_install) begin
      granted_op.kind     = OpInstall;
      granted_op.pid      = part_grant_idx;
      granted_op.line     = granted_offer.line;
      granted_op.mshr     = granted_offer.mshr;
      granted_op.dline    = granted_offer.dline;
      granted_op.tie      = granted_offer.tie;
      granted_op.dirty    = granted_offer.dirty;
      granted_op.wb_valid = 1'b1;
      granted_op.wb       = granted_offer.wb;
    end else begin
      granted_op.pid  = part_grant_idx;
      granted_op.port = granted_port;
      granted_op.gen  = part_gen_o[part_grant_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= 1'b0;
      issue_queued_q <= 1'b0;
    end else if (slot) begin
      issue_valid_q  <= svc_grant || part_grant_valid;
      issue_queued_q <= |queue_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot && (svc_grant || part_grant_valid)) begin
      issue_op_q   <= granted_op;
      issue_port_q <= granted_port;
    end
  end

  // A single-bit error is corrected on the way out. An uncorrectable entry is
  // counted and raises the interrupt, but still issues as read. The decoder
  // sees zeros, a valid code word, while no queued op is presented, because
  // the RAM output holds no written word before the first read.
  queue_code_t issued_code;

  assign issued_code = issue_queued_q ? queue_rcode[issue_port_q] : '0;

  cb_secded_dec #(
      .DataWidth(QueueEntryW)
  ) u_dec (
      .code_i         (issued_code),
      .data_o         (issued_entry),
      .corrected_o    (issued_corrected),
      .uncorrectable_o(issued_uncorrectable)
  );

  assign ecc_corr_o   = issue_valid_q && issue_ready_i && issue_queued_q && issued_corrected;
  assign ecc_uncorr_o = issue_valid_q && issue_ready_i && issue_queued_q && issued_uncorrectable;

  always_comb begin
    issue_op_o = issue_op_q;
    if (issue_queued_q) begin
      issue_op_o.kind  = issued_entry.kind;
      issue_op_o.line  = issued_entry.line;
      issue_op_o.tag   = issued_entry.tag;
      issue_op_o.wslot = issued_entry.wslot;
      issue_op_o.mask  = (issued_entry.kind == OpRead) ? '0 : wbuf_mask[issue_port_q];
    end
  end

  assign issue_valid_o = issue_valid_q;

  // ASSERTIONS
  issue_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o && !issue_ready_i |=> issue_valid_o && $stable(
      issue_op_o
  ));

  one_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {svc_take_o, inst_take_o, queue_issue}
  ));

  install_take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (inst_take_o & ~eligible) == '0);

  svc_take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) svc_take_o |-> svc_valid_i);

  enqueue_present_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enqueued & ~front_valid) == '0);

  if (WbufSlotW > WSlotW) begin : g_slot_width_check
    $error("cb_xbar_slice: WdataSlots needs a wider write-slot field in cb_op_t");
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    routed_here_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lreq_valid_i[port] |-> slice_of(
        lreq_i[port].line
    ) == slice_id_t'(SliceId));

    logic [NumParts-1:0] port_grants;
    for (genvar part = 0; part < NumParts; part++) begin : g_part_bit
      assign port_grants[part] = enqueue_grant[part][port];
    end

    one_enqueue_per_port_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_grants));
  end

  no_enqueue_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enqueue_valid & queue_full) == '0);

  commit_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(commit_i.valid));


endmodule
