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
    output logic                          wd_rd_uncorr_o,
    output logic           [NumParts-1:0] stall_full_o,
    // store checks, at the issue handshake, the release and the write-data read
    output logic                          ecc_corr_o,
    output logic                          ecc_uncorr_o,
    output cb_err_evt_t                   err_o
);

  localparam int unsigned WbufSlotW = (Cfg.WdataSlots > 1) ? $clog2(Cfg.WdataSlots) : 1;
  localparam int unsigned QueueDepth = Cfg.PartQueueDepth;
  localparam int unsigned QueuePtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned QueueRowW = PidW + QueuePtrW;
  localparam int unsigned QueueRows = 2 ** QueueRowW;  // row {pid, position}, no adder

  localparam int unsigned WordW = DataW / WordsPerLine;
  localparam int unsigned WordCodeW = WordW + secded_check_width(WordW);
  localparam int unsigned LineCodeW = WordsPerLine * WordCodeW;

  typedef logic [QueueRowW-1:0] queue_row_t;
  typedef logic [WbufSlotW-1:0] wbuf_slot_t;
  typedef logic [LineCodeW-1:0] line_code_t;

  typedef struct packed {
    op_kind_e   kind;
    line_addr_t line;
    rob_tag_t   tag;
    wslot_t     wslot;
    port_id_t   port;
    strb_t      mask;   // zero for reads
  } queue_entry_t;

  // The queue RAM word holds the fields that route the answer apart from the
  // request fields, so that a request whose fields are lost can still be
  // answered.
  typedef struct packed {
    logic     write;
    port_id_t port;
    rob_tag_t tag;
    wslot_t   wslot;
  } queue_route_t;

  typedef struct packed {
    logic       stash;
    line_addr_t line;
    strb_t      mask;
  } queue_request_t;

  localparam int unsigned RouteW = $bits(queue_route_t);
  localparam int unsigned RouteCodeW = RouteW + secded_check_width(RouteW);
  localparam int unsigned RequestW = $bits(queue_request_t);
  localparam int unsigned RequestCodeW = RequestW + secded_check_width(RequestW);
  localparam int unsigned QueueCodeW = RouteCodeW + RequestCodeW;

  typedef logic [QueueCodeW-1:0] queue_code_t;

  // Release RAM word, read at commit
  typedef struct packed {
    logic       write;
    port_id_t   port;
    wbuf_slot_t slot;
  } release_entry_t;

  localparam int unsigned ReleaseEntryW = $bits(release_entry_t);
  localparam int unsigned ReleaseCodeW = ReleaseEntryW + secded_check_width(ReleaseEntryW);

  typedef logic [ReleaseCodeW-1:0] release_code_t;

  // Arrival number within the request's partition. The heads of one partition
  // are at most NumPorts * (IngressDepth + 1) numbers apart, so a modular
  // compare of this width orders them, unless one of them waited behind another
  // partition's head at its port, which already ties its order to that partition.
  localparam int unsigned ArrivalW = $clog2(NumPorts * (Cfg.IngressDepth + 1)) + 1;
  typedef logic [ArrivalW-1:0] arrival_t;

  typedef struct packed {
    pid_t         pid;
    arrival_t     arrival;
    queue_entry_t entry;
  } ingress_entry_t;

  // INGRESS AND WRITE DATA
  ingress_entry_t [NumPorts-1:0] ingress_in;
  ingress_entry_t [NumPorts-1:0] head;
  logic           [NumPorts-1:0] head_valid;
  logic           [NumPorts-1:0] accepted;
  logic           [NumPorts-1:0] enqueued;
  logic           [NumPorts-1:0] arrives;  // a request reaches the slice
  logic           [NumPorts-1:0] head_new;  // the head arrived in this cycle
  arrival_t       [NumPorts-1:0] arrival_in;
  logic           [NumPorts-1:0] wbuf_free;
  wbuf_slot_t     [NumPorts-1:0] wbuf_slot;
  logic           [NumPorts-1:0] wbuf_alloc;
  logic           [NumPorts-1:0] wbuf_release;
  logic           [NumPorts-1:0] wbuf_read;
  line_code_t     [NumPorts-1:0] wbuf_code;
  logic           [NumParts-1:0] queue_full;
  release_entry_t                released_entry;
  logic                          release_valid;
  port_id_t                      read_port_q;
  wbuf_slot_t                    read_slot_q;
  logic                          wd_read_q;
  logic                          out_of_reset_q;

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
    logic offered;  // could be accepted, ingress room aside

    assign is_write = lreq_i[port].write;
    assign offered = out_of_reset_q && lreq_valid_i[port] && (!is_write || wbuf_free[port]);
    assign wbuf_alloc[port] = accepted[port] && is_write;

    always_comb begin
      ingress_in[port].pid         = lreq_i[port].pid;
      ingress_in[port].arrival     = arrival_in[port];
      ingress_in[port].entry.line  = lreq_i[port].line;
      ingress_in[port].entry.tag   = lreq_i[port].tag;
      ingress_in[port].entry.wslot = is_write ? wslot_t'(wbuf_slot[port]) : '0;
      ingress_in[port].entry.port  = port_id_t'(port);
      ingress_in[port].entry.mask  = is_write ? lreq_i[port].mask : '0;
      if (!is_write) begin
        ingress_in[port].entry.kind = OpRead;
      end else if (lreq_i[port].stash) begin
        ingress_in[port].entry.kind = OpStash;
      end else begin
        ingress_in[port].entry.kind = OpWrite;
      end
    end

    // A request that meets an empty FIFO goes straight to the enqueue and is
    // stored only if it is not enqueued this cycle. Without a FIFO it waits at
    // its port, which holds it until the enqueue takes it.
    if (Cfg.IngressDepth > 0) begin : g_fifo
      logic           ingress_full;
      logic           ingress_empty;
      ingress_entry_t ingress_head;

      cb_fifo #(
          .T    (ingress_entry_t),
          .Depth(Cfg.IngressDepth)
      ) u_ingress (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (accepted[port] && !(ingress_empty && enqueued[port])),
          .data_i (ingress_in[port]),
          .full_o (ingress_full),
          .pop_i  (enqueued[port] && !ingress_empty),
          .data_o (ingress_head),
          .empty_o(ingress_empty),
          // verilator lint_off PINCONNECTEMPTY
          // The fill level is not needed, full and empty suffice.
          .count_o()
          // verilator lint_on PINCONNECTEMPTY
      );

      assign lreq_ready_o[port] = out_of_reset_q && !ingress_full && (!is_write || wbuf_free[port]);
      assign accepted[port] = offered && !ingress_full;
      assign arrives[port] = accepted[port];
      assign head_new[port] = ingress_empty && accepted[port];
      assign head[port] = ingress_empty ? ingress_in[port] : ingress_head;
      assign head_valid[port] = !ingress_empty || accepted[port];
    end else begin : g_direct
      // A request waiting at its port keeps the arrival number it was given
      // in its first cycle there.
      logic     waiting_q;
      arrival_t waiting_arrival_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waiting_q <= 1'b0;
        end else begin
          waiting_q <= offered && !enqueued[port];
        end
      end

      always_ff @(posedge clk_i) begin
        if (arrives[port]) begin
          waiting_arrival_q <= arrival_in[port];
        end
      end

      assign lreq_ready_o[port] = enqueued[port];
      assign accepted[port] = enqueued[port];
      assign arrives[port] = offered && !waiting_q;
      assign head_new[port] = arrives[port];
      always_comb begin
        head[port] = ingress_in[port];
        if (waiting_q) head[port].arrival = waiting_arrival_q;
      end
      assign head_valid[port] = offered;
    end

    assign wbuf_release[port] = release_valid && (released_entry.port == port_id_t'(port));
    assign wbuf_read[port] = wd_rd_i.valid && (wd_rd_i.port == port_id_t'(port));

    cb_xbar_wbuf #(
        .Slots(Cfg.WdataSlots),
        .Width(DataW),
        .WordW(WordW)
    ) u_wbuf (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .free_o        (wbuf_free[port]),
        .alloc_slot_o  (wbuf_slot[port]),
        .alloc_i       (wbuf_alloc[port]),
        .alloc_data_i  (lreq_data_i[port]),
        .release_i     (wbuf_release[port]),
        .release_slot_i(released_entry.slot),
        .read_i        (wbuf_read[port]),
        .read_slot_i   (wd_rd_i.slot[WbufSlotW-1:0]),
        .read_code_o   (wbuf_code[port])
    );
  end

  // WRITE DATA READ
  line_code_t  wd_code;
  line_words_t wd_corrected;
  line_words_t wd_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_port_q <= '0;
      read_slot_q <= '0;
      wd_read_q   <= 1'b0;
    end else begin
      wd_read_q <= wd_rd_i.valid;
      if (wd_rd_i.valid) begin
        read_port_q <= wd_rd_i.port;
        read_slot_q <= wd_rd_i.slot[WbufSlotW-1:0];
      end
    end
  end

  assign wd_code = wbuf_code[read_port_q];

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_wd_word
    cb_secded_dec #(
        .DataWidth(WordW)
    ) u_wd_dec (
        .code_i         (wd_code[word*WordCodeW+:WordCodeW]),
        .data_o         (wd_rd_data_o[word*WordW+:WordW]),
        .corrected_o    (wd_corrected[word]),
        .uncorrectable_o(wd_uncorrectable[word])
    );
  end

  assign wd_rd_uncorr_o = wd_read_q && (|wd_uncorrectable);

  // ARRIVAL ORDER
  // A partition's requests are enqueued in the order they reached the slice,
  // and those of one cycle in port order. A shared port arbiter would let
  // other partitions' enqueues reorder them, and the order decides the
  // partition's own victims and outcomes.
  arrival_t [NumParts-1:0] arrival_next_q;
  logic [NumPorts-1:0][NumPorts-1:0] goes_before;  // [i][j]: head i is older than head j

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      arrival_in[port] = arrival_next_q[lreq_i[port].pid];
      for (int unsigned lower = 0; lower < port; lower++) begin
        if (arrives[lower] && lreq_i[lower].pid == lreq_i[port].pid) begin
          arrival_in[port] = arrival_in[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_next_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (arrives[port]) begin
          arrival_next_q[lreq_i[port].pid] <= arrival_in[port] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned first = 0; first < NumPorts; first++) begin
      for (int unsigned second = 0; second < NumPorts; second++) begin
        arrival_t distance;
        distance = head[second].arrival - head[first].arrival;
        if (first == second) begin
          goes_before[first][second] = 1'b0;
        end else if (head_new[first] && head_new[second]) begin
          goes_before[first][second] = first < second;
        end else if (head_new[second]) begin
          goes_before[first][second] = 1'b1;
        end else if (head_new[first]) begin
          goes_before[first][second] = 1'b0;
        end else begin
          goes_before[first][second] = distance != '0 && !distance[ArrivalW-1];
        end
      end
    end
  end

  // ENQUEUE
  // One request a cycle enters the queues, so all entries fit one RAM. The
  // enqueue slot is shared by deficit round robin with the issue weights, so
  // the queues fill in the proportion they are served even when the slice
  // takes an op every cycle. Ports aiming at one partition take turns.
  logic           [NumParts-1:0]               enqueue_eligible;
  logic           [NumParts-1:0]               enqueue_part_grant;
  logic                                        enqueue_part_valid;
  pid_t                                        enqueue_pid;
  logic           [NumPorts-1:0]               enqueue_grant;
  port_id_t                                    enqueue_port;
  logic                                        enqueue_valid;
  // The arrival number only orders the heads, and leaves with the enqueue.
  // verilator lint_off UNUSEDSIGNAL
  ingress_entry_t                              enqueue_entry;
  // verilator lint_on UNUSEDSIGNAL
  queue_row_t                                  enqueue_row;
  logic           [NumParts-1:0]               queue_push;
  logic           [NumParts-1:0][NumPorts-1:0] head_aims;
  logic           [NumParts-1:0][ WeightW-1:0] weights;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      weights[part] = part_cfg_i[part].weight;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        head_aims[part][port] = head_valid[port] && (head[port].pid == pid_t'(part));
      end
      enqueue_eligible[part] = (|head_aims[part]) && !queue_full[part];
    end
  end

  cb_issue_arb #(
      .NumReq    (NumParts),
      .WeightW   (WeightW),
      .ShareW    (ShareW),
      .RoundSlots(16)
  ) u_enqueue_drr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_i            (1'b1),
      .eligible_i        (enqueue_eligible),
      .weight_i          (weights),
      .svc_valid_i       (1'b0),
      .share_i           ('0),
      // verilator lint_off PINCONNECTEMPTY
      // No service op is enqueued.
      .svc_grant_o       (),
      // verilator lint_on PINCONNECTEMPTY
      .part_grant_valid_o(enqueue_part_valid),
      .part_grant_o      (enqueue_part_grant),
      .part_grant_idx_o  (enqueue_pid)
  );

  // The oldest head of the granted partition
  logic [NumPorts-1:0] enqueue_candidates;

  assign enqueue_candidates = head_aims[enqueue_pid] & {NumPorts{enqueue_part_valid}};

  always_comb begin
    enqueue_grant = '0;
    enqueue_port  = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic older_waits;
      older_waits = 1'b0;
      for (int unsigned other = 0; other < NumPorts; other++) begin
        if (enqueue_candidates[other] && goes_before[other][port]) older_waits = 1'b1;
      end
      if (enqueue_candidates[port] && !older_waits) begin
        enqueue_grant[port] = 1'b1;
        enqueue_port = port_id_t'(port);
      end
    end
  end

  assign enqueue_valid = |enqueue_candidates;

  assign enqueued      = enqueue_grant;
  assign enqueue_entry = head[enqueue_port];
  assign queue_push    = enqueue_part_grant;

  // PARTITION QUEUES
  logic       [NumParts-1:0]                queue_ready;
  logic       [NumParts-1:0]                queue_issue;
  logic       [NumParts-1:0]                queue_commit;
  logic       [NumParts-1:0]                queue_retry;
  logic       [NumParts-1:0][QueuePtrW-1:0] write_ptr;
  logic       [NumParts-1:0][QueuePtrW-1:0] issue_ptr;
  logic       [NumParts-1:0][QueuePtrW-1:0] commit_ptr;
  queue_row_t [NumParts-1:0]                write_row;
  queue_row_t [NumParts-1:0]                issue_row;
  queue_row_t [NumParts-1:0]                commit_row;

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    assign queue_commit[part] = commit_i.valid && !commit_i.retry && (commit_i.pid == pid_t'(part));
    assign queue_retry[part] = commit_i.valid && commit_i.retry && (commit_i.pid == pid_t'(part));

    cb_part_queue #(
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (queue_push[part]),
        .full_o      (queue_full[part]),
        .ready_o     (queue_ready[part]),
        .issue_i     (queue_issue[part]),
        .commit_i    (queue_commit[part]),
        .retry_i     (queue_retry[part]),
        .wake_i      (wake_i[part]),
        .gen_o       (part_gen_o[part]),
        .write_ptr_o (write_ptr[part]),
        .issue_ptr_o (issue_ptr[part]),
        .commit_ptr_o(commit_ptr[part])
    );

    assign write_row[part] = {pid_t'(part), write_ptr[part]};
    assign issue_row[part] = {pid_t'(part), issue_ptr[part]};
    assign commit_row[part] = {pid_t'(part), commit_ptr[part]};

    assign stall_full_o[part] = queue_full[part] && (|head_aims[part]);
  end

  assign enqueue_row = write_row[enqueue_entry.pid];

  // ISSUE ARBITER
  logic           [NumParts-1:0] eligible;
  logic                          slot;
  logic                          svc_grant;
  logic                          part_grant_valid;
  logic           [NumParts-1:0] part_grant;
  pid_t                          part_grant_idx;
  logic                          grant_install;
  cb_inst_offer_t                granted_offer;
  logic           [NumParts-1:0] offer_valid;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      eligible[part] = inst_offer_i[part].valid || queue_ready[part];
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
  // The takes use the one-hot grant, so no select of the offers sits on
  // their path.
  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      offer_valid[part] = inst_offer_i[part].valid;
    end
  end

  assign granted_offer = inst_offer_i[part_grant_idx];
  assign grant_install = granted_offer.valid;
  assign inst_take_o   = part_grant & offer_valid;
  assign queue_issue   = part_grant & ~offer_valid;
  assign svc_take_o    = svc_grant;

  // QUEUE RAM
  // The registered read data stands in for the queue fields of the issue
  // register. The enqueue is written one cycle late from a register, so the
  // arbiter does not drive the RAM pins. A grant that reads the staged row in
  // that cycle takes the staged word instead of the RAM's old one.
  queue_code_t                   queue_wcode;
  queue_code_t                   queue_rcode;
  logic                          queue_read;
  queue_row_t                    queue_read_row;
  logic                          stage_valid_q;
  queue_row_t                    stage_row_q;
  queue_entry_t                  stage_entry_q;
  logic           [NumParts-1:0] stage_hit;
  logic                          bypass_q;
  queue_code_t                   bypass_code_q;
  queue_route_t                  stage_route;
  queue_request_t                stage_request;

  assign queue_read     = |queue_issue;
  assign queue_read_row = issue_row[part_grant_idx];

  // Which partition would read the staged row is known before the grant.
  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      stage_hit[part] = stage_valid_q && (issue_row[part] == stage_row_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      bypass_q      <= 1'b0;
    end else begin
      stage_valid_q <= enqueue_valid;
      if (slot) begin
        bypass_q <= |(queue_issue & stage_hit);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_row_q   <= enqueue_row;
    stage_entry_q <= enqueue_entry.entry;
    if (slot) begin
      bypass_code_q <= queue_wcode;
    end
  end

  always_comb begin
    stage_route.write   = stage_entry_q.kind != OpRead;
    stage_route.port    = stage_entry_q.port;
    stage_route.tag     = stage_entry_q.tag;
    stage_route.wslot   = stage_entry_q.wslot;
    stage_request.stash = stage_entry_q.kind == OpStash;
    stage_request.line  = stage_entry_q.line;
    stage_request.mask  = stage_entry_q.mask;
  end

  cb_secded_enc #(
      .DataWidth(RouteW)
  ) u_route_enc (
      .data_i(stage_route),
      .code_o(queue_wcode[QueueCodeW-1:RequestCodeW])
  );

  cb_secded_enc #(
      .DataWidth(RequestW)
  ) u_enc (
      .data_i(stage_request),
      .code_o(queue_wcode[RequestCodeW-1:0])
  );

  cb_ram_1r1w #(
      .Depth(QueueRows),
      .Width(QueueCodeW)
  ) u_queue_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (stage_valid_q),
      .waddr_i(stage_row_q),
      .wdata_i(queue_wcode),
      .re_i   (queue_read),
      .raddr_i(queue_read_row),
      .rdata_o(queue_rcode)
  );

  // RELEASE RAM
  // A commit without retry reads the slot of its write, which is released in
  // the next cycle. A retried write is issued again and reads its data again.
  release_entry_t release_in;
  release_entry_t stage_release_q;
  release_code_t  release_wcode;
  release_code_t  release_rcode;
  logic           release_read;
  logic           release_read_q;
  logic           release_corrected;
  logic           release_uncorrectable;

  assign release_in.write = enqueue_entry.entry.kind != OpRead;
  assign release_in.port  = enqueue_port;
  assign release_in.slot  = enqueue_entry.entry.wslot[WbufSlotW-1:0];
  assign release_read     = commit_i.valid && !commit_i.retry;

  cb_secded_enc #(
      .DataWidth(ReleaseEntryW)
  ) u_release_enc (
      .data_i(stage_release_q),
      .code_o(release_wcode)
  );

  cb_ram_1r1w #(
      .Depth(QueueRows),
      .Width(ReleaseCodeW)
  ) u_release_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (stage_valid_q),
      .waddr_i(stage_row_q),
      .wdata_i(release_wcode),
      .re_i   (release_read),
      .raddr_i(commit_row[commit_i.pid]),
      .rdata_o(release_rcode)
  );

  always_ff @(posedge clk_i) begin
    stage_release_q <= release_in;
  end

  queue_row_t release_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_read_q <= 1'b0;
    end else begin
      release_read_q <= release_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_read) begin
      release_row_q <= commit_row[commit_i.pid];
    end
  end

  cb_secded_dec #(
      .DataWidth(ReleaseEntryW)
  ) u_release_dec (
      .code_i         (release_read_q ? release_rcode : '0),
      .data_o         (released_entry),
      .corrected_o    (release_corrected),
      .uncorrectable_o(release_uncorrectable)
  );

  // An uncorrectable word releases nothing, since its slot is not known, so
  // the slot stays busy until reset.
  assign release_valid = release_read_q && released_entry.write && !release_uncorrectable;

  // ISSUE REGISTER
  logic       issue_valid_q;
  logic       issue_queued_q;  // queue fields come from the RAM
  queue_row_t issue_row_q;
  cb_op_t     issue_op_q;
  cb_op_t     granted_op;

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
      granted_op.pid = part_grant_idx;
      granted_op.gen = part_gen_o[part_grant_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= 1'b0;
      issue_queued_q <= 1'b0;
    end else if (slot) begin
      issue_valid_q  <= svc_grant || part_grant_valid;
      issue_queued_q <= queue_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot && (svc_grant || part_grant_valid)) begin
      issue_op_q <= granted_op;
    end
    if (slot && queue_read) begin
      issue_row_q <= queue_read_row;
    end
  end

  // QUEUE WORD CHECK
  // The decoders see zeros, a valid code word, while no queued op is
  // presented, because the RAM output holds no written word before the first
  // read.
  queue_code_t    issued_code;
  queue_route_t   issued_route;
  queue_request_t issued_request;
  logic           route_corrected;
  logic           route_uncorrectable;
  logic           request_corrected;
  logic           request_uncorrectable;
  logic           issue_taken;

  assign issued_code = issue_queued_q ? (bypass_q ? bypass_code_q : queue_rcode) : '0;
  assign issue_taken = issue_valid_q && issue_ready_i && issue_queued_q;

  cb_secded_dec #(
      .DataWidth(RouteW)
  ) u_route_dec (
      .code_i         (issued_code[QueueCodeW-1:RequestCodeW]),
      .data_o         (issued_route),
      .corrected_o    (route_corrected),
      .uncorrectable_o(route_uncorrectable)
  );

  cb_secded_dec #(
      .DataWidth(RequestW)
  ) u_dec (
      .code_i         (issued_code[RequestCodeW-1:0]),
      .data_o         (issued_request),
      .corrected_o    (request_corrected),
      .uncorrectable_o(request_uncorrectable)
  );

  // Only queued requests carry a requester and a byte mask, so those fields
  // are not registered. A request whose own fields are lost is refused at K
  // with SLVERR, and one whose requester is lost is dropped there unanswered,
  // so that its queue can move on.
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
      if (route_uncorrectable) begin
        issue_op_o.kind = OpRead;
        issue_op_o.drop = 1'b1;
      end else begin
        issue_op_o.port  = issued_route.port;
        issue_op_o.tag   = issued_route.tag;
        issue_op_o.wslot = issued_route.wslot;
        if (request_uncorrectable) begin
          issue_op_o.kind   = issued_route.write ? OpWrite : OpRead;
          issue_op_o.refuse = 1'b1;
        end else begin
          issue_op_o.mask = issued_request.mask;
          if (!issued_route.write) begin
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

  // ERROR REPORTS
  // Each counter takes one event a cycle, so errors of two stores in one
  // cycle count once, and only the first in this order is logged.
  logic issue_corrected;
  logic issue_uncorrectable;
  logic release_bad;
  logic wd_bad;
  pid_t issue_pid;
  pid_t release_pid;
  logic [4:0] issue_position;
  logic [4:0] release_position;

  assign issue_corrected = issue_taken && (route_corrected || request_corrected);
  assign issue_uncorrectable = issue_taken && (route_uncorrectable || request_uncorrectable);
  assign release_bad = release_read_q && release_uncorrectable;
  assign wd_bad = wd_rd_uncorr_o;
  assign issue_pid = issue_row_q[QueueRowW-1:QueuePtrW];
  assign release_pid = release_row_q[QueueRowW-1:QueuePtrW];
  assign issue_position = 5'(issue_row_q[QueuePtrW-1:0]);
  assign release_position = 5'(release_row_q[QueuePtrW-1:0]);

  always_comb begin
    ecc_corr_o = issue_corrected || (release_read_q && release_corrected) ||
        (wd_read_q && (|wd_corrected));
    ecc_uncorr_o = issue_uncorrectable || release_bad || wd_bad;
    err_o = '0;
    if (issue_taken && route_uncorrectable) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrXbar,
          where: xbar_err_where(XbarQueueRoute, '0, issue_pid, issue_position)
      };
    end else if (issue_taken && request_uncorrectable) begin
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
    end else if (wd_bad) begin
      err_o = '{
          valid: 1'b1,
          kind: ErrXbar,
          where: xbar_err_where(XbarWriteData, read_port_q, '0, 5'(read_slot_q))
      };
    end
  end

  assign issue_valid_o = issue_valid_q;

  // ASSERTIONS
  enqueue_one_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(enqueue_grant) && (enqueue_valid == (enqueue_grant != '0)));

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enqueued & ~head_valid) == '0);

  enqueue_one_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue_valid == enqueue_part_valid);

  no_enqueue_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_push & queue_full) == '0);

  // A row is read no earlier than the cycle its staged write reaches the RAM.
  no_read_before_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enqueue_valid && queue_read && (enqueue_row == queue_read_row)));

  commit_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(commit_i.valid));

  if (WbufSlotW > WSlotW) begin : g_slot_width_check
    $error("cb_xbar_slice: WdataSlots needs a wider write-slot field in cb_op_t");
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    routed_here_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lreq_valid_i[port] |-> slice_of(
        lreq_i[port].line
    ) == slice_id_t'(SliceId));
  end

endmodule
