// Two free-running AES-128 datapaths: set indices for every op and counter-mode randomness.
module cb_cipher
  import cb_pkg::*;
  import cb_aes_pkg::state_t;
#(
    parameter cb_cfg_t     Cfg     = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        issue_valid_i,
    input  cb_op_t                                                      issue_op_i,
    input  logic                                                        refill_slot_i,
    output cb_pipe_t                                                    c11_o,
    input  logic                                                        key_load_i,
    input  key_t                                                        key_i,
    input  logic                                                        next_load_i,
    input  key_t                                                        next_key_i,
    input  logic                                                        rekey_mode_i,
    input  logic                                                        rand_key_load_i,
    input  key_t                                                        rand_key_i,
    input  logic         [                                  NumParts-1:0] stream_en_i,
    input  cb_rand_pop_t                                                rand_pop_i,
    output logic         [                                NumStreams-1:0] rand_avail_o,
    output rand_t        [                                NumStreams-1:0] rand_head_o,
    output logic         [$clog2(BlockW / RandW * Cfg.RandFifoBlocks + 1)-1:0] sys_draws_o,
    output logic                                                        key_loaded_o,
    output logic                                                        rand_switch_o,
    output logic                                                        empty_o,
    output logic                                                        key_busy_o
);

  localparam int unsigned Stages = CipherStages;
  localparam int unsigned Rounds = Stages - 1;
  localparam int unsigned NumPaths = 2;
  localparam int unsigned PathA = 0;
  localparam int unsigned PathB = 1;
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned FifoDepth = Cfg.RandFifoBlocks;
  localparam int unsigned FifoPtrW = (FifoDepth > 1) ? $clog2(FifoDepth) : 1;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned CounterW = 64;  // never wraps in the life of the part
  localparam int unsigned CounterLowW = 8;
  localparam int unsigned CounterMidW = 24;
  localparam int unsigned CounterHighLsb = CounterLowW + CounterMidW;
  localparam int unsigned StreamFieldW = 8;
  localparam int unsigned SliceFieldW = 8;
  localparam int unsigned BlockPadW = BlockW - StreamFieldW - SliceFieldW - CounterW;
  localparam int unsigned DrawsPerBlock = BlockW / RandW;
  localparam int unsigned WordW = $clog2(DrawsPerBlock);
  localparam int unsigned SysDrawsW = $clog2(DrawsPerBlock * FifoDepth + 1);
  localparam logic [SetW-1:0] SetMask = SetW'(Cfg.TagSets - 1);

  typedef enum logic [1:0] {
    KeyCurrent = 2'd0,
    KeyNext    = 2'd1,
    KeyRand    = 2'd2
  } key_sel_e;

  // What travels beside the state of each datapath stage
  typedef struct packed {
    logic               valid;
    logic               random;    // counter block for a stream
    logic [StreamW-1:0] stream;
    logic               rand_gen;  // key generation of a counter block
    key_sel_e           key_sel;
  } stage_info_t;

  // KEY SCHEDULES
  state_t [Rounds:0] keys_current;
  state_t [Rounds:0] keys_next;
  state_t [1:0][Rounds:0] keys_rand;  // one schedule per key generation
  logic current_busy;
  logic next_busy;
  logic [1:0] rand_busy;
  logic [1:0] rand_load;

  cb_aes_keyexp u_keys_current (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (key_load_i),
      .key_i       (key_i),
      .round_keys_o(keys_current),
      .busy_o      (current_busy)
  );

  cb_aes_keyexp u_keys_next (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (next_load_i),
      .key_i       (next_key_i),
      .round_keys_o(keys_next),
      .busy_o      (next_busy)
  );

  for (genvar gen = 0; gen < 2; gen++) begin : gen_rand_keys
    cb_aes_keyexp u_keys_rand (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .load_i      (rand_load[gen]),
        .key_i       (rand_key_i),
        .round_keys_o(keys_rand[gen]),
        .busy_o      (rand_busy[gen])
    );
  end

  // RANDOM KEY SWITCH
  // A written key is expanded into the schedule of the other generation. The
  // old generation's blocks are dropped at the end of the cycle of switch_q,
  // and rand_switch_o follows in the next cycle, when no block is held.
  logic rand_gen_q;  // generation of the key in effect
  logic shadow_gen;
  logic shadow_pending_q;
  logic switch_d;
  logic switch_q;
  logic switched_q;
  logic key_loaded_q;

  // In the switch cycle the old schedule is the next shadow
  assign shadow_gen = switch_q ? rand_gen_q : !rand_gen_q;

  always_comb begin
    rand_load = '0;
    rand_load[shadow_gen] = rand_key_load_i;
  end

  // A write in the cycle the expansion ends restarts it, so the last write wins
  assign switch_d = shadow_pending_q && !rand_busy[shadow_gen] && !rand_key_load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rand_gen_q <= 1'b0;
      shadow_pending_q <= 1'b0;
      switch_q <= 1'b0;
      switched_q <= 1'b0;
      key_loaded_q <= 1'b0;
    end else begin
      shadow_pending_q <= rand_key_load_i || (shadow_pending_q && !switch_d);
      switch_q <= switch_d;
      switched_q <= switch_q;
      if (switch_q) begin
        rand_gen_q   <= !rand_gen_q;
        key_loaded_q <= 1'b1;
      end
    end
  end

  assign rand_switch_o = switched_q;
  assign key_loaded_o  = key_loaded_q;

  // STREAM ROTATION
  logic [NumStreams-1:0] stream_enable;
  logic [StreamW-1:0] rotation_q;
  logic [StreamW-1:0] rotation_next;
  logic [StreamW-1:0] slot_stream;  // chosen a cycle ahead
  logic [StreamW-1:0] slot_next;
  logic slot_has_room;
  logic refill_cycle;
  logic rotation_move;
  logic rand_issue;
  logic [NumStreams-1:0][CounterW-1:0] counter_q;
  logic [NumStreams-1:0][1:0] carry_q;  // a counter segment wrapped, the next one counts
  logic [NumStreams-1:0][FifoCountW-1:0] stored_q;
  logic [NumStreams-1:0][FifoCountW-1:0] inflight_q;

  assign stream_enable = {1'b1, stream_en_i};

  // Outside a rekey datapath B refills in every cycle. During one, datapath A
  // refills in the crossbar's refill cycles. Neither depends on issue or stalls.
  assign refill_cycle = rekey_mode_i ? refill_slot_i : 1'b1;
  assign rotation_move = key_loaded_q && !switch_q && refill_cycle;

  // A slot whose stream has no room stays idle, so refill times never depend on demand
  assign slot_has_room = (32'(stored_q[slot_stream]) + 32'(inflight_q[slot_stream])) < FifoDepth &&
      carry_q[slot_stream] == '0;
  assign rand_issue = rotation_move && slot_has_room;

  // The next slot's stream is the first enabled stream at or after the pointer
  // that the rotation will hold, searched a cycle ahead and registered, so a
  // stream joins or leaves the rotation a cycle after its clusters change. The
  // system stream is always enabled and comes last, so the search never wraps.
  logic [StreamW-1:0] rotation_moved;
  logic [StreamW-1:0] slot_kept;
  logic [StreamW-1:0] slot_moved;

  function automatic logic [StreamW-1:0] first_enabled(logic [StreamW-1:0] from,
                                                       logic [NumStreams-1:0] enable);
    logic found;
    found = 1'b0;
    first_enabled = SysStream[StreamW-1:0];
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (!found && StreamW'(stream) >= from && enable[stream]) begin
        found = 1'b1;
        first_enabled = StreamW'(stream);
      end
    end
  endfunction

  assign rotation_moved = (32'(slot_stream) == NumStreams - 1) ? '0 : slot_stream + 1'b1;
  assign slot_kept = first_enabled(switch_q ? '0 : rotation_q, stream_enable);
  assign slot_moved = first_enabled(rotation_moved, stream_enable);
  assign rotation_next = switch_q ? '0 : (rotation_move ? rotation_moved : rotation_q);
  assign slot_next = rotation_move ? slot_moved : slot_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotation_q  <= '0;
      slot_stream <= '0;
    end else begin
      rotation_q  <= rotation_next;
      slot_stream <= slot_next;
    end
  end

  // DATAPATH INPUTS
  stage_info_t [NumPaths-1:0][Stages:1] info_q;
  state_t [NumPaths-1:0] state_q;  // C1, after the first key addition
  state_t [NumPaths-1:0][Rounds:1] round_out;
  cb_pipe_t [Stages:1] pipe_q;
  logic [Stages:1] pipe_valid_q;
  logic [NumPaths-1:0] rand_issue_path;
  stage_info_t [NumPaths-1:0] info_in;
  state_t [NumPaths-1:0] state_in;
  state_t rand_block;
  state_t rand_key_active;
  stage_info_t rand_info;

  assign rand_issue_path[PathA] = rekey_mode_i && rand_issue;
  assign rand_issue_path[PathB] = !rekey_mode_i && rand_issue;

  assign rand_block = {
    StreamFieldW'(slot_stream), SliceFieldW'(SliceId), BlockPadW'(0), counter_q[slot_stream]
  };
  assign rand_key_active = keys_rand[rand_gen_q][0];

  assign rand_info = '{
          valid: 1'b1,
          random: 1'b1,
          stream: slot_stream,
          rand_gen: rand_gen_q,
          key_sel: KeyRand
      };

  function automatic state_t line_block(line_addr_t line);
    return state_t'({{(BlockW - LineAddrW) {1'b0}}, line});
  endfunction

  always_comb begin
    info_in  = '0;
    state_in = '0;

    // Datapath A: the op under the current key, or a refill block during a rekey
    if (rand_issue_path[PathA]) begin
      info_in[PathA]  = rand_info;
      state_in[PathA] = rand_block ^ rand_key_active;
    end else if (issue_valid_i) begin
      info_in[PathA].valid   = 1'b1;
      info_in[PathA].key_sel = KeyCurrent;
      state_in[PathA]        = line_block(issue_op_i.line) ^ keys_current[0];
    end

    // Datapath B: the next-key index during a rekey, refill blocks otherwise
    if (rand_issue_path[PathB]) begin
      info_in[PathB]  = rand_info;
      state_in[PathB] = rand_block ^ rand_key_active;
    end else if (rekey_mode_i && issue_valid_i) begin
      info_in[PathB].valid   = 1'b1;
      info_in[PathB].key_sel = KeyNext;
      state_in[PathB]        = line_block(issue_op_i.line) ^ keys_next[0];
    end
  end

  // STAGE INFO AND OP PIPE
  // Valid bits are reset, payloads are not, because a bubble's payload is never used.
  logic [NumPaths-1:0][Stages:1] info_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_valid_q <= '0;
      pipe_valid_q <= '0;
    end else begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        info_valid_q[path] <= {info_valid_q[path][Stages-1:1], info_in[path].valid};
      end
      pipe_valid_q <= {pipe_valid_q[Stages-1:1], issue_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      info_q[path][1] <= info_in[path];
      state_q[path]   <= state_in[path];
      for (int unsigned s = 2; s <= Stages; s++) begin
        info_q[path][s] <= info_q[path][s-1];
      end
    end
    pipe_q[1] <= '0;
    pipe_q[1].op <= issue_op_i;
    for (int unsigned s = 2; s <= Stages; s++) begin
      pipe_q[s] <= pipe_q[s-1];
    end
  end

  // ROUNDS
  // Round r holds its state at stage r + 1 and adds its round key after that
  // register. The key is selected a stage ahead and registered, so the key
  // select does not lengthen the path from one round unit into the next.
  function automatic state_t round_key(key_sel_e key_sel, logic rand_gen, int unsigned index);
    unique case (key_sel)
      KeyNext: return keys_next[index];
      KeyRand: return keys_rand[rand_gen][index];
      default: return keys_current[index];
    endcase
  endfunction

  state_t [NumPaths-1:0][Rounds:1] round_key_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      for (int unsigned r = 1; r <= Rounds; r++) begin
        round_key_q[path][r] <= round_key(info_q[path][r].key_sel, info_q[path][r].rand_gen, r);
      end
    end
  end

  for (genvar path = 0; path < NumPaths; path++) begin : gen_path
    for (genvar r = 1; r <= Rounds; r++) begin : gen_round
      cb_aes_round #(
          .Last(r == Rounds)
      ) u_round (
          .clk_i      (clk_i),
          .state_i    ((r == 1) ? state_q[path] : round_out[path][r-1]),
          .round_key_i(round_key_q[path][r]),
          .state_o    (round_out[path][r])
      );
    end
  end

  // INDEX OUTPUT
  state_t cipher_current;
  state_t cipher_next;
  logic   current_is_block;  // datapath A carried a refill block beside this op

  assign cipher_current = round_out[PathA][Rounds];
  assign cipher_next = round_out[PathB][Rounds];
  assign current_is_block = info_valid_q[PathA][Stages] && info_q[PathA][Stages].random;

  // An op of a refill cycle has its next-key sets only, which key_sel marks.
  // A relocation breaks a tie between its new sets with a spare bit of its next-key block.
  always_comb begin
    c11_o = pipe_q[Stages];
    c11_o.valid = pipe_valid_q[Stages];
    c11_o.key_sel = current_is_block;
    if (pipe_q[Stages].op.kind == OpReloc) begin
      c11_o.op.tie = cipher_next[NumSkews*SetW];
    end
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      c11_o.idx[skew]  = current_is_block ? '0 : (cipher_current[SetW*skew+:SetW] & SetMask);
      c11_o.nidx[skew] = rekey_mode_i ? (cipher_next[SetW*skew+:SetW] & SetMask) : '0;
    end
  end

  // STREAM FIFOS
  logic [NumPaths-1:0] path_push;
  logic push_valid;
  logic [StreamW-1:0] push_stream;
  state_t push_block;
  logic [NumStreams-1:0] pop;
  logic [NumStreams-1:0][FifoDepth-1:0][BlockW-1:0] blocks_q;
  logic [NumStreams-1:0][FifoPtrW-1:0] read_ptr_q;
  logic [NumStreams-1:0][FifoPtrW-1:0] write_ptr_q;
  logic [NumStreams-1:0][WordW-1:0] word_q;
  logic [SysDrawsW-1:0] sys_draws_q;

  // Only blocks of the key in effect are stored
  for (genvar path = 0; path < NumPaths; path++) begin : gen_push
    assign path_push[path] = info_valid_q[path][Stages] && info_q[path][Stages].random &&
        (info_q[path][Stages].rand_gen == rand_gen_q) && !switch_q;
  end

  assign push_valid = |path_push;
  assign push_stream = path_push[PathA] ? info_q[PathA][Stages].stream :
      info_q[PathB][Stages].stream;
  assign push_block = path_push[PathA] ? round_out[PathA][Rounds] : round_out[PathB][Rounds];

  always_comb begin
    pop = '0;
    if (rand_pop_i.part_pop) pop[StreamW'(rand_pop_i.part_pid)] = 1'b1;
    if (rand_pop_i.sys_pop) pop[SysStream] = 1'b1;
  end

  function automatic logic [FifoPtrW-1:0] ptr_next(logic [FifoPtrW-1:0] ptr);
    return (32'(ptr) == FifoDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // At the switch every stream restarts at counter zero and drops what it holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
      carry_q <= '0;
      stored_q <= '0;
      inflight_q <= '0;
      blocks_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      word_q <= '0;
      sys_draws_q <= '0;
    end else if (switch_q) begin
      counter_q <= '0;
      carry_q <= '0;
      stored_q <= '0;
      inflight_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      word_q <= '0;
      sys_draws_q <= '0;
    end else begin
      sys_draws_q <= sys_draws_q + SysDrawsW'(
          (push_valid && push_stream == SysStream[StreamW-1:0]) ? DrawsPerBlock : 0) -
          SysDrawsW'(pop[SysStream]);
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        logic issue_here;
        logic push_here;
        logic pop_block;
        issue_here = rand_issue && (slot_stream == StreamW'(stream));
        push_here  = push_valid && (push_stream == StreamW'(stream));
        pop_block  = pop[stream] && (word_q[stream] == WordW'(DrawsPerBlock - 1));
        // Each counter segment counts a cycle after the one below it wraps,
        // which keeps the 64-bit carry out of one cycle. The stream's slots stay
        // idle while a carry is on its way, so every block gets its own value.
        if (issue_here) begin
          counter_q[stream][CounterLowW-1:0] <= counter_q[stream][CounterLowW-1:0] + 1'b1;
        end
        if (carry_q[stream][0]) begin
          counter_q[stream][CounterHighLsb-1:CounterLowW] <=
              counter_q[stream][CounterHighLsb-1:CounterLowW] + 1'b1;
        end
        if (carry_q[stream][1]) begin
          counter_q[stream][CounterW-1:CounterHighLsb] <=
              counter_q[stream][CounterW-1:CounterHighLsb] + 1'b1;
        end
        carry_q[stream][0] <= issue_here && (&counter_q[stream][CounterLowW-1:0]);
        carry_q[stream][1] <= carry_q[stream][0] &&
            (&counter_q[stream][CounterHighLsb-1:CounterLowW]);
        inflight_q[stream] <= inflight_q[stream] + FifoCountW'(issue_here) - FifoCountW'(push_here);
        stored_q[stream] <= stored_q[stream] + FifoCountW'(push_here) - FifoCountW'(pop_block);
        if (push_here) begin
          blocks_q[stream][write_ptr_q[stream]] <= push_block;
          write_ptr_q[stream] <= ptr_next(write_ptr_q[stream]);
        end
        if (pop[stream]) begin
          word_q[stream] <= word_q[stream] + 1'b1;
          if (pop_block) read_ptr_q[stream] <= ptr_next(read_ptr_q[stream]);
        end
      end
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_head
    assign rand_avail_o[stream] = stored_q[stream] != '0;
    assign rand_head_o[stream]  = blocks_q[stream][read_ptr_q[stream]][RandW*word_q[stream]+:RandW];
  end

  assign sys_draws_o = sys_draws_q;
  assign empty_o = pipe_valid_q == '0;
  assign key_busy_o = current_busy || next_busy;

  // ASSERTIONS
  NoOpWhileKeyBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i |-> !current_busy && !(rekey_mode_i && next_busy));

  RefillCycleLeavesPathA :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rekey_mode_i && refill_slot_i && issue_valid_i |->
        issue_op_i.kind inside {OpWalk, OpReloc, OpInstall, OpMaintLine});

  SlotStreamRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slot_stream) < NumStreams);

  NoRefillBeforeLoad :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !key_loaded_q |-> !rand_issue);

  OnePush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&path_push));

  ActiveScheduleExpanded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_loaded_q && !switch_q |-> !rand_busy[rand_gen_q] && !rand_load[rand_gen_q]);

  // The shadow schedule is never reused while blocks of its last key are in flight
  for (genvar path = 0; path < NumPaths; path++) begin : gen_path_assert
    for (genvar s = 1; s <= Stages; s++) begin : gen_stage_assert
      NoStaleBlockAtSwitch :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        switch_q && info_valid_q[path][s] && info_q[path][s].random |->
            info_q[path][s].rand_gen == rand_gen_q);
    end
  end

  SysDrawCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(sys_draws_q) == DrawsPerBlock * 32'(stored_q[SysStream]) - 32'(word_q[SysStream]));

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_fifo_assert
    PopWhenAvailable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop[stream] |-> rand_avail_o[stream]);

    FifoBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(stored_q[stream]) + 32'(inflight_q[stream]) <= FifoDepth);
  end

endmodule
