// Ingress FIFOs, arrival order and enqueue arbiter of one slice.
module cb_xbar_ingress
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned WbufSlotW = (Cfg.WdataSlots > 1) ? $clog2(Cfg.WdataSlots) : 1,
    localparam int unsigned QueuePtrW = (Cfg.PartQueueDepth > 1) ? $clog2(Cfg.PartQueueDepth) : 1,
    localparam int unsigned QueueRowW = PidW + QueuePtrW
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // upstream ports, valid only for requests routed here
    input  logic         [ NumPorts-1:0]                lreq_valid_i,
    input  cb_lreq_t     [ NumPorts-1:0]                lreq_i,
    input  logic         [ NumPorts-1:0][ NumParts-1:0] lreq_part_i,    // one-hot pid
    output logic         [ NumPorts-1:0]                lreq_ready_o,
    // write-data slots
    input  logic         [ NumPorts-1:0]                wbuf_free_i,
    input  logic         [ NumPorts-1:0][WbufSlotW-1:0] wbuf_slot_i,
    output logic         [ NumPorts-1:0]                wbuf_alloc_o,
    // partition queues
    input  cb_part_cfg_t [ NumParts-1:0]                part_cfg_i,
    input  logic         [ NumParts-1:0]                queue_full_i,
    input  logic         [ NumParts-1:0][QueuePtrW-1:0] write_ptr_i,
    output logic         [ NumParts-1:0]                queue_push_o,
    output logic         [ NumParts-1:0]                stall_full_o,
    // staged enqueue, one cycle after the grant
    output logic                                        stage_valid_o,
    output logic         [QueueRowW-1:0]                stage_row_o,
    output op_kind_e                                    stage_kind_o,
    output line_addr_t                                  stage_line_o,
    output rob_tag_t                                    stage_tag_o,
    output wslot_t                                      stage_wslot_o,
    output port_id_t                                    stage_port_o,
    output strb_t                                       stage_mask_o
);

  // Arrival number within the request's partition. The heads of one partition
  // are at most NumPorts * (IngressDepth + 1) numbers apart, so a modular
  // compare of this width orders them, unless one of them waited behind another
  // partition's head at its port, which already ties its order to that partition.
  localparam int unsigned ArrivalW = $clog2(NumPorts * (Cfg.IngressDepth + 1)) + 1;
  localparam int unsigned ArrivalsW = $clog2(NumPorts + 1);

  typedef logic [ArrivalW-1:0] arrival_t;

  typedef struct packed {
    op_kind_e   kind;
    line_addr_t line;
    rob_tag_t   tag;
    wslot_t     wslot;
    strb_t      mask;   // zero for reads
  } entry_t;

  typedef struct packed {
    pid_t     pid;
    arrival_t arrival;
    entry_t   entry;
  } ingress_entry_t;

  // INGRESS
  ingress_entry_t [NumPorts-1:0]               ingress_in;
  ingress_entry_t [NumPorts-1:0]               head;
  logic           [NumPorts-1:0][NumParts-1:0] head_part;  // one-hot pid of the head
  logic           [NumPorts-1:0]               head_valid;
  logic           [NumPorts-1:0]               accepted;
  logic           [NumPorts-1:0]               enqueued;
  logic           [NumPorts-1:0]               arrives;  // a request reaches the slice
  logic           [NumPorts-1:0]               head_new;  // the head arrived in this cycle
  arrival_t       [NumPorts-1:0]               arrival_in;
  arrival_t       [NumPorts-1:0]               arrival_held;  // of a head that is not new
  logic                                        out_of_reset_q;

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
    assign offered = out_of_reset_q && lreq_valid_i[port] && (!is_write || wbuf_free_i[port]);
    assign wbuf_alloc_o[port] = accepted[port] && is_write;

    always_comb begin
      ingress_in[port].pid         = lreq_i[port].pid;
      ingress_in[port].arrival     = arrival_in[port];
      ingress_in[port].entry.line  = lreq_i[port].line;
      ingress_in[port].entry.tag   = lreq_i[port].tag;
      ingress_in[port].entry.wslot = is_write ? wslot_t'(wbuf_slot_i[port]) : '0;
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

      // The request is written whether or not it is enqueued at once, so the
      // enqueue grant reaches only the FIFO's pointers.
      cb_xbar_fifo #(
          .T    (ingress_entry_t),
          .Depth(Cfg.IngressDepth)
      ) u_ingress (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .write_i(accepted[port]),
          .data_i (ingress_in[port]),
          .full_o (ingress_full),
          .take_i (enqueued[port]),
          .data_o (ingress_head),
          .empty_o(ingress_empty)
      );

      assign lreq_ready_o[port] = out_of_reset_q && !ingress_full &&
          (!is_write || wbuf_free_i[port]);
      assign accepted[port] = offered && !ingress_full;
      assign arrives[port] = accepted[port];
      assign head_new[port] = ingress_empty && accepted[port];
      assign head[port] = ingress_empty ? ingress_in[port] : ingress_head;
      assign arrival_held[port] = ingress_head.arrival;
      assign head_valid[port] = !ingress_empty || accepted[port];

      always_comb begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          head_part[port][part] = ingress_empty ? lreq_part_i[port][part] :
              (ingress_head.pid == pid_t'(part));
        end
      end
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
      assign head_part[port] = lreq_part_i[port];
      assign arrival_held[port] = waiting_arrival_q;
      always_comb begin
        head[port] = ingress_in[port];
        if (waiting_q) head[port].arrival = waiting_arrival_q;
      end
      assign head_valid[port] = offered;
    end
  end

  // ARRIVAL ORDER
  // A partition's requests are enqueued in the order they reached the slice,
  // and those of one cycle in port order. A shared port arbiter would let
  // other partitions' enqueues reorder them, and the order decides the
  // partition's own victims and outcomes.
  arrival_t [NumParts-1:0]               arrival_next_q;
  logic     [NumPorts-1:0][NumPorts-1:0] goes_before;  // [i][j]: head i is older than head j

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic     [ArrivalsW-1:0] ahead;
      arrival_t                 base;
      ahead = '0;
      base  = '0;
      for (int unsigned part = 0; part < NumParts; part++) begin
        base |= lreq_part_i[port][part] ? arrival_next_q[part] : '0;
      end
      for (int unsigned lower = 0; lower < port; lower++) begin
        if (arrives[lower] && (lreq_i[lower].pid == lreq_i[port].pid)) ahead = ahead + 1'b1;
      end
      arrival_in[port] = base + arrival_t'(ahead);
    end
  end

  // Every partition counts its own arrivals, so no counter waits for the
  // arrival numbers of the ports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_next_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        logic [ArrivalsW-1:0] count;
        count = '0;
        for (int unsigned port = 0; port < NumPorts; port++) begin
          count = count + ArrivalsW'(arrives[port] && lreq_part_i[port][part]);
        end
        arrival_next_q[part] <= arrival_next_q[part] + arrival_t'(count);
      end
    end
  end

  always_comb begin
    for (int unsigned first = 0; first < NumPorts; first++) begin
      for (int unsigned second = 0; second < NumPorts; second++) begin
        // Only heads that are not new compare numbers, so the numbers given
        // in this cycle are not on the grant path.
        arrival_t distance;
        distance = arrival_held[second] - arrival_held[first];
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
  logic [NumParts-1:0]               enqueue_eligible;
  logic [NumParts-1:0]               enqueue_part_grant;
  logic                              enqueue_part_valid;
  pid_t                              enqueue_pid;
  logic [NumPorts-1:0]               enqueue_grant;
  logic                              enqueue_valid;
  logic [NumParts-1:0][NumPorts-1:0] head_aims;
  logic [NumParts-1:0][NumPorts-1:0] oldest;  // the partition's oldest head
  logic [NumParts-1:0][ WeightW-1:0] weights;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      weights[part] = part_cfg_i[part].weight;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        head_aims[part][port] = head_valid[port] && head_part[port][part];
      end
      enqueue_eligible[part] = (|head_aims[part]) && !queue_full_i[part];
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

  // The oldest head of every partition is found beside the arbiter, so the
  // grant only selects one of them.
  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        logic older_waits;
        older_waits = 1'b0;
        for (int unsigned other = 0; other < NumPorts; other++) begin
          if (head_aims[part][other] && goes_before[other][port]) older_waits = 1'b1;
        end
        oldest[part][port] = head_aims[part][port] && !older_waits;
      end
    end
  end

  always_comb begin
    enqueue_grant = '0;
    for (int unsigned part = 0; part < NumParts; part++) begin
      enqueue_grant |= enqueue_part_grant[part] ? oldest[part] : '0;
    end
  end

  assign enqueue_valid = enqueue_part_valid;
  assign enqueued      = enqueue_grant;
  assign queue_push_o  = enqueue_part_grant;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      stall_full_o[part] = queue_full_i[part] && (|head_aims[part]);
    end
  end

  // STAGE
  // The staged word reaches the queue RAMs in the next cycle, so the
  // arbiter does not drive the RAM pins. Its row is selected by the one-hot
  // partition grant. Every head is registered with the one-hot port grant,
  // and the granted one is selected after the register, so the grant does
  // not reach the wide fields in its own cycle.
  port_id_t                 enqueue_port;
  logic     [QueuePtrW-1:0] enqueue_position;
  logic                     stage_valid_q;
  logic     [QueueRowW-1:0] stage_row_q;
  entry_t   [ NumPorts-1:0] stage_heads_q;
  logic     [ NumPorts-1:0] stage_grant_q;
  entry_t                   stage_entry;
  port_id_t                 stage_port;

  always_comb begin
    enqueue_port     = '0;
    enqueue_position = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      enqueue_port |= enqueue_grant[port] ? port_id_t'(port) : '0;
    end
    for (int unsigned part = 0; part < NumParts; part++) begin
      enqueue_position |= enqueue_part_grant[part] ? write_ptr_i[part] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_grant_q <= '0;
    end else begin
      stage_valid_q <= enqueue_valid;
      stage_grant_q <= enqueue_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_row_q <= {enqueue_pid, enqueue_position};
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stage_heads_q[port] <= head[port].entry;
    end
  end

  always_comb begin
    stage_entry = '0;
    stage_port  = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stage_entry |= stage_grant_q[port] ? stage_heads_q[port] : '0;
      stage_port |= stage_grant_q[port] ? port_id_t'(port) : '0;
    end
  end

  assign stage_valid_o = stage_valid_q;
  assign stage_row_o   = stage_row_q;
  assign stage_kind_o  = stage_entry.kind;
  assign stage_line_o  = stage_entry.line;
  assign stage_tag_o   = stage_entry.tag;
  assign stage_wslot_o = stage_entry.wslot;
  assign stage_port_o  = stage_port;
  assign stage_mask_o  = stage_entry.mask;

  // ASSERTIONS
  enqueue_one_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      enqueue_grant
  ) && (enqueue_valid == (enqueue_grant != '0)));

  enqueue_present_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enqueued & ~head_valid) == '0);

  enqueue_granted_pid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enqueue_valid |-> head[enqueue_port].pid == enqueue_pid);

  no_enqueue_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_push_o & queue_full_i) == '0);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    part_matches_pid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lreq_valid_i[port] |-> lreq_part_i[port] == (NumParts'(1) << lreq_i[port].pid));
  end

  if (WbufSlotW > WSlotW) begin : g_slot_width_check
    $error("cb_xbar_ingress: WdataSlots needs a wider write-slot field in cb_op_t");
  end

endmodule
