// Same-ID order through one upstream port and the return crossbar.
module port_order
  import cb_pkg::*;
#(
    parameter int unsigned RobEntries = 4,
    parameter int unsigned Reach = 0,  // see reach_goals
    localparam int unsigned IdxW = $clog2(RobEntries)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 ready_i,
    input cb_up_req_t                           axi_req_i,
    input logic                                 lreq_ready_i,
    input logic                                 arm_i,
    input logic       [   SliceW-1:0]           rd_slice_i,  // slice of a new read line
    input logic       [   SliceW-1:0]           wr_slice_i,
    input logic       [NumSlices-1:0]           rd_offer_i,
    input logic       [NumSlices-1:0][IdxW-1:0] rd_pick_i,
    input logic       [NumSlices-1:0][     1:0] rd_resp_i,
    input logic       [NumSlices-1:0]           wr_offer_i,
    input logic       [NumSlices-1:0][IdxW-1:0] wr_pick_i
);

  function automatic cb_cfg_t formal_cfg();
    cb_cfg_t cfg;
    cfg = CbCfgReduced;
    cfg.RobEntries = RobEntries;
    return cfg;
  endfunction

  localparam cb_cfg_t Cfg = formal_cfg();
  localparam int unsigned PageLines = 4096 >> LineOffW;
  localparam int unsigned PageLineW = $clog2(PageLines) + 2;

  // RESET
  logic unit_rst_n;

  unit_reset u_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .unit_rst_no(unit_rst_n)
  );

  // DESIGN
  cb_up_rsp_t                    axi_rsp;
  logic                          lreq_valid;
  cb_lreq_t                      lreq;
  line_t                         lreq_data;
  logic          [ NumPorts-1:0] rdrsp_valid;
  cb_rdrsp_t     [ NumPorts-1:0] rdrsp;
  logic          [ NumPorts-1:0] wrack_valid;
  cb_wrack_t     [ NumPorts-1:0] wrack;
  logic          [NumSlices-1:0] rsp_rd_valid;
  cb_slc_rdrsp_t [NumSlices-1:0] rsp_rd;
  logic          [NumSlices-1:0] rsp_rd_ready;
  logic          [NumSlices-1:0] rsp_wr_valid;
  cb_slc_wrack_t [NumSlices-1:0] rsp_wr;
  logic          [NumSlices-1:0] rsp_wr_ready;
  logic          [NumSlices-1:0][NumPorts-1:0] rsp_rd_dest;
  logic          [NumSlices-1:0][NumPorts-1:0] rsp_wr_dest;

  // verilator lint_off UNUSEDSIGNAL
  logic          [NumSlices-1:0] ret_ecc_corr;
  logic          [NumSlices-1:0] ret_ecc_uncorr;
  cb_err_evt_t   [NumSlices-1:0] ret_err;
  // verilator lint_on UNUSEDSIGNAL

  cb_port #(
      .Cfg   (Cfg),
      .PortId(0)
  ) u_port (
      .clk_i        (clk_i),
      .rst_ni       (unit_rst_n),
      .ready_i      (ready_i),
      .axi_req_i    (axi_req_i),
      .axi_rsp_o    (axi_rsp),
      .lreq_valid_o (lreq_valid),
      .lreq_o       (lreq),
      .lreq_data_o  (lreq_data),
      .lreq_ready_i (lreq_ready_i),
      .rdrsp_valid_i(rdrsp_valid[0]),
      .rdrsp_i      (rdrsp[0]),
      .wrack_valid_i(wrack_valid[0]),
      .wrack_i      (wrack[0])
  );

  cb_xbar_ret #(
      .Cfg(Cfg)
  ) u_ret (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n),
      .rsp_rd_valid_i(rsp_rd_valid),
      .rsp_rd_i      (rsp_rd),
      .rsp_rd_ready_o(rsp_rd_ready),
      .rsp_rd_dest_i (rsp_rd_dest),
      .rsp_wr_valid_i(rsp_wr_valid),
      .rsp_wr_i      (rsp_wr),
      .rsp_wr_ready_o(rsp_wr_ready),
      .rsp_wr_dest_i (rsp_wr_dest),
      .rdrsp_valid_o (rdrsp_valid),
      .rdrsp_o       (rdrsp),
      .wrack_valid_o (wrack_valid),
      .wrack_o       (wrack),
      .ecc_corr_o    (ret_ecc_corr),
      .ecc_uncorr_o  (ret_ecc_uncorr),
      .err_o         (ret_err)
  );

  port_order_check #(
      .IdBits    (1),
      .CheckLines(1'b1)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_i(axi_rsp),
      .arm_i    (arm_i)
  );

  // SLICE MODEL
  // Every line sent is held at a slice chosen when it leaves the port, and
  // the slices answer held lines in any order.
  logic       [RobEntries-1:0]              rd_held_q;
  logic       [RobEntries-1:0][SliceW-1:0]  rd_at_q;
  line_addr_t [RobEntries-1:0]              rd_line_q;
  logic       [RobEntries-1:0]              wr_held_q;
  logic       [RobEntries-1:0][SliceW-1:0]  wr_at_q;
  line_addr_t [RobEntries-1:0]              wr_line_q;
  logic                                     lreq_fire;
  logic       [      IdxW-1:0]              lreq_idx;

  assign lreq_fire = lreq_valid && lreq_ready_i;
  assign lreq_idx  = IdxW'(lreq.tag);

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    assign rsp_rd_valid[slice] = rd_offer_i[slice] && rd_held_q[rd_pick_i[slice]] &&
        (rd_at_q[rd_pick_i[slice]] == SliceW'(slice));
    assign rsp_rd[slice].port = '0;
    assign rsp_rd[slice].tag = RobTagW'(rd_pick_i[slice]);
    assign rsp_rd[slice].resp = rd_resp_i[slice];
    assign rsp_rd[slice].data = DataW'(rd_line_q[rd_pick_i[slice]]);

    assign rsp_wr_valid[slice] = wr_offer_i[slice] && wr_held_q[wr_pick_i[slice]] &&
        (wr_at_q[wr_pick_i[slice]] == SliceW'(slice));
    assign rsp_wr[slice].port = '0;
    assign rsp_wr[slice].tag = RobTagW'(wr_pick_i[slice]);
    assign rsp_wr[slice].resp = wr_line_q[wr_pick_i[slice]][0] ? RespSlvErr : RespOkay;

    // Every answer goes to port 0, and the destination names exactly the
    // answer offered in this cycle.
    assign rsp_rd_dest[slice] = NumPorts'(rsp_rd_valid[slice]);
    assign rsp_wr_dest[slice] = NumPorts'(rsp_wr_valid[slice]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_held_q <= '0;
      wr_held_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        if (rsp_rd_valid[slice] && rsp_rd_ready[slice]) rd_held_q[rd_pick_i[slice]] <= 1'b0;
        if (rsp_wr_valid[slice] && rsp_wr_ready[slice]) wr_held_q[wr_pick_i[slice]] <= 1'b0;
      end
      if (lreq_fire && !lreq.write) begin
        rd_held_q[lreq_idx] <= 1'b1;
        rd_at_q[lreq_idx]   <= rd_slice_i;
        rd_line_q[lreq_idx] <= lreq.line;
      end
      if (lreq_fire && lreq.write) begin
        wr_held_q[lreq_idx] <= 1'b1;
        wr_at_q[lreq_idx]   <= wr_slice_i;
        wr_line_q[lreq_idx] <= lreq.line;
      end
    end
  end

  // INPUT CONTRACT
  // Full-line INCR bursts of IDs 0 and 1 inside one 4 KiB page, reads of up
  // to four lines and writes of one. W follows its AW with every strobe set
  // and zero data, because the proof is about order and not about merging.
  cb_up_req_t req_q;
  logic       ar_wait_q;
  logic       aw_wait_q;
  logic       w_wait_q;

  always_ff @(posedge clk_i) begin
    req_q     <= axi_req_i;
    ar_wait_q <= axi_req_i.ar_valid && !axi_rsp.ar_ready;
    aw_wait_q <= axi_req_i.aw_valid && !axi_rsp.aw_ready;
    w_wait_q  <= axi_req_i.w_valid && !axi_rsp.w_ready;
  end

  always_comb begin
    assume (axi_req_i.ar.burst == BurstIncr && axi_req_i.ar.size == 3'(LineOffW));
    assume (axi_req_i.ar.len < 8'd4 && axi_req_i.ar.id < UpIdW'(2));
    assume ((PageLineW'(axi_req_i.ar.addr[11:LineOffW]) + PageLineW'(axi_req_i.ar.len)) <
            PageLineW'(PageLines));
    assume (axi_req_i.aw.burst == BurstIncr && axi_req_i.aw.size == 3'(LineOffW));
    assume (axi_req_i.aw.len == '0 && axi_req_i.aw.id < UpIdW'(2));
    assume (axi_req_i.w.strb == '1 && axi_req_i.w.data == '0);
    assume (!axi_req_i.w_valid || !u_port.aw_empty);
    assume (axi_req_i.w.last == u_port.wr_last_beat);
    if (ar_wait_q) assume (axi_req_i.ar_valid && axi_req_i.ar == req_q.ar);
    if (aw_wait_q) assume (axi_req_i.aw_valid && axi_req_i.aw == req_q.aw);
    if (w_wait_q) assume (axi_req_i.w_valid);
  end

  // MODEL CONSISTENCY
  // A tag is reused only after its line was answered.
  read_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lreq_fire && !lreq.write) || !rd_held_q[lreq_idx]);

  write_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lreq_fire && lreq.write) || !wr_held_q[lreq_idx]);

  read_tag_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lreq_fire || (32'(lreq.tag) < RobEntries));


  // REACHABILITY
  // A watched read burst of two lines or more and a watched write end after
  // waiting for an earlier burst of their ID.
  logic rd_behind_q;
  logic wr_behind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_behind_q <= 1'b0;
      wr_behind_q <= 1'b0;
    end else begin
      if (u_check.rd_start) rd_behind_q <= 1'b0;
      else if (u_check.rd_watch_q && u_check.rd_ahead_q != '0) rd_behind_q <= 1'b1;
      if (u_check.wr_start) wr_behind_q <= 1'b0;
      else if (u_check.wr_watch_q && u_check.wr_ahead_q != '0) wr_behind_q <= 1'b1;
    end
  end

  localparam int unsigned Goals = 2;

  logic [Goals-1:0] goal;

  assign goal[0] = u_check.rd_mine && axi_rsp.r.last && u_check.rd_len_q != '0 && rd_behind_q;
  assign goal[1] = u_check.wr_mine && wr_behind_q;

  reach_goals #(
      .Goals(Goals),
      .Reach(Reach)
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .goal_i(goal)
  );

endmodule
