// Rekey walker of one slice: key loads, epoch flip and relocation of every old tag.
module cb_rekey
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          start_i,        // CTRL.REKEY
    input  key_t          key_next_i,
    input  logic          sae_i,
    // system stream, for the key of an SAE rekey
    input  logic          sys_avail_i,
    input  rand_t         sys_draw_i,
    input  logic          sys_taken_i,    // the tag stage pops this cycle
    output logic          sys_pop_o,
    // pipeline
    input  logic          front_empty_i,  // issue stopped, no op from issue to T3
    input  logic          key_busy_i,
    output logic          issue_hold_o,
    output logic          svc_valid_o,
    output cb_op_t        svc_op_o,
    input  logic          svc_take_i,
    input  cb_walk_rsp_t  walk_rsp_i,
    // writeback entry for a relocation that may take an SAE
    input  logic          wb_free_any_i,
    input  wb_id_t        wb_free_id_i,
    output logic          wb_take_o,
    input  logic          op_done_i,      // a walk-read or relocation left K
    output cb_rekey_ctl_t ctl_o,
    output logic          busy_o,
    output logic          done_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned SetIndexW = $clog2(Sets);
  localparam int unsigned WalkW = SetIndexW + 1;  // both skews
  localparam int unsigned Buffers = 2;
  localparam int unsigned CountW = 8;
  localparam int unsigned KeyWords = KeyW / RandW;
  localparam int unsigned KeyWordW = $clog2(KeyWords + 1);
  localparam logic [1:0] LastPass = 2'd2;  // the third pass does not defer
  localparam int unsigned QueueW = 3;
  localparam logic [MaxWays-1:0] BuiltWays = MaxWays'((32'd1 << Ways) - 1);

  typedef enum logic [2:0] {
    StateIdle     = 3'd0,
    StateKey      = 3'd1,  // collecting an SAE key
    StateDrainIn  = 3'd2,
    StateLoadNext = 3'd3,
    StateWalk     = 3'd4,
    StateDrainOut = 3'd5,
    StateLoadCur  = 3'd6
  } state_e;

  // CONTROL STATE
  state_e state_q;
  key_t key_q;
  logic epoch_q;
  logic [QueueW-1:0] queued_q;  // rekeys queued by SAEs
  logic pending_ctrl_q;  // a firmware start met a running rekey
  key_t key_pending_q;
  logic [KeyWordW-1:0] key_words_q;

  // WALK STATE
  logic [WalkW-1:0] walk_q;  // next set to read, skew in the top bit
  logic walk_end_q;  // every set of this pass read
  logic [1:0] pass_q;
  logic found_q;  // this pass met an old tag
  logic [CountW-1:0] outstanding_q;
  logic [1:0] walks_q;  // walk-reads without an answer
  cb_walk_rsp_t [Buffers-1:0] buf_q;  // answers still holding tags to move
  logic [Buffers-1:0] buf_valid_q;
  logic head_q;
  logic tail_q;

  // ISSUE CHOICE
  // A walk-read is issued ahead of the relocations of the buffered set, so the
  // next set's tags are there when the current set runs out.
  logic [1:0] buf_used;
  logic can_walk;
  logic head_has;
  logic head_ready;
  logic last_pass;
  logic pick_walk;
  logic [MaxWays-1:0] head_ways;
  way_t reloc_way;
  logic [MaxWays-1:0] head_left;

  assign buf_used   = 2'(buf_valid_q[0]) + 2'(buf_valid_q[1]);
  assign can_walk   = state_q == StateWalk && !walk_end_q && (walks_q + buf_used) < 2'(Buffers);
  assign head_ways  = buf_q[head_q].ways;
  assign head_has   = state_q == StateWalk && buf_valid_q[head_q];
  assign pick_walk  = can_walk && (walks_q == '0 || !head_has);

  // A relocation of the last pass may evict its own line, so it carries a
  // writeback entry for the victim and waits until one is free.
  assign last_pass  = pass_q == LastPass;
  assign head_ready = head_has && (wb_free_any_i || !last_pass);

  always_comb begin
    reloc_way = '0;
    for (int way = MaxWays - 1; way >= 0; way--) begin
      if (head_ways[way]) reloc_way = way_t'(way);
    end
    head_left = head_ways & ~(MaxWays'(1) << reloc_way);
  end

  always_comb begin
    svc_op_o = '0;
    if (pick_walk) begin
      svc_op_o.kind = OpWalk;
      svc_op_o.tloc = '{skew: walk_q[SetIndexW], set: set_t'(walk_q[SetIndexW-1:0]), way: '0};
    end else begin
      svc_op_o.kind = OpReloc;
      svc_op_o.line = buf_q[head_q].line[reloc_way];
      svc_op_o.dline = buf_q[head_q].fwd[reloc_way];
      svc_op_o.tloc = '{skew: buf_q[head_q].skew, set: buf_q[head_q].set, way: reloc_way};
      svc_op_o.no_defer = last_pass;
      svc_op_o.wb_valid = last_pass;
      svc_op_o.wb = wb_free_id_i;
    end
  end

  assign svc_valid_o = pick_walk || head_ready;

  // PASSES
  logic take_walk;
  logic take_reloc;
  logic pass_done;

  assign take_walk = svc_take_i && pick_walk;
  assign take_reloc = svc_take_i && !pick_walk;
  assign wb_take_o = take_reloc && last_pass;
  assign pass_done = state_q == StateWalk && walk_end_q && walks_q == '0 && buf_valid_q == '0 &&
      outstanding_q == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      walk_q        <= '0;
      walk_end_q    <= 1'b0;
      pass_q        <= '0;
      found_q       <= 1'b0;
      outstanding_q <= '0;
      walks_q       <= '0;
      buf_valid_q   <= '0;
      head_q        <= 1'b0;
      tail_q        <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + CountW'(svc_take_i) - CountW'(op_done_i);
      walks_q <= walks_q + 2'(take_walk) - 2'(walk_rsp_i.valid);

      if (state_q == StateLoadNext || pass_done) begin
        walk_q     <= '0;
        walk_end_q <= 1'b0;
        found_q    <= 1'b0;
      end else if (take_walk) begin
        walk_q <= walk_q + 1'b1;
        if (walk_q == WalkW'(2 * Sets - 1)) walk_end_q <= 1'b1;
      end
      if (state_q == StateLoadNext) begin
        pass_q <= '0;
      end else if (pass_done && found_q && pass_q != LastPass) begin
        pass_q <= pass_q + 1'b1;
      end

      if (take_reloc && head_left == '0) begin
        buf_valid_q[head_q] <= 1'b0;
        head_q <= !head_q;
      end
      if (walk_rsp_i.valid && walk_rsp_i.ways != '0) begin
        found_q <= 1'b1;
        buf_valid_q[tail_q] <= 1'b1;
        tail_q <= !tail_q;
      end
    end
  end

  // The answers are data, kept out of the reset block so that reset does not
  // gate their enables.
  always_ff @(posedge clk_i) begin
    if (take_reloc) begin
      buf_q[head_q].ways <= head_left;
    end
    if (walk_rsp_i.valid && walk_rsp_i.ways != '0) begin
      buf_q[tail_q] <= walk_rsp_i;
    end
  end

  // KEYS AND EPOCH
  logic go;
  logic go_ctrl;
  logic finish;
  logic queue_sae;
  logic take_queued;

  assign go = state_q == StateIdle && (start_i || sae_i || pending_ctrl_q || queued_q != '0);
  assign go_ctrl = start_i || pending_ctrl_q;
  assign take_queued = go && !go_ctrl && !sae_i;

  // Every SAE that does not start a rekey itself queues one. The count
  // saturates, which only a storm of SAEs within one rekey can reach.
  assign queue_sae = sae_i && (state_q != StateIdle || go_ctrl);
  assign finish = state_q == StateLoadCur && !key_busy_i;
  assign sys_pop_o = state_q == StateKey && sys_avail_i && !sys_taken_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= StateIdle;
      key_q          <= '0;
      epoch_q        <= 1'b0;
      queued_q       <= '0;
      pending_ctrl_q <= 1'b0;
      key_pending_q  <= '0;
      key_words_q    <= '0;
    end else begin
      if (queue_sae && !take_queued && queued_q != '1) begin
        queued_q <= queued_q + 1'b1;
      end else if (take_queued && !queue_sae) begin
        queued_q <= queued_q - 1'b1;
      end
      if (state_q != StateIdle && start_i) begin
        pending_ctrl_q <= 1'b1;
        key_pending_q  <= key_next_i;
      end

      unique case (state_q)
        StateIdle: begin
          if (go) begin
            key_words_q <= '0;
            if (go_ctrl) begin
              pending_ctrl_q <= 1'b0;
              key_q          <= start_i ? key_next_i : key_pending_q;
              state_q        <= StateDrainIn;
            end else begin
              state_q <= StateKey;
            end
          end
        end
        StateKey: begin
          if (sys_pop_o) begin
            key_q[RandW*key_words_q+:RandW] <= sys_draw_i;
            key_words_q <= key_words_q + 1'b1;
            if (key_words_q == KeyWordW'(KeyWords - 1)) state_q <= StateDrainIn;
          end
        end
        StateDrainIn: begin
          if (front_empty_i) state_q <= StateLoadNext;
        end
        StateLoadNext: begin
          if (!key_busy_i) state_q <= StateWalk;
        end
        StateWalk: begin
          if (pass_done && !found_q) state_q <= StateDrainOut;
        end
        StateDrainOut: begin
          if (front_empty_i) begin
            epoch_q <= !epoch_q;
            state_q <= StateLoadCur;
          end
        end
        StateLoadCur: begin
          if (!key_busy_i) state_q <= StateIdle;
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  // Issue stops while the front drains and while a key schedule expands. The
  // slice registers this into its stop for the crossbar.
  assign issue_hold_o = state_q inside {StateDrainIn, StateLoadNext, StateDrainOut, StateLoadCur};

  always_comb begin
    ctl_o            = '0;
    ctl_o.rekey_mode = state_q inside {StateWalk, StateDrainOut};
    ctl_o.epoch      = epoch_q;
    ctl_o.next_load  = state_q == StateDrainIn && front_empty_i;
    ctl_o.next_key   = key_q;
    ctl_o.key_load   = state_q == StateDrainOut && front_empty_i;
  end

  assign busy_o = state_q != StateIdle || pending_ctrl_q || queued_q != '0;
  assign done_o = finish;

  // ASSERTIONS
  take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) svc_take_i |-> svc_valid_o);

  walk_answers_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) walk_rsp_i.valid |-> walks_q != '0);

  buffer_free_for_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      walk_rsp_i.valid && walk_rsp_i.ways != '0 |-> !buf_valid_q[tail_q] ||
      (take_reloc && head_q == tail_q && head_left == '0));

  relocation_entry_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) wb_take_o |-> wb_free_any_i);

  done_ops_were_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) op_done_i |-> outstanding_q != '0);

  ops_only_while_walking_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) svc_valid_o |-> state_q == StateWalk);

  walker_ways_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      walk_rsp_i.valid |-> (walk_rsp_i.ways & ~BuiltWays) == '0);

endmodule
