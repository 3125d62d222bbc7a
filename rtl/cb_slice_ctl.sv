// Slice control between its units: service share, issue stop, draws and line claims.
module cb_slice_ctl
  import cb_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cb_part_cfg_t  [  NumParts-1:0] part_cfg_i,
    input  logic                           rsp_hold_i,
    input  logic                           data_hold_i,
    output logic                           hold_back_o,
    output logic                           advance_o,           // T1 to D3 move on
    // service ops of the walker and maintenance
    input  logic                           rekey_svc_valid_i,
    input  cb_op_t                         rekey_svc_op_i,
    output logic                           rekey_svc_take_o,
    input  logic                           maint_svc_valid_i,
    input  cb_op_t                         maint_svc_op_i,
    output logic                           maint_svc_take_o,
    output logic                           svc_valid_o,
    output cb_op_t                         svc_op_o,
    input  logic                           svc_take_i,
    // writeback entry of a service op, taken with the op at issue
    input  logic                           wb_free_any_i,
    input  wb_id_t                         wb_free_id_i,
    output logic                           reloc_wb_take_o,
    output logic                           maint_wb_take_o,
    // issue stop and rekey mode for the crossbar
    input  logic                           rekey_issue_hold_i,
    input  logic                           rekey_mode_i,
    input  logic                           tag_init_done_i,
    input  logic                           issue_valid_i,
    input  logic                           cipher_empty_i,
    input  logic                           tag_empty_i,         // front buffer and T1 to T3
    output logic                           issue_stop_o,
    output logic                           rekey_mode_o,
    output logic                           front_empty_o,
    // walker ops leaving the K register
    // verilator lint_off UNUSEDSIGNAL
    // Only valid and kind are read.
    input  cb_pipe_t                       k_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           walker_op_done_o,
    // randomness
    input  logic          [NumStreams-1:0] rand_avail_i,
    input  rand_t         [NumStreams-1:0] rand_head_i,
    input  logic          [  NumParts-1:0] rand_next_avail_i,
    input  rand_t         [  NumParts-1:0] rand_next_i,
    input  logic                           rand_switch_i,
    input  logic                           part_pop_i,          // one cycle after K1
    input  pid_t                           part_pop_pid_i,
    input  logic                           tag_sys_pop_i,
    input  logic                           rekey_sys_pop_i,
    output cb_rand_pop_t                   rand_pop_o,
    output logic          [NumStreams-1:0] draw_avail_o,        // as K sees them
    output rand_t         [NumStreams-1:0] draw_head_o,
    output logic          [  NumParts-1:0] stream_en_o,
    input  logic                           key_loaded_i,
    output cb_part_cfg_t  [  NumParts-1:0] evict_part_cfg_o,
    // free-line claim at K1
    // verilator lint_off UNUSEDSIGNAL
    // The draw goes to cb_evict, not to the claim, and is read here by an assertion.
    input  cb_alloc_req_t                  alloc_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cb_alloc_rsp_t                  alloc_rsp_i,
    input  cb_free_cand_t [  NumParts-1:0] free_cand_i,
    output logic                           claim_o,
    output line_idx_t                      claim_line_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned StreamW = $clog2(NumStreams);

  // BACK HOLD
  // Both holds are flops in their own units, so the OR is the only gate
  // between them and the stages they freeze.
  logic hold_back;

  assign hold_back   = rsp_hold_i || data_hold_i;
  assign hold_back_o = hold_back;
  assign advance_o   = !hold_back;

  // SERVICE SHARE
  // The walker and maintenance take the service slots in turn.
  localparam int unsigned SvcRekey = 0;
  localparam int unsigned SvcMaint = 1;

  logic [1:0] svc_req;
  logic [1:0] svc_gnt;
  logic       svc_idx;

  assign svc_req[SvcRekey] = rekey_svc_valid_i;
  assign svc_req[SvcMaint] = maint_svc_valid_i;

  logic   svc_any;
  logic   svc_load;
  logic   svc_valid_q;
  cb_op_t svc_op_q;

  cb_rr_arb #(
      .N(2)
  ) u_svc_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (svc_req),
      .take_i   (svc_load),
      .gnt_o    (svc_gnt),
      .gnt_idx_o(svc_idx),
      .valid_o  (svc_any)
  );

  // SERVICE REGISTER
  // The offered op leaves from flops, because the crossbar picks the ops of a
  // refill cycle and its install take from the op's kind in the same cycle.
  // The walker or maintenance sees its op taken when it enters the register,
  // which it then keeps until the crossbar takes it. The writeback entry is
  // taken only at issue, because an install may take the free entry in the
  // cycle the register loads.
  assign svc_load = !svc_valid_q || svc_take_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      svc_valid_q <= 1'b0;
      svc_op_q    <= '0;
    end else if (svc_load) begin
      svc_valid_q <= svc_any;
      if (svc_any) begin
        svc_op_q <= (svc_idx == 1'(SvcMaint)) ? maint_svc_op_i : rekey_svc_op_i;
      end
    end
  end

  always_comb begin
    svc_op_o    = svc_op_q;
    svc_op_o.wb = wb_free_id_i;
  end

  assign svc_valid_o      = svc_valid_q && (wb_free_any_i || !svc_op_q.wb_valid);
  assign reloc_wb_take_o  = svc_take_i && svc_op_q.wb_valid && svc_op_q.kind == OpReloc;
  assign maint_wb_take_o  = svc_take_i && svc_op_q.wb_valid && svc_op_q.kind != OpReloc;
  assign rekey_svc_take_o = svc_gnt[SvcRekey] && svc_load;
  assign maint_svc_take_o = svc_gnt[SvcMaint] && svc_load;

  // ISSUE STOP
  // The crossbar grants from these flops in the cycle it sees them. The op it
  // granted in the cycle before the stop shows at issue in the first stop
  // cycle, so the front counts as empty only from then on.
  logic issue_stop_q;
  logic rekey_mode_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      issue_stop_q <= 1'b1;
      rekey_mode_q <= 1'b0;
    end else begin
      issue_stop_q <= rekey_issue_hold_i || !tag_init_done_i;
      rekey_mode_q <= rekey_mode_i;
    end
  end

  assign issue_stop_o  = issue_stop_q;
  assign rekey_mode_o  = rekey_mode_q;
  assign front_empty_o = issue_stop_q && !issue_valid_i && cipher_empty_i && tag_empty_i;

  // WALKER PROGRESS
  logic walker_op_done_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      walker_op_done_q <= 1'b0;
    end else begin
      walker_op_done_q <= k_i.valid && (k_i.op.kind inside {OpWalk, OpReloc}) && !hold_back;
    end
  end

  assign walker_op_done_o = walker_op_done_q;

  // RANDOMNESS
  // The pop of an allocating miss leaves a flop of cb_mshr a cycle after K1.
  // Until it reaches the stream, K sees the draw after that stream's head. A
  // pop in the cycle of rand_switch_i is dropped, because the switch has
  // already emptied every stream.
  logic part_pop;

  assign part_pop = part_pop_i && !rand_switch_i;
  assign rand_pop_o = '{
          part_pop: part_pop,
          part_pid: part_pop_pid_i,
          sys_pop: tag_sys_pop_i || rekey_sys_pop_i
      };

  always_comb begin
    draw_avail_o = rand_avail_i;
    draw_head_o  = rand_head_i;
    for (int unsigned part = 0; part < NumParts; part++) begin
      if (part_pop && part_pop_pid_i == pid_t'(part)) begin
        draw_avail_o[part] = rand_next_avail_i[part];
        draw_head_o[part]  = rand_next_i[part];
      end
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      stream_en_o[part] = |part_cfg_i[part].clusters;
    end
  end

  // FIRST RANDOM KEY
  // Until the first RAND_KEY load no partition owns a cluster as far as
  // allocation is concerned, so its misses are read through from memory.
  always_comb begin
    evict_part_cfg_o = part_cfg_i;
    for (int unsigned part = 0; part < NumParts; part++) begin
      if (!key_loaded_i) evict_part_cfg_o[part].clusters = '0;
    end
  end

  // FREE-LINE CLAIM
  // A free line is claimed in the cycle its miss leaves K with a line that
  // holds nothing, so the next miss at K already sees the following free
  // line. The claimed line is the partition's candidate, taken by the
  // registered partition of K1 rather than from the response, which waits for
  // the victim draw.
  assign claim_o = alloc_req_i.valid && alloc_rsp_i.ok && !alloc_rsp_i.victim && !hold_back;
  assign claim_line_o = free_cand_i[alloc_req_i.pid].line;

  // ASSERTIONS
  service_take_granted_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) svc_take_i |-> svc_valid_o);

  service_offer_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) svc_valid_q && !svc_take_i |=>
      svc_valid_q && $stable(
      svc_op_q
  ));

  service_entry_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      reloc_wb_take_o || maint_wb_take_o |-> wb_free_any_i);

  service_source_take_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(rekey_svc_take_o && maint_svc_take_o));

  claim_is_free_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) claim_o |-> !alloc_rsp_i.no_cluster);

  claim_is_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) claim_o |-> claim_line_o == alloc_rsp_i.line);

  no_issue_while_stopped_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) issue_stop_q && $past(
      issue_stop_q
  ) |-> !issue_valid_i);

  mode_changes_while_stopped_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) rekey_mode_q != $past(
      rekey_mode_q
  ) |-> $past(
      issue_stop_q
  ));

  popped_draw_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) rand_pop_o.part_pop |->
      rand_avail_i[StreamW'(part_pop_pid_i)] && part_pop_pid_i == $past(
      alloc_req_i.pid
  ) && rand_head_i[StreamW'(part_pop_pid_i)] == $past(
      alloc_req_i.draw
  ));

  no_allocation_before_key_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !key_loaded_i |-> !claim_o);

endmodule
