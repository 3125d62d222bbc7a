// Response merge of one slice: pipeline hits and MSHR answers.
module cb_mshr_rsp
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned TgtW = (Targets > 1) ? $clog2(Targets) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // answers owed by the MSHRs
    input logic [Entries-1:0][Targets-1:0] due_i,
    input cb_mshr_target_t [Entries-1:0][Targets-1:0] target_i,
    input logic [Entries-1:0][1:0] rd_resp_i,
    input logic [Entries-1:0][1:0] wr_resp_i,
    input logic [Entries-1:0] line_ready_i,  // no write into the line pending
    // reads of the answer line, which arrives in the next cycle
    output logic ans_req_o,
    output logic [IdxW-1:0] ans_idx_o,
    input logic ans_gnt_i,
    output logic [IdxW-1:0] ans_stage_idx_o,
    input line_t ans_line_i,
    input logic ans_bad_i,  // the line holds an uncorrectable word
    // pipeline responses at D3
    input logic rd_pending_i,
    input logic wr_pending_i,
    input logic d_rd_valid_i,
    input cb_slc_rdrsp_t d_rd_i,
    input logic d_wr_valid_i,
    input cb_slc_wrack_t d_wr_i,
    // slice outputs
    output logic rsp_rd_valid_o,
    output cb_slc_rdrsp_t rsp_rd_o,
    input logic rsp_rd_ready_i,
    output logic rsp_wr_valid_o,
    output cb_slc_wrack_t rsp_wr_o,
    input logic rsp_wr_ready_i,
    output logic rsp_hold_o,
    // answers sent this cycle
    output logic rd_clear_o,
    output logic [IdxW-1:0] rd_clear_idx_o,
    output logic [TgtW-1:0] rd_clear_tgt_o,
    output logic wr_clear_o,
    output logic [IdxW-1:0] wr_clear_idx_o,
    output logic [TgtW-1:0] wr_clear_tgt_o
);

  // ANSWERS OWED
  logic  [Entries-1:0]              rd_due_any;
  logic  [Entries-1:0]              wr_due_any;
  logic  [Entries-1:0][Targets-1:0] rd_due;
  logic  [Entries-1:0][Targets-1:0] wr_due;

  // ANSWER STAGE
  // A granted answer reads its line and waits here until the channel takes
  // it. Its MSHR is not read again meanwhile, so a target is never answered
  // twice.
  logic                             ans_valid_q;
  logic                             ans_fresh_q;  // the line is on the RAM output
  logic  [   IdxW-1:0]              ans_idx_q;
  logic  [Entries-1:0]              ans_vec_q;  // one-hot of ans_idx_q while valid
  logic  [   TgtW-1:0]              ans_tgt_q;
  line_t                            ans_hold_q;
  logic                             ans_bad_hold_q;
  line_t                            ans_line;
  logic                             ans_bad;

  for (genvar i = 0; i < Entries; i++) begin : gen_due
    for (genvar t = 0; t < Targets; t++) begin : gen_target
      assign rd_due[i][t] = due_i[i][t] && !target_i[i][t].write;
      assign wr_due[i][t] = due_i[i][t] && target_i[i][t].write;
    end
    assign rd_due_any[i] = (|rd_due[i]) && line_ready_i[i] && !ans_vec_q[i];
    assign wr_due_any[i] = |wr_due[i];
  end

  logic [Entries-1:0] rd_gnt;
  // verilator lint_off UNUSEDSIGNAL
  logic [Entries-1:0] wr_gnt;  // the index is used
  // verilator lint_on UNUSEDSIGNAL
  logic [IdxW-1:0] rd_idx;
  logic [IdxW-1:0] wr_idx;
  logic [TgtW-1:0] rd_tgt;
  logic [TgtW-1:0] wr_tgt;
  logic rd_candidate;
  logic mshr_rd_any;
  logic mshr_wr_any;
  logic mshr_rd_take;
  logic mshr_wr_take;

  cb_rr_arb #(
      .N(Entries)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_due_any),
      .take_i   (ans_gnt_i),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_idx),
      .valid_o  (rd_candidate)
  );

  cb_rr_arb #(
      .N(Entries)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_due_any),
      .take_i   (mshr_wr_take),
      .gnt_o    (wr_gnt),
      .gnt_idx_o(wr_idx),
      .valid_o  (mshr_wr_any)
  );

  always_comb begin
    rd_tgt = '0;
    for (int t = Targets - 1; t >= 0; t--) begin
      if (rd_due[rd_idx][t]) rd_tgt = TgtW'(t);
    end
    wr_tgt = '0;
    for (int t = Targets - 1; t >= 0; t--) begin
      if (wr_due[wr_idx][t]) wr_tgt = TgtW'(t);
    end
  end

  assign ans_req_o = rd_candidate && (!ans_valid_q || mshr_rd_take);
  assign ans_idx_o = rd_idx;
  assign ans_stage_idx_o = ans_idx_q;
  assign mshr_rd_any = ans_valid_q;
  assign ans_line = ans_fresh_q ? ans_line_i : ans_hold_q;
  assign ans_bad = ans_fresh_q ? ans_bad_i : ans_bad_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ans_valid_q <= 1'b0;
      ans_fresh_q <= 1'b0;
      ans_vec_q   <= '0;
    end else begin
      ans_fresh_q <= ans_gnt_i;
      if (ans_gnt_i) begin
        ans_valid_q <= 1'b1;
        ans_vec_q   <= rd_gnt;
      end else if (mshr_rd_take) begin
        ans_valid_q <= 1'b0;
        ans_vec_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ans_gnt_i) begin
      ans_idx_q <= rd_idx;
      ans_tgt_q <= rd_tgt;
    end
    if (ans_fresh_q) begin
      ans_hold_q     <= ans_line_i;
      ans_bad_hold_q <= ans_bad_i;
    end
  end

  // MERGE
  // The pipeline's response at D3 and the other answers alternate when both
  // wait, so neither side can starve the other. The pipeline is held while the
  // channel is not its own; the hold depends on registers only.
  logic rd_turn_q;  // the MSHRs go next on the read channel
  logic wr_turn_q;
  logic rd_hold;
  logic wr_hold;

  assign rd_hold = rd_pending_i && (!rsp_rd_ready_i || (rd_turn_q && mshr_rd_any));
  assign wr_hold = wr_pending_i && (!rsp_wr_ready_i || (wr_turn_q && mshr_wr_any));
  assign rsp_hold_o = rd_hold || wr_hold;

  always_comb begin
    rsp_rd_valid_o = d_rd_valid_i || mshr_rd_any;
    rsp_rd_o = d_rd_i;
    if (!d_rd_valid_i) begin
      rsp_rd_o.port = target_i[ans_idx_q][ans_tgt_q].port;
      rsp_rd_o.tag = target_i[ans_idx_q][ans_tgt_q].tag;
      rsp_rd_o.resp = (ans_bad && rd_resp_i[ans_idx_q] == RespOkay) ? RespSlvErr :
          rd_resp_i[ans_idx_q];
      rsp_rd_o.data = ans_line;
    end
    rsp_wr_valid_o = d_wr_valid_i || mshr_wr_any;
    rsp_wr_o = d_wr_i;
    if (!d_wr_valid_i) begin
      rsp_wr_o.port = target_i[wr_idx][wr_tgt].port;
      rsp_wr_o.tag  = target_i[wr_idx][wr_tgt].tag;
      rsp_wr_o.resp = wr_resp_i[wr_idx];
    end
  end

  assign mshr_rd_take = !d_rd_valid_i && mshr_rd_any && rsp_rd_ready_i;
  assign mshr_wr_take = !d_wr_valid_i && mshr_wr_any && rsp_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_turn_q <= 1'b0;
      wr_turn_q <= 1'b0;
    end else begin
      if (d_rd_valid_i && rsp_rd_ready_i) rd_turn_q <= mshr_rd_any;
      else if (mshr_rd_take) rd_turn_q <= 1'b0;
      if (d_wr_valid_i && rsp_wr_ready_i) wr_turn_q <= mshr_wr_any;
      else if (mshr_wr_take) wr_turn_q <= 1'b0;
    end
  end

  assign rd_clear_o = mshr_rd_take;
  assign rd_clear_idx_o = ans_idx_q;
  assign rd_clear_tgt_o = ans_tgt_q;
  assign wr_clear_o = mshr_wr_take;
  assign wr_clear_idx_o = wr_idx;
  assign wr_clear_tgt_o = wr_tgt;

  // ASSERTIONS
  pipe_read_has_channel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_rd_valid_i |-> rsp_rd_ready_i);

  pipe_write_has_channel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_wr_valid_i |-> rsp_wr_ready_i);

  answer_vector_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ans_vec_q == (ans_valid_q ? (Entries'(1) << ans_idx_q) : '0));

  answer_still_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ans_valid_q |-> rd_due[ans_idx_q][ans_tgt_q]);

  rd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_rd_valid_o && !rsp_rd_ready_i |=> rsp_rd_valid_o);

endmodule
