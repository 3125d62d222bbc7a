// Crossbar ingress, partition queues and issue stage of one slice.
module cb_xbar_slice
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // upstream ports, valid only for requests routed here
    input  logic           [NumPorts-1:0]               lreq_valid_i,
    input  cb_lreq_t       [NumPorts-1:0]               lreq_i,
    input  logic           [NumPorts-1:0][NumParts-1:0] lreq_part_i,     // one-hot pid
    input  line_t          [NumPorts-1:0]               lreq_data_i,
    output logic           [NumPorts-1:0]               lreq_ready_o,
    // configuration
    input  cb_part_cfg_t   [NumParts-1:0]               part_cfg_i,
    input  logic           [  ShareW-1:0]               rekey_share_i,
    // issue
    output logic                                        issue_valid_o,
    output cb_op_t                                      issue_op_o,
    output logic                                        issue_refill_o,
    input  logic                                        credit_i,
    input  logic                                        issue_stop_i,
    input  logic                                        rekey_mode_i,
    output gen_t           [NumParts-1:0]               part_gen_o,
    // commit
    input  cb_commit_t                                  commit_i,
    input  logic           [NumParts-1:0]               wake_i,
    // installs and service ops
    input  cb_inst_offer_t [NumParts-1:0]               inst_offer_i,
    output logic           [NumParts-1:0]               inst_take_o,
    input  logic                                        svc_valid_i,
    input  cb_op_t                                      svc_op_i,
    output logic                                        svc_take_o,
    // write data
    input  cb_wd_rd_t                                   wd_rd_i,
    output line_t                                       wd_rd_data_o,
    output logic                                        wd_rd_uncorr_o,
    output logic           [NumParts-1:0]               stall_full_o,
    // store checks, at the issue, the release and the write-data read
    output logic                                        ecc_corr_o,
    output logic                                        ecc_uncorr_o,
    output cb_err_evt_t                                 err_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned WbufSlotW = (Cfg.WdataSlots > 1) ? $clog2(Cfg.WdataSlots) : 1;
  localparam int unsigned QueueDepth = Cfg.PartQueueDepth;
  localparam int unsigned QueuePtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned QueueRowW = PidW + QueuePtrW;
  localparam int unsigned QueueRows = 2 ** QueueRowW;  // row {pid, position}, no adder

  localparam int unsigned WordW = DataW / WordsPerLine;
  localparam int unsigned WordCodeW = WordW + secded_check_width(WordW);
  localparam int unsigned LineCodeW = WordsPerLine * WordCodeW;

  localparam int unsigned RouteW = 1 + PortW + RobTagW + WSlotW;
  localparam int unsigned RouteCodeW = RouteW + secded_check_width(RouteW);
  localparam int unsigned RequestW = 1 + LineAddrW + StrbW;
  localparam int unsigned RequestCodeW = RequestW + secded_check_width(RequestW);
  localparam int unsigned QueueCodeW = RequestCodeW + 2 * RouteCodeW;
  localparam int unsigned ReleaseW = 1 + PortW + WbufSlotW;
  localparam int unsigned ReleaseWordW = 2 * (ReleaseW + secded_check_width(ReleaseW));

  typedef logic [QueueRowW-1:0] queue_row_t;

  // INGRESS
  logic       [ NumPorts-1:0]                wbuf_free;
  logic       [ NumPorts-1:0][WbufSlotW-1:0] wbuf_slot;
  logic       [ NumPorts-1:0]                wbuf_alloc;
  logic       [ NumPorts-1:0]                wbuf_read;
  logic       [WbufSlotW-1:0]                wbuf_read_slot;
  logic       [ NumPorts-1:0][LineCodeW-1:0] wbuf_code;
  logic       [ NumParts-1:0]                queue_full;
  logic       [ NumParts-1:0]                queue_push;
  logic       [ NumParts-1:0][QueuePtrW-1:0] write_ptr;
  logic                                      stage_valid;
  queue_row_t                                stage_row;
  op_kind_e                                  stage_kind;
  line_addr_t                                stage_line;
  rob_tag_t                                  stage_tag;
  wslot_t                                    stage_wslot;
  port_id_t                                  stage_port;
  strb_t                                     stage_mask;

  cb_xbar_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .lreq_valid_i (lreq_valid_i),
      .lreq_i       (lreq_i),
      .lreq_part_i  (lreq_part_i),
      .lreq_ready_o (lreq_ready_o),
      .wbuf_free_i  (wbuf_free),
      .wbuf_slot_i  (wbuf_slot),
      .wbuf_alloc_o (wbuf_alloc),
      .part_cfg_i   (part_cfg_i),
      .queue_full_i (queue_full),
      .write_ptr_i  (write_ptr),
      .queue_push_o (queue_push),
      .stall_full_o (stall_full_o),
      .stage_valid_o(stage_valid),
      .stage_row_o  (stage_row),
      .stage_kind_o (stage_kind),
      .stage_line_o (stage_line),
      .stage_tag_o  (stage_tag),
      .stage_wslot_o(stage_wslot),
      .stage_port_o (stage_port),
      .stage_mask_o (stage_mask)
  );

  // WRITE-DATA SLOTS
  logic                     release_valid;
  port_id_t                 release_port;
  logic     [WbufSlotW-1:0] release_slot;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    cb_xbar_wbuf #(
        .Slots(Cfg.WdataSlots),
        .Width(DataW),
        .WordW(WordW)
    ) u_wbuf (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .free_o        (wbuf_free[port]),
        .alloc_slot_o  (wbuf_slot[port]),
        .alloc_i       (wbuf_alloc[port]),
        .alloc_data_i  (lreq_data_i[port]),
        .release_i     (release_valid && (release_port == port_id_t'(port))),
        .release_slot_i(release_slot),
        .read_i        (wbuf_read[port]),
        .read_slot_i   (wbuf_read_slot),
        .read_code_o   (wbuf_code[port])
    );
  end

  logic                     wd_corrected;
  logic                     wd_uncorrectable;
  port_id_t                 wd_port;
  logic     [WbufSlotW-1:0] wd_slot;

  cb_xbar_wdata #(
      .Cfg(Cfg)
  ) u_wdata (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .wd_rd_i         (wd_rd_i),
      .wbuf_code_i     (wbuf_code),
      .wbuf_read_o     (wbuf_read),
      .wbuf_read_slot_o(wbuf_read_slot),
      .wd_rd_data_o    (wd_rd_data_o),
      .wd_rd_uncorr_o  (wd_rd_uncorr_o),
      .corrected_o     (wd_corrected),
      .uncorrectable_o (wd_uncorrectable),
      .read_port_o     (wd_port),
      .read_slot_o     (wd_slot)
  );

  // PARTITION QUEUES
  logic       [NumParts-1:0]                queue_ready;
  logic       [NumParts-1:0]                queue_issue;
  logic       [NumParts-1:0]                queue_commit;
  logic       [NumParts-1:0]                queue_retry;
  logic       [NumParts-1:0][QueuePtrW-1:0] issue_ptr;
  logic       [NumParts-1:0][QueuePtrW-1:0] commit_ptr;
  queue_row_t [NumParts-1:0]                issue_row;
  queue_row_t [NumParts-1:0]                commit_row;

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    assign queue_commit[part] = commit_i.valid && !commit_i.retry && (commit_i.pid == pid_t'(part));
    assign queue_retry[part] = commit_i.valid && commit_i.retry && (commit_i.pid == pid_t'(part));

    cb_part_queue #(
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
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

    assign issue_row[part]  = {pid_t'(part), issue_ptr[part]};
    assign commit_row[part] = {pid_t'(part), commit_ptr[part]};
  end

  // ISSUE
  logic       [    NumParts-1:0] eligible;
  logic                          part_grant_valid;
  logic       [    NumParts-1:0] part_grant;
  logic                          queue_we;
  queue_row_t                    queue_waddr;
  logic       [  QueueCodeW-1:0] queue_wdata;
  logic                          queue_re;
  queue_row_t                    queue_raddr;
  logic       [  QueueCodeW-1:0] queue_rdata;
  logic                          release_we;
  logic       [ReleaseWordW-1:0] release_wdata;
  logic                          release_re;
  queue_row_t                    release_raddr;
  logic       [ReleaseWordW-1:0] release_rdata;

  cb_xbar_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .part_cfg_i        (part_cfg_i),
      .rekey_share_i     (rekey_share_i),
      .credit_i          (credit_i),
      .issue_stop_i      (issue_stop_i),
      .rekey_mode_i      (rekey_mode_i),
      .issue_valid_o     (issue_valid_o),
      .issue_op_o        (issue_op_o),
      .issue_refill_o    (issue_refill_o),
      .commit_i          (commit_i),
      .inst_offer_i      (inst_offer_i),
      .inst_take_o       (inst_take_o),
      .svc_valid_i       (svc_valid_i),
      .svc_op_i          (svc_op_i),
      .svc_take_o        (svc_take_o),
      .queue_ready_i     (queue_ready),
      .part_gen_i        (part_gen_o),
      .issue_row_i       (issue_row),
      .commit_row_i      (commit_row),
      .eligible_o        (eligible),
      .part_grant_valid_o(part_grant_valid),
      .part_grant_o      (part_grant),
      .queue_issue_o     (queue_issue),
      .stage_valid_i     (stage_valid),
      .stage_row_i       (stage_row),
      .stage_kind_i      (stage_kind),
      .stage_line_i      (stage_line),
      .stage_tag_i       (stage_tag),
      .stage_wslot_i     (stage_wslot),
      .stage_port_i      (stage_port),
      .stage_mask_i      (stage_mask),
      .queue_we_o        (queue_we),
      .queue_waddr_o     (queue_waddr),
      .queue_wdata_o     (queue_wdata),
      .queue_re_o        (queue_re),
      .queue_raddr_o     (queue_raddr),
      .queue_rdata_i     (queue_rdata),
      .release_we_o      (release_we),
      .release_wdata_o   (release_wdata),
      .release_re_o      (release_re),
      .release_raddr_o   (release_raddr),
      .release_rdata_i   (release_rdata),
      .release_valid_o   (release_valid),
      .release_port_o    (release_port),
      .release_slot_o    (release_slot),
      .wd_corrected_i    (wd_corrected),
      .wd_uncorrectable_i(wd_uncorrectable),
      .wd_port_i         (wd_port),
      .wd_slot_i         (wd_slot),
      .ecc_corr_o        (ecc_corr_o),
      .ecc_uncorr_o      (ecc_uncorr_o),
      .err_o             (err_o)
  );

  // QUEUE AND RELEASE RAMS
  // Both are written together from the staged enqueue. The queue RAM is read
  // at the issue grant and the release RAM at a commit.
  cb_ram_1r1w #(
      .Depth(QueueRows),
      .Width(QueueCodeW)
  ) u_queue_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (queue_we),
      .waddr_i(queue_waddr),
      .wdata_i(queue_wdata),
      .re_i   (queue_re),
      .raddr_i(queue_raddr),
      .rdata_o(queue_rdata)
  );

  cb_ram_1r1w #(
      .Depth(QueueRows),
      .Width(ReleaseWordW)
  ) u_release_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (release_we),
      .waddr_i(queue_waddr),
      .wdata_i(release_wdata),
      .re_i   (release_re),
      .raddr_i(release_raddr),
      .rdata_o(release_rdata)
  );

  // ASSERTIONS
  grant_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ((part_grant & ~eligible) == '0) && $onehot0(
      part_grant
  ) && (!part_grant_valid || (part_grant != '0)));

  release_with_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) release_we == queue_we);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    routed_here_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) lreq_valid_i[port] |-> slice_of(
        lreq_i[port].line
    ) == slice_id_t'(SliceId));
  end

endmodule
