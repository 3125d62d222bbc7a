// Counter-mode streams of cb_cipher: refill rotation, counters and block FIFOs.
module cb_cipher_stream
  import cb_pkg::*;
  import cb_aes_pkg::state_t;
  import cb_cipher_pkg::*;
#(
    parameter cb_cfg_t     Cfg     = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic         [                                       NumParts-1:0] stream_en_i,
    input  logic                                                               rekey_mode_i,
    input  logic                                                               refill_slot_i,
    input  logic                                                               key_loaded_i,
    input  logic                                                               switch_i,
    input  logic                                                               rand_gen_i,
    output logic                                                               rand_issue_o,
    output stream_t                                                            rand_stream_o,
    output state_t                                                             rand_block_o,
    input  rand_out_t    [                                       NumPaths-1:0] rand_out_i,
    input  state_t       [                                       NumPaths-1:0] cipher_i,
    input  cb_rand_pop_t                                                       rand_pop_i,
    output logic         [                                     NumStreams-1:0] rand_avail_o,
    output rand_t        [                                     NumStreams-1:0] rand_head_o,
    output logic         [                                       NumParts-1:0] rand_next_avail_o,
    output rand_t        [                                       NumParts-1:0] rand_next_o,
    output logic         [$clog2(BlockW / RandW * Cfg.RandFifoBlocks + 1)-1:0] sys_draws_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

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

  // STREAM ROTATION
  logic [NumStreams-1:0] stream_enable;
  stream_t rotation_q;
  stream_t rotation_next;
  stream_t slot_stream;  // chosen a cycle ahead
  stream_t slot_next;
  logic slot_has_room;
  logic refill_cycle;
  logic rotation_move;
  logic rand_issue;
  logic [NumStreams-1:0][CounterW-1:0] counter_q;
  logic [NumStreams-1:0][1:0] carry_q;  // a counter segment wrapped, the next one counts
  logic [NumStreams-1:0][FifoCountW-1:0] stored_q;
  logic [NumStreams-1:0][FifoCountW-1:0] inflight_q;
  logic [NumStreams-1:0] late_free;  // a partition pop takes the last draw of a block

  assign stream_enable = {1'b1, stream_en_i};

  // Outside a rekey datapath B refills in every cycle. During one, datapath A
  // refills in the crossbar's refill cycles. Neither depends on issue or stalls.
  assign refill_cycle = rekey_mode_i ? refill_slot_i : 1'b1;
  assign rotation_move = key_loaded_i && !switch_i && refill_cycle;

  // A slot whose stream has no room stays idle, so refill times never depend on demand.
  // The pop of an allocating miss arrives a cycle after K took its draw, so a
  // block that it empties counts as free in that cycle, as it would at K.
  assign slot_has_room = (32'(stored_q[slot_stream]) + 32'(inflight_q[slot_stream]) -
      32'(late_free[slot_stream])) < FifoDepth && carry_q[slot_stream] == '0;
  assign rand_issue = rotation_move && slot_has_room;

  // The next slot's stream is the first enabled stream at or after the pointer
  // that the rotation will hold, searched a cycle ahead and registered, so a
  // stream joins or leaves the rotation a cycle after its clusters change. The
  // system stream is always enabled and comes last, so the search never wraps.
  stream_t rotation_moved;
  stream_t slot_kept;
  stream_t slot_moved;

  function automatic stream_t first_enabled(stream_t from, logic [NumStreams-1:0] enable);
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
  assign slot_kept = first_enabled(switch_i ? '0 : rotation_q, stream_enable);
  assign slot_moved = first_enabled(rotation_moved, stream_enable);
  assign rotation_next = switch_i ? '0 : (rotation_move ? rotation_moved : rotation_q);
  assign slot_next = rotation_move ? slot_moved : slot_kept;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rotation_q  <= '0;
      slot_stream <= '0;
    end else begin
      rotation_q  <= rotation_next;
      slot_stream <= slot_next;
    end
  end

  // COUNTER BLOCK
  assign rand_issue_o = rand_issue;
  assign rand_stream_o = slot_stream;
  assign rand_block_o = {
    StreamFieldW'(slot_stream), SliceFieldW'(SliceId), BlockPadW'(0), counter_q[slot_stream]
  };

  // STREAM FIFOS
  logic [NumPaths-1:0] path_push;
  logic push_valid;
  stream_t push_stream;
  state_t push_block;
  logic [NumStreams-1:0] pop;
  logic [NumStreams-1:0][FifoDepth-1:0][BlockW-1:0] blocks_q;
  logic [NumStreams-1:0][FifoPtrW-1:0] read_ptr_q;
  logic [NumStreams-1:0][FifoPtrW-1:0] write_ptr_q;
  logic [NumStreams-1:0][WordW-1:0] word_q;
  logic [SysDrawsW-1:0] sys_draws_q;

  // Only blocks of the key in effect are stored
  for (genvar path = 0; path < NumPaths; path++) begin : gen_push
    assign path_push[path] = rand_out_i[path].valid && (rand_out_i[path].rand_gen == rand_gen_i) &&
        !switch_i;
  end

  assign push_valid  = |path_push;
  assign push_stream = path_push[PathA] ? rand_out_i[PathA].stream : rand_out_i[PathB].stream;
  assign push_block  = path_push[PathA] ? cipher_i[PathA] : cipher_i[PathB];

  always_comb begin
    pop = '0;
    if (rand_pop_i.part_pop) pop[StreamW'(rand_pop_i.part_pid)] = 1'b1;
    if (rand_pop_i.sys_pop) pop[SysStream] = 1'b1;
  end

  function automatic logic [FifoPtrW-1:0] ptr_next(logic [FifoPtrW-1:0] ptr);
    return (32'(ptr) == FifoDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    late_free = '0;
    for (int unsigned stream = 0; stream < NumParts; stream++) begin
      late_free[stream] = rand_pop_i.part_pop && rand_pop_i.part_pid == pid_t'(stream) &&
          word_q[stream] == WordW'(DrawsPerBlock - 1);
    end
  end

  // At the switch every stream restarts at counter zero and drops what it holds
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
      carry_q <= '0;
      stored_q <= '0;
      inflight_q <= '0;
      blocks_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      word_q <= '0;
      sys_draws_q <= '0;
    end else if (switch_i) begin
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

  // The draw after the head, which K takes while the head's pop is on its way
  for (genvar stream = 0; stream < NumParts; stream++) begin : gen_next
    logic last_word;
    logic [FifoPtrW-1:0] next_ptr;
    logic [WordW-1:0] next_word;

    assign last_word = word_q[stream] == WordW'(DrawsPerBlock - 1);
    assign next_ptr = last_word ? ptr_next(read_ptr_q[stream]) : read_ptr_q[stream];
    assign next_word = word_q[stream] + 1'b1;
    assign rand_next_avail_o[stream] = last_word ? 32'(stored_q[stream]) >= 2 : stored_q[stream] != '0;
    assign rand_next_o[stream] = blocks_q[stream][next_ptr][RandW*next_word+:RandW];
  end

  assign sys_draws_o = sys_draws_q;

  // ASSERTIONS
  SlotStreamRange :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(slot_stream) < NumStreams);

  NoRefillBeforeLoad :
  assert property (@(posedge clk_i) disable iff (!rst_n) !key_loaded_i |-> !rand_issue);

  OnePush :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(&path_push));

  SysDrawCount :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    32'(sys_draws_q) == DrawsPerBlock * 32'(stored_q[SysStream]) - 32'(word_q[SysStream]));

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_fifo_assert
    PopWhenAvailable :
    assert property (@(posedge clk_i) disable iff (!rst_n) pop[stream] |-> rand_avail_o[stream]);

    FifoBound :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      32'(stored_q[stream]) + 32'(inflight_q[stream]) <= FifoDepth);
  end

  // The pop is read from the word pointer, because a testbench that drives
  // the pop input from the clock edge would show the assertion the next pop.
  for (genvar stream = 0; stream < NumParts; stream++) begin : gen_next_assert
    NextBecomesHead :
    assert property (@(posedge clk_i) disable iff (!rst_n) !$stable(
        word_q[stream]
    ) && $past(
        rand_next_avail_o[stream] && !switch_i
    ) |-> rand_avail_o[stream] && rand_head_o[stream] == $past(
        rand_next_o[stream]
    ));
  end

endmodule
