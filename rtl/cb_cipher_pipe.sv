// Datapath inputs, stage information and op pipe of cb_cipher, and its C11 output.
module cb_cipher_pipe
  import cb_pkg::*;
  import cb_aes_pkg::state_t;
  import cb_cipher_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input logic clk_i,
    input logic rst_ni,
    input logic issue_valid_i,
    input cb_op_t issue_op_i,
    input logic rekey_mode_i,
    input logic rand_issue_i,
    input stream_t rand_stream_i,
    input state_t rand_block_i,
    input logic rand_gen_i,
    input logic switch_i,
    input state_t current_key_i,  // round key 0 of each schedule
    input state_t next_key_i,
    input state_t rand_key_i,
    output state_t [NumPaths-1:0] state_o,  // C1, after the first key addition
    output round_key_sel_t [NumPaths-1:0][Rounds:1] round_key_sel_o,
    // verilator lint_off UNUSEDSIGNAL
    // Datapath A's set fields and datapath B's set fields and tie bit are read.
    input state_t [NumPaths-1:0] cipher_i,
    // verilator lint_on UNUSEDSIGNAL
    output rand_out_t [NumPaths-1:0] rand_out_o,
    output cb_pipe_t c11_o,
    output logic empty_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Stages = CipherStages;
  localparam logic [SetW-1:0] SetMask = SetW'(Cfg.TagSets - 1);

  // What travels beside the state of each datapath stage
  typedef struct packed {
    logic     valid;
    logic     random;    // counter block for a stream
    stream_t  stream;
    logic     rand_gen;  // key generation of a counter block
    key_sel_e key_sel;
  } stage_info_t;

  // DATAPATH INPUTS
  stage_info_t [NumPaths-1:0][Stages:1] info_q;
  state_t [NumPaths-1:0] state_q;
  cb_pipe_t [Stages:1] pipe_q;
  logic [Stages:1] pipe_valid_q;
  logic [NumPaths-1:0] rand_issue_path;
  stage_info_t [NumPaths-1:0] info_in;
  state_t [NumPaths-1:0] state_in;
  stage_info_t rand_info;

  assign rand_issue_path[PathA] = rekey_mode_i && rand_issue_i;
  assign rand_issue_path[PathB] = !rekey_mode_i && rand_issue_i;

  assign rand_info = '{
          valid: 1'b1,
          random: 1'b1,
          stream: rand_stream_i,
          rand_gen: rand_gen_i,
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
      state_in[PathA] = rand_block_i ^ rand_key_i;
    end else if (issue_valid_i) begin
      info_in[PathA].valid   = 1'b1;
      info_in[PathA].key_sel = KeyCurrent;
      state_in[PathA]        = line_block(issue_op_i.line) ^ current_key_i;
    end

    // Datapath B: the next-key index during a rekey, refill blocks otherwise
    if (rand_issue_path[PathB]) begin
      info_in[PathB]  = rand_info;
      state_in[PathB] = rand_block_i ^ rand_key_i;
    end else if (rekey_mode_i && issue_valid_i) begin
      info_in[PathB].valid   = 1'b1;
      info_in[PathB].key_sel = KeyNext;
      state_in[PathB]        = line_block(issue_op_i.line) ^ next_key_i;
    end
  end

  // STAGE INFO AND OP PIPE
  // Valid bits are reset, payloads are not, because a bubble's payload is never used.
  logic [NumPaths-1:0][Stages:1] info_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  assign state_o = state_q;

  // ROUND KEY SELECTS
  // Round r holds its state at stage r + 1, and its key is registered from stage r.
  for (genvar path = 0; path < NumPaths; path++) begin : gen_path
    for (genvar r = 1; r <= Rounds; r++) begin : gen_round
      assign round_key_sel_o[path][r] = '{
              key_sel: info_q[path][r].key_sel,
              rand_gen: info_q[path][r].rand_gen
          };
    end

    assign rand_out_o[path] = '{
            valid: info_valid_q[path][Stages] && info_q[path][Stages].random,
            stream: info_q[path][Stages].stream,
            rand_gen: info_q[path][Stages].rand_gen
        };
  end

  // INDEX OUTPUT
  state_t cipher_current;
  state_t cipher_next;
  logic   current_is_block;  // datapath A carried a refill block beside this op

  assign cipher_current = cipher_i[PathA];
  assign cipher_next = cipher_i[PathB];
  assign current_is_block = rand_out_o[PathA].valid;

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

  assign empty_o = pipe_valid_q == '0;

  // ASSERTIONS
  // The shadow schedule is never reused while blocks of its last key are in flight
  for (genvar path = 0; path < NumPaths; path++) begin : gen_path_assert
    for (genvar s = 1; s <= Stages; s++) begin : gen_stage_assert
      NoStaleBlockAtSwitch :
      assert property (@(posedge clk_i) disable iff (!rst_n)
        switch_i && info_valid_q[path][s] && info_q[path][s].random |->
            info_q[path][s].rand_gen == rand_gen_i);
    end
  end

endmodule
