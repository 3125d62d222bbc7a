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
    input logic [Entries-1:0][Targets-1:0] tgt_lost_i,  // the write's bytes were lost
    input logic [Entries-1:0] line_busy_i,  // a write into the line is pending
    // reads of the answer line, which arrives in the next cycle
    output logic ans_req_o,
    output logic [IdxW-1:0] ans_idx_o,
    input logic ans_gnt_i,
    output logic [IdxW-1:0] ans_stage_idx_o,
    input line_t ans_line_i,
    input logic ans_bad_i,  // the line holds an uncorrectable word
    // pipeline responses
    input logic hold_back_i,
    // Only the action, kind and valid bit of the op entering D1 are used.
    // verilator lint_off UNUSEDSIGNAL
    input cb_pipe_t k_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic rd_pending_i,  // checked against the own D3 flags
    input logic wr_pending_i,
    input logic d_rd_valid_i,
    input cb_slc_rdrsp_t d_rd_i,
    input logic d_wr_valid_i,
    input cb_slc_wrack_t d_wr_i,
    // slice outputs
    output logic rsp_rd_valid_o,
    output cb_slc_rdrsp_t rsp_rd_o,
    input logic rsp_rd_ready_i,  // a read response fits in the next cycle
    output logic [NumPorts-1:0] rsp_rd_dest_o,  // ports a read response may enter now
    output logic rsp_wr_valid_o,
    output cb_slc_wrack_t rsp_wr_o,
    input logic rsp_wr_ready_i,  // an acknowledge fits in the next cycle
    output logic [NumPorts-1:0] rsp_wr_dest_o,
    output logic rsp_hold_o,
    // answers sent this cycle
    output logic rd_clear_o,
    output logic [IdxW-1:0] rd_clear_idx_o,
    output logic [TgtW-1:0] rd_clear_tgt_o,
    output logic wr_clear_o,
    output logic [IdxW-1:0] wr_clear_idx_o,
    output logic [TgtW-1:0] wr_clear_tgt_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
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
    assign rd_due_any[i] = (|rd_due[i]) && !line_busy_i[i] && !ans_vec_q[i];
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
      .rst_ni   (rst_n),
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
      .rst_ni   (rst_n),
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

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  // RESPONSES IN FLIGHT
  // Flags of the responses that D1 to D3 will give, advanced with the
  // pipeline, so the hold never waits for cb_data.
  localparam int unsigned Stages = 3;

  logic advance;
  logic [Stages-1:0] rd_stage_q;
  logic [Stages-1:0] wr_stage_q;
  port_id_t [Stages-1:0] port_stage_q;
  logic k_rd;
  logic k_wr;

  assign advance = !hold_back_i;
  assign k_rd = k_i.valid && (k_i.act == ActReadHit ||
                              (k_i.act == ActTagErr && k_i.op.kind == OpRead));
  assign k_wr = k_i.valid && (k_i.act == ActWriteHit ||
                              (k_i.act == ActTagErr && k_i.op.kind != OpRead));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_stage_q <= '0;
      wr_stage_q <= '0;
    end else if (advance) begin
      rd_stage_q <= {rd_stage_q[Stages-2:0], k_rd};
      wr_stage_q <= {wr_stage_q[Stages-2:0], k_wr};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) port_stage_q <= {port_stage_q[Stages-2:0], k_i.op.port};
  end

  // MERGE
  // The crossbar's ready says whether a response fits in the next cycle, so
  // the registered hold stops D3 in time and a response that reaches D3
  // always has a place. Answers take the cycles in which D3 sends nothing.
  // When an answer has waited behind a pipeline response, the next D3
  // response is held for one cycle, so streaming hits cannot starve it.
  logic rd_room_q;  // a read response fits in this cycle
  logic wr_room_q;
  logic rd_turn_q;  // the MSHRs go next on the read channel
  logic wr_turn_q;
  logic rd_turn_d;
  logic wr_turn_d;
  logic rd_next;  // D3 holds a read response in the next cycle
  logic wr_next;
  logic rd_wait_d;  // an answer still waits in the next cycle
  logic wr_wait_d;
  logic hold_d;
  logic hold_q;
  port_id_t port_next;  // port of the response D3 holds in the next cycle
  logic rd_pipe_dest_q;  // D3 may push a read response in this cycle
  logic wr_pipe_dest_q;
  port_id_t pipe_port_q;

  assign mshr_rd_take = !d_rd_valid_i && mshr_rd_any && rd_room_q;
  assign mshr_wr_take = !d_wr_valid_i && mshr_wr_any && wr_room_q;

  always_comb begin
    rd_turn_d = rd_turn_q;
    if (d_rd_valid_i) rd_turn_d = mshr_rd_any;
    else if (mshr_rd_take) rd_turn_d = 1'b0;
    wr_turn_d = wr_turn_q;
    if (d_wr_valid_i) wr_turn_d = mshr_wr_any;
    else if (mshr_wr_take) wr_turn_d = 1'b0;
  end

  assign rd_next = advance ? rd_stage_q[Stages-2] : rd_stage_q[Stages-1];
  assign wr_next = advance ? wr_stage_q[Stages-2] : wr_stage_q[Stages-1];
  assign rd_wait_d = mshr_rd_any && !mshr_rd_take;
  assign wr_wait_d = mshr_wr_any && !mshr_wr_take;
  assign port_next = advance ? port_stage_q[Stages-2] : port_stage_q[Stages-1];
  assign hold_d = (rd_next && (!rsp_rd_ready_i || (rd_turn_d && rd_wait_d))) ||
      (wr_next && (!rsp_wr_ready_i || (wr_turn_d && wr_wait_d)));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_room_q <= 1'b0;
      wr_room_q <= 1'b0;
      rd_turn_q <= 1'b0;
      wr_turn_q <= 1'b0;
      hold_q    <= 1'b0;
      rd_pipe_dest_q <= 1'b0;
      wr_pipe_dest_q <= 1'b0;
      pipe_port_q <= '0;
    end else begin
      rd_room_q <= rsp_rd_ready_i;
      wr_room_q <= rsp_wr_ready_i;
      rd_turn_q <= rd_turn_d;
      wr_turn_q <= wr_turn_d;
      hold_q    <= hold_d;
      rd_pipe_dest_q <= rd_next && !hold_d;
      wr_pipe_dest_q <= wr_next && !hold_d;
      pipe_port_q <= port_next;
    end
  end

  assign rsp_hold_o = hold_q;

  // DESTINATIONS
  // The crossbar counts a push into each queue named here, so its ready can
  // look one cycle ahead without seeing hold_back. D3 is named unless this
  // unit holds it, and only the bank hold can still stop it, which wastes a
  // place for a cycle. A waiting read answer names its own port. A write
  // answer is picked late from the MSHRs, so it names every port.
  logic [NumPorts-1:0] wr_answer_dest;

  assign wr_answer_dest = {NumPorts{mshr_wr_any && wr_room_q}};

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rsp_rd_dest_o[port] = (rd_pipe_dest_q && pipe_port_q == port_id_t'(port)) ||
          (ans_valid_q && rd_room_q &&
           target_i[ans_idx_q][ans_tgt_q].port == port_id_t'(port));
      rsp_wr_dest_o[port] = (wr_pipe_dest_q && pipe_port_q == port_id_t'(port)) ||
          wr_answer_dest[port];
    end
  end

  always_comb begin
    rsp_rd_valid_o = d_rd_valid_i || mshr_rd_take;
    rsp_rd_o = d_rd_i;
    if (!d_rd_valid_i) begin
      rsp_rd_o.port = target_i[ans_idx_q][ans_tgt_q].port;
      rsp_rd_o.tag = target_i[ans_idx_q][ans_tgt_q].tag;
      rsp_rd_o.resp = (ans_bad && rd_resp_i[ans_idx_q] == RespOkay) ? RespSlvErr :
          rd_resp_i[ans_idx_q];
      rsp_rd_o.data = ans_line;
    end
    rsp_wr_valid_o = d_wr_valid_i || mshr_wr_take;
    rsp_wr_o = d_wr_i;
    if (!d_wr_valid_i) begin
      rsp_wr_o.port = target_i[wr_idx][wr_tgt].port;
      rsp_wr_o.tag  = target_i[wr_idx][wr_tgt].tag;
      rsp_wr_o.resp = (tgt_lost_i[wr_idx][wr_tgt] && wr_resp_i[wr_idx] == RespOkay) ?
          RespSlvErr : wr_resp_i[wr_idx];
    end
  end

  assign rd_clear_o = mshr_rd_take;
  assign rd_clear_idx_o = ans_idx_q;
  assign rd_clear_tgt_o = ans_tgt_q;
  assign wr_clear_o = mshr_wr_take;
  assign wr_clear_idx_o = wr_idx;
  assign wr_clear_tgt_o = wr_tgt;

  // ASSERTIONS
  pipe_read_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) d_rd_valid_i |-> rd_room_q);

  pipe_write_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) d_wr_valid_i |-> wr_room_q);

  read_push_named_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rsp_rd_valid_o |-> rsp_rd_dest_o[rsp_rd_o.port]);

  write_push_named_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rsp_wr_valid_o |-> rsp_wr_dest_o[rsp_wr_o.port]);

  pipe_read_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rd_pending_i == rd_stage_q[Stages-1] && d_rd_valid_i == (advance && rd_pending_i));

  pipe_write_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      wr_pending_i == wr_stage_q[Stages-1] && d_wr_valid_i == (advance && wr_pending_i));

  answer_vector_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ans_vec_q == (ans_valid_q ? (Entries'(1) << ans_idx_q) : '0));

  answer_still_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ans_valid_q |-> rd_due[ans_idx_q][ans_tgt_q]);

endmodule
