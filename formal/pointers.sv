// One slice under free traffic, rekeys and maintenance.
module pointers
  import cb_pkg::*;
#(
    parameter int unsigned Clusters = 2,
    parameter int unsigned Reads    = 4,
    parameter int unsigned LineBits = 6,  // low line-address bits that may differ
    parameter int unsigned DataBits = 4,  // low write-data bits that may differ
    parameter int unsigned Reach    = 0   // see reach_goals
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    // held from the first cycle
    input cb_cfg_regs_t                             settings_i,
    input line_t                                    image_i,
    input logic                                     rand_key_load_i,
    input logic                                     rekey_start_i,
    input cb_maint_cmd_t                            maint_i,
    input logic               [NumPorts-1:0]        lreq_valid_i,
    input cb_lreq_t           [NumPorts-1:0]        lreq_i,
    input line_t              [NumPorts-1:0]        lreq_data_i,
    input logic                                     ar_accept_i,
    input logic                                     aw_accept_i,
    input logic                                     w_accept_i,
    input logic                                     r_answer_i,
    input logic               [$clog2(Reads)-1:0]   r_pick_i,
    input logic                                     b_answer_i,
    input logic               [NumStreams-1:0]      refill_i
);

  localparam cb_cfg_t Cfg = proof_pkg::slice_cfg(Clusters);

  // SETTINGS
  cb_cfg_regs_t settings;
  line_t        image;

  assign settings = settings_i;
  assign image    = image_i;

  held_value #(.T(cb_cfg_regs_t)) u_settings_held (
      .clk_i  (clk_i),
      .value_i(settings_i)
  );

  held_value #(.T(line_t)) u_image_held (
      .clk_i  (clk_i),
      .value_i(image_i)
  );

  cb_cfg_regs_t cfg_regs;

  always_comb begin
    cfg_regs = settings;
    cfg_regs.rand_key_load = rand_key_load_i;
    cfg_regs.rekey_start = rekey_start_i;
    cfg_regs.draining = '0;
  end

  // SLICE
  logic [NumPorts-1:0] lreq_ready;
  cb_slice_status_t    status;
  logic                memory_full;

  // verilator lint_off UNUSEDSIGNAL
  logic                rsp_rd_valid;
  cb_slc_rdrsp_t       rsp_rd;
  logic                rsp_wr_valid;
  cb_slc_wrack_t       rsp_wr;
  cb_commit_t          commit;
  cb_slice_evt_t       evt;
  // verilator lint_on UNUSEDSIGNAL

  slice_copy #(
      .Cfg  (Cfg),
      .Reads(Reads)
  ) u_copy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lreq_valid_i  (lreq_valid_i),
      .lreq_i        (lreq_i),
      .lreq_data_i   (lreq_data_i),
      .lreq_ready_o  (lreq_ready),
      .cfg_i         (cfg_regs),
      .rsp_rd_valid_o(rsp_rd_valid),
      .rsp_rd_o      (rsp_rd),
      .rsp_rd_ready_i(1'b1),
      .rsp_wr_valid_o(rsp_wr_valid),
      .rsp_wr_o      (rsp_wr),
      .rsp_wr_ready_i(1'b1),
      .commit_o      (commit),
      .evt_o         (evt),
      .maint_i       (maint_i),
      .status_o      (status),
      .refill_i      (refill_i),
      .image_i       (image),
      .ar_accept_i   (ar_accept_i),
      .aw_accept_i   (aw_accept_i),
      .w_accept_i    (w_accept_i),
      .r_answer_i    (r_answer_i),
      .r_pick_i      (r_pick_i),
      .b_answer_i    (b_answer_i),
      .memory_full_o (memory_full)
  );

  // INPUT CONTRACT
  // Only the low LineBits of an address and the low DataBits of write data are
  // free, which leaves 16 lines that hash here to share 16 tag entries and
  // four data lines. A maintenance command starts only when the engine is
  // idle, and REASSIGN is left out because its map change belongs to the
  // register block.
  logic first_q = 1'b1;  // formal start only

  always_ff @(posedge clk_i) first_q <= 1'b0;

  settings_contract #(
      .Cfg(Cfg)
  ) u_settings (
      .part_cfg_i   (settings.part),
      .rsv_ways_i   (settings.rsv_ways),
      .rekey_share_i(settings.rekey_share)
  );

  request_contract u_requests (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lreq_valid_i(lreq_valid_i),
      .lreq_i      (lreq_i),
      .lreq_data_i (lreq_data_i),
      .lreq_ready_i(lreq_ready)
  );

  always_comb begin
    assume (rst_ni == !first_q);
    assume (!maint_i.start || (!status.maint.busy && maint_i.op != MaintReassign));
    assume (32'(maint_i.cluster) < Clusters);
    assume (32'(maint_i.pid) < NumParts);
    assume (!memory_full);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      assume (lreq_i[port].line[LineAddrW-1:LineBits] == '0);
      assume (lreq_data_i[port][DataW-1:DataBits] == '0);
    end
  end

  // The pointer checker is bound into the slice.
  logic quiet;

  assign quiet = u_copy.u_slice.u_pointer_taps.quiet;

  // REACHABILITY
  // Goals are bound to unit ports of the slice: the data stage's D3
  // register, hold and tag invalidation request, and the slice's events.
  logic         data_advance;
  cb_pipe_t     d3;
  cb_tinv_req_t tinv;
  logic         resident;
  logic         d3_maint;
  logic         relocated_q;

  assign data_advance = !u_copy.u_slice.u_data.hold_back_i;
  assign d3 = u_copy.u_slice.u_data.d3_o;
  assign tinv = u_copy.u_slice.u_data.tinv_req_o;
  assign resident = status.occ != '0;
  assign d3_maint = d3.op.kind inside {OpMaintAddr, OpMaintLine};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) relocated_q <= 1'b0;
    else if (d3.valid && data_advance && d3.op.kind == OpReloc) relocated_q <= 1'b1;
  end

  localparam int unsigned Goals = 7;

  logic [Goals-1:0] goal;

  assign goal[0] = d3.valid && data_advance && d3.op.kind == OpInstall;
  assign goal[1] = d3.valid && d3.avictim && tinv.valid;
  assign goal[2] = d3.valid && data_advance && d3.op.kind == OpReloc && status.rekey_busy;
  assign goal[3] = evt.rekey_done && relocated_q;
  assign goal[4] = d3.valid && d3_maint && tinv.valid && !tinv.keep;
  assign goal[5] = evt.sae;
  assign goal[6] = quiet && resident;

  reach_goals #(
      .Goals(Goals),
      .Reach(Reach)
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .goal_i(goal)
  );

endmodule
