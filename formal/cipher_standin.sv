// Proof stand-in for cb_cipher: a short keyed index and keyed draws with free refill.
module cb_cipher
  import cb_pkg::*;
#(
    parameter cb_cfg_t     Cfg     = CbCfgFull,
    parameter int unsigned SliceId = 0,
    parameter int unsigned Stages  = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          issue_valid_i,
    input  cb_op_t                        issue_op_i,
    input  logic                          refill_slot_i,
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
    output logic         [  NumParts-1:0] rand_next_avail_o,
    output rand_t        [  NumParts-1:0] rand_next_o,
    output logic         [$clog2(BlockW / RandW * Cfg.RandFifoBlocks + 1)-1:0] sys_draws_o,
    output logic                          key_loaded_o,
    output logic                          rand_switch_o,
    output logic                          empty_o,
    output logic                          key_busy_o
);

  // RESET
  // The units of cb_cipher each hold one reset stage, so the stand-in holds
  // one too and leaves reset with the rest of the slice.
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned CountW = 8;
  localparam int unsigned BusyCycles = 2;

  // KEYS
  key_t key_current_q;
  key_t key_next_q;
  key_t key_rand_q;
  logic [1:0] current_busy_q;
  logic [1:0] next_busy_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      key_current_q  <= '0;
      key_rand_q     <= '0;
      current_busy_q <= 2'(BusyCycles);
      next_busy_q    <= 2'(BusyCycles);
    end else begin
      if (key_load_i) begin
        key_current_q  <= key_i;
        current_busy_q <= 2'(BusyCycles);
      end else if (current_busy_q != '0) begin
        current_busy_q <= current_busy_q - 1'b1;
      end
      if (next_load_i) begin
        next_busy_q <= 2'(BusyCycles);
      end else if (next_busy_q != '0) begin
        next_busy_q <= next_busy_q - 1'b1;
      end
      if (rand_key_load_i) key_rand_q <= rand_key_i;
    end
  end

  // The next key has no reset, so that a proof may start inside a rekey
  always_ff @(posedge clk_i) begin
    if (next_load_i) key_next_q <= next_key_i;
  end

  assign key_busy_o = key_load_i || next_load_i || current_busy_q != '0 || next_busy_q != '0;

  function automatic set_t fold_index(key_t key, line_addr_t line, int unsigned skew);
    return proof_pkg::fold_index(key, line, skew, Cfg.TagSets);
  endfunction

  // FRONT PIPELINE
  cb_pipe_t [Stages:1] pipe_q;
  logic     [Stages:1] pipe_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q[1] <= issue_valid_i;
      for (int unsigned stage = 2; stage <= Stages; stage++) begin
        pipe_valid_q[stage] <= pipe_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q[1] <= '0;
    pipe_q[1].op <= issue_op_i;
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      pipe_q[1].idx[skew] <= fold_index(key_current_q, issue_op_i.line, skew);
      pipe_q[1].nidx[skew] <= rekey_mode_i ? fold_index(key_next_q, issue_op_i.line, skew) : '0;
    end
    for (int unsigned stage = 2; stage <= Stages; stage++) begin
      pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  always_comb begin
    c11_o = pipe_q[Stages];
    c11_o.valid = pipe_valid_q[Stages];
    if (pipe_q[Stages].op.kind == OpReloc) begin
      c11_o.op.tie = ^pipe_q[Stages].nidx ^ key_next_q[KeyW-1];
    end
  end

  assign empty_o = pipe_valid_q == '0;

  // RANDOM STREAMS
  // Draw n of a stream is word n mod 4 of the random key, mixed with the stream
  // number. Refill is free in each copy, because the real refill order is fixed
  // by the rotation and never by demand.
  // The refill choice comes from the enclosing slice_copy by an upward name.
  // The proof front end reads an undriven variable as a constant x, and folds
  // it out of the refill condition, so a free variable here never refills.
  logic [NumStreams-1:0] refill;

  assign refill = slice_copy.refill_i;
  logic [NumStreams-1:0] pop;
  logic [NumStreams-1:0] stored_q;
  logic [NumStreams-1:0][CountW-1:0] count_q;

  always_comb begin
    pop = '0;
    if (rand_pop_i.part_pop) pop[StreamW'(rand_pop_i.part_pid)] = 1'b1;
    if (rand_pop_i.sys_pop) pop[SysStream] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
      count_q  <= '0;
    end else if (rand_key_load_i) begin
      stored_q <= '0;
      count_q  <= '0;
    end else begin
      // A partition's pop comes a cycle after K took its draw, so a refill in
      // that cycle is kept, as it was when the pop came at K.
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        logic refill_here;
        refill_here = refill[stream] && (stream == SysStream || stream_en_i[stream]);
        if (refill_here && (stream != SysStream || !pop[stream])) begin
          stored_q[stream] <= 1'b1;
        end else if (pop[stream]) begin
          stored_q[stream] <= 1'b0;
        end
        if (pop[stream]) count_q[stream] <= count_q[stream] + 1'b1;
      end
    end
  end

  // RANDOM KEY SWITCH
  // The stand-in drops its draws in the cycle of the key write, so the switch
  // pulse follows in the next cycle.
  logic switched_q;
  logic key_loaded_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      switched_q   <= 1'b0;
      key_loaded_q <= 1'b0;
    end else begin
      switched_q <= rand_key_load_i;
      if (rand_key_load_i) key_loaded_q <= 1'b1;
    end
  end

  assign rand_switch_o = switched_q;
  assign key_loaded_o  = key_loaded_q;
  assign sys_draws_o   = $bits(sys_draws_o)'(stored_q[SysStream]);

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_head
    assign rand_avail_o[stream] = stored_q[stream];
    assign rand_head_o[stream] = key_rand_q[RandW*count_q[stream][1:0]+:RandW] ^
        RandW'(stream * 32'h9e37_79b9);
  end

  // A stream holds one draw, so the draw after the head is never there
  for (genvar stream = 0; stream < NumParts; stream++) begin : g_next
    logic [1:0] next_word;

    assign next_word = count_q[stream][1:0] + 1'b1;
    assign rand_next_avail_o[stream] = 1'b0;
    assign rand_next_o[stream] = key_rand_q[RandW*next_word+:RandW] ^
        RandW'(stream * 32'h9e37_79b9);
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = refill_slot_i ^ SliceId[0];
  // verilator lint_on UNUSEDSIGNAL

endmodule
