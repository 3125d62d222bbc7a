// Two AES-128 pipelines: set indices for every op and counter-mode randomness.
module cb_cipher
  import cb_pkg::*;
  import cb_aes_pkg::state_t;
#(
    parameter cb_cfg_t     Cfg     = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          hold_front_i,
    input  logic                          issue_valid_i,
    input  cb_op_t                        issue_op_i,
    output cb_pipe_t                      c11_o,
    input  logic                          key_load_i,
    input  key_t                          key_i,
    input  logic                          next_load_i,
    input  key_t                          next_key_i,
    input  logic                          rekey_mode_i,
    input  logic                          rand_key_load_i,
    input  key_t                          rand_key_i,
    input  logic         [  NumParts-1:0] stream_en_i,
    input  cb_rand_pop_t                  rand_pop_i,
    output logic         [NumStreams-1:0] rand_avail_o,
    output rand_t        [NumStreams-1:0] rand_head_o,
    input  logic                          rand_slot_i,
    output logic                          empty_o,
    output logic                          key_busy_o
);

  localparam int unsigned Stages = CipherStages;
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
  localparam logic [SetW-1:0] SetMask = SetW'(Cfg.TagSets - 1);

  typedef enum logic [1:0] {
    KeyCurrent = 2'd0,
    KeyNext    = 2'd1,
    KeyRand    = 2'd2
  } key_sel_e;

  typedef struct packed {
    logic               valid;
    logic               random;    // counter block for a stream
    logic [StreamW-1:0] stream;
    logic               rand_gen;
    key_sel_e           key_sel;
    state_t             state;
  } stage_t;

  // KEY SCHEDULES
  state_t [10:0] keys_current;
  state_t [10:0] keys_next;
  state_t [10:0] keys_rand;
  logic current_busy;
  logic next_busy;
  logic rand_busy;

  cb_aes_keyexp u_keys_current (
      .clk_i,
      .rst_ni,
      .load_i      (key_load_i),
      .key_i       (key_i),
      .round_keys_o(keys_current),
      .busy_o      (current_busy)
  );

  cb_aes_keyexp u_keys_next (
      .clk_i,
      .rst_ni,
      .load_i      (next_load_i),
      .key_i       (next_key_i),
      .round_keys_o(keys_next),
      .busy_o      (next_busy)
  );

  cb_aes_keyexp u_keys_rand (
      .clk_i,
      .rst_ni,
      .load_i      (rand_key_load_i),
      .key_i       (rand_key_i),
      .round_keys_o(keys_rand),
      .busy_o      (rand_busy)
  );

  function automatic state_t round_key(key_sel_e key_sel, int unsigned index);
    unique case (key_sel)
      KeyNext: return keys_next[index];
      KeyRand: return keys_rand[index];
      default: return keys_current[index];
    endcase
  endfunction

  // STREAM ROTATION
  logic [NumStreams-1:0] stream_enable;
  logic [StreamW-1:0] rotation_q;
  logic [StreamW-1:0] rotation_next;
  logic [StreamW-1:0] slot_stream;  // chosen a cycle ahead
  logic [StreamW-1:0] slot_next;
  logic slot_has_room;
  logic rand_gen_q;
  logic [NumStreams-1:0][CounterW-1:0] counter_q;
  logic [NumStreams-1:0][1:0] carry_q;  // a counter segment wrapped, the next one counts
  logic [NumStreams-1:0][FifoCountW-1:0] stored_q;
  logic [NumStreams-1:0][FifoCountW-1:0] inflight_q;

  assign stream_enable = {1'b1, stream_en_i};

  // A slot whose stream has no room stays idle, so refill timing never depends on demand
  assign slot_has_room = (32'(stored_q[slot_stream]) + 32'(inflight_q[slot_stream])) < FifoDepth &&
      carry_q[slot_stream] == '0;

  // DATAPATH INPUTS
  stage_t [NumPaths-1:0][Stages:1] stage_q;
  cb_pipe_t [Stages:1] pipe_q;
  logic [NumPaths-1:0] advance;
  logic rand_slot;
  logic rand_issue;
  logic [NumPaths-1:0] rand_issue_path;
  stage_t [NumPaths-1:0] stage_in;
  state_t rand_block;

  assign advance[PathA] = !hold_front_i;
  assign advance[PathB] = rekey_mode_i ? !hold_front_i : 1'b1;

  // Outside a rekey datapath B carries a block every cycle; during one, only
  // the walker's slots leave datapath A free for randomness.
  assign rand_slot = rekey_mode_i ? (rand_slot_i && advance[PathA]) : 1'b1;
  assign rand_issue = rand_slot && slot_has_room && !rand_busy;
  assign rand_issue_path[PathA] = rekey_mode_i && rand_issue;
  assign rand_issue_path[PathB] = !rekey_mode_i && rand_issue;

  // The next slot's stream is the first enabled stream at or after the pointer
  // that the rotation will hold. It is searched a cycle ahead and registered to
  // keep the cluster map and the search off the counters, so a stream joins or
  // leaves the rotation a cycle after its clusters change. The system stream is
  // always enabled and comes last, so the search never has to wrap.
  // Both pointers are searched, because during a rekey the slot follows the
  // front stall, which arrives late in the cycle and only selects.
  logic [StreamW-1:0] rotation_moved;
  logic [StreamW-1:0] slot_kept;
  logic [StreamW-1:0] slot_moved;
  logic               rotation_move;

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
  assign slot_kept = first_enabled(rotation_q, stream_enable);
  assign slot_moved = first_enabled(rotation_moved, stream_enable);
  assign rotation_move = !rand_key_load_i && rand_slot && !rand_busy;
  assign rotation_next = rotation_move ? rotation_moved : rotation_q;
  assign slot_next = rotation_move ? slot_moved : slot_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_stream <= SysStream[StreamW-1:0];
    end else begin
      slot_stream <= slot_next;
    end
  end

  assign rand_block = {
    StreamFieldW'(slot_stream), SliceFieldW'(SliceId), BlockPadW'(0), counter_q[slot_stream]
  };

  function automatic state_t line_block(line_addr_t line);
    return state_t'({{(BlockW - LineAddrW) {1'b0}}, line});
  endfunction

  stage_t rand_stage;

  always_comb begin
    rand_stage = '0;
    rand_stage.valid = 1'b1;
    rand_stage.random = 1'b1;
    rand_stage.stream = slot_stream;
    rand_stage.rand_gen = rand_gen_q;
    rand_stage.key_sel = KeyRand;
    rand_stage.state = rand_block ^ keys_rand[0];
  end

  always_comb begin
    stage_in = '0;

    // Datapath A: the op under the current key, or a walker-slot random block
    if (rand_issue_path[PathA]) begin
      stage_in[PathA] = rand_stage;
    end else if (issue_valid_i) begin
      stage_in[PathA].valid   = 1'b1;
      stage_in[PathA].key_sel = KeyCurrent;
      stage_in[PathA].state   = line_block(issue_op_i.line) ^ keys_current[0];
    end

    // Datapath B: next-key index during a rekey, randomness otherwise
    if (rand_issue_path[PathB]) begin
      stage_in[PathB] = rand_stage;
    end else if (rekey_mode_i && issue_valid_i) begin
      stage_in[PathB].valid   = 1'b1;
      stage_in[PathB].key_sel = KeyNext;
      stage_in[PathB].state   = line_block(issue_op_i.line) ^ keys_next[0];
    end
  end

  // ROUND STAGES
  // Valid bits are reset; payloads are not, because a bubble's payload is never used.
  logic [NumPaths-1:0][Stages:1] stage_valid_q;
  logic [Stages:1] pipe_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      pipe_valid_q  <= '0;
    end else begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        if (advance[path]) begin
          stage_valid_q[path] <= {stage_valid_q[path][Stages-1:1], stage_in[path].valid};
        end
      end
      if (advance[PathA]) pipe_valid_q <= {pipe_valid_q[Stages-1:1], issue_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      if (advance[path]) begin
        stage_q[path][1] <= stage_in[path];
        for (int unsigned s = 2; s <= Stages; s++) begin
          stage_q[path][s] <= stage_q[path][s-1];
          stage_q[path][s].state <= cb_aes_pkg::round(
              stage_q[path][s-1].state, round_key(stage_q[path][s-1].key_sel, s - 1), s == Stages
          );
        end
      end
    end
    if (advance[PathA]) begin
      pipe_q[1] <= '0;
      pipe_q[1].op <= issue_op_i;
      for (int unsigned s = 2; s <= Stages; s++) begin
        pipe_q[s] <= pipe_q[s-1];
      end
    end
  end

  // INDEX OUTPUT
  state_t cipher_current;
  state_t cipher_next;

  assign cipher_current = stage_q[PathA][Stages].state;
  assign cipher_next = stage_q[PathB][Stages].state;

  // A relocation breaks a tie between its new sets with a spare bit of its next-key block
  always_comb begin
    c11_o = pipe_q[Stages];
    c11_o.valid = pipe_valid_q[Stages];
    if (pipe_q[Stages].op.kind == OpReloc) begin
      c11_o.op.tie = cipher_next[NumSkews*SetW];
    end
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      c11_o.idx[skew]  = cipher_current[SetW*skew+:SetW] & SetMask;
      c11_o.nidx[skew] = rekey_mode_i ? (cipher_next[SetW*skew+:SetW] & SetMask) : '0;
    end
  end

  // RANDOM FIFOS
  logic [NumPaths-1:0] path_push;
  logic push_valid;
  logic [StreamW-1:0] push_stream;
  state_t push_block;
  logic [NumStreams-1:0] pop;
  logic [NumStreams-1:0][FifoDepth-1:0][BlockW-1:0] blocks_q;
  logic [NumStreams-1:0][FifoPtrW-1:0] read_ptr_q;
  logic [NumStreams-1:0][FifoPtrW-1:0] write_ptr_q;
  logic [NumStreams-1:0][WordW-1:0] word_q;

  for (genvar path = 0; path < NumPaths; path++) begin : gen_push
    assign path_push[path] = advance[path] && stage_valid_q[path][Stages] &&
        stage_q[path][Stages].random && (stage_q[path][Stages].rand_gen == rand_gen_q) &&
        !rand_key_load_i;
  end

  assign push_valid = |path_push;
  assign push_stream = path_push[PathA] ? stage_q[PathA][Stages].stream :
      stage_q[PathB][Stages].stream;
  assign push_block = path_push[PathA] ? stage_q[PathA][Stages].state :
      stage_q[PathB][Stages].state;

  always_comb begin
    pop = '0;
    if (rand_pop_i.part_pop) pop[StreamW'(rand_pop_i.part_pid)] = 1'b1;
    if (rand_pop_i.sys_pop) pop[SysStream] = 1'b1;
  end

  function automatic logic [FifoPtrW-1:0] ptr_next(logic [FifoPtrW-1:0] ptr);
    return (32'(ptr) == FifoDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotation_q <= '0;
      rand_gen_q <= 1'b0;
      counter_q <= '0;
      carry_q <= '0;
      stored_q <= '0;
      inflight_q <= '0;
      blocks_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      word_q <= '0;
    end else if (rand_key_load_i) begin
      // New key: every stream restarts at counter zero and blocks in flight are dropped
      rand_gen_q <= !rand_gen_q;
      counter_q <= '0;
      carry_q <= '0;
      stored_q <= '0;
      inflight_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      word_q <= '0;
    end else begin
      rotation_q <= rotation_next;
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

  assign empty_o = pipe_valid_q == '0;
  assign key_busy_o = current_busy || next_busy;

  // ASSERTIONS
  NoOpWhileKeyBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i && !hold_front_i |-> !current_busy && !(rekey_mode_i && next_busy));

  OnePush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&path_push));

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_fifo_assert
    PopWhenAvailable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop[stream] |-> rand_avail_o[stream]);

    FifoBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(stored_q[stream]) + 32'(inflight_q[stream]) <= FifoDepth);
  end

endmodule
