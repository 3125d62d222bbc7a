// Two free-running AES-128 datapaths: set indices for every op and counter-mode randomness.
module cb_cipher
  import cb_pkg::*;
  import cb_aes_pkg::state_t;
  import cb_cipher_pkg::*;
#(
    parameter cb_cfg_t     Cfg     = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic                                                               issue_valid_i,
    input  cb_op_t                                                             issue_op_i,
    input  logic                                                               refill_slot_i,
    output cb_pipe_t                                                           c11_o,
    input  logic                                                               key_load_i,
    input  key_t                                                               key_i,
    input  logic                                                               next_load_i,
    input  key_t                                                               next_key_i,
    input  logic                                                               rekey_mode_i,
    input  logic                                                               rand_key_load_i,
    input  key_t                                                               rand_key_i,
    input  logic         [                                       NumParts-1:0] stream_en_i,
    input  cb_rand_pop_t                                                       rand_pop_i,
    output logic         [                                     NumStreams-1:0] rand_avail_o,
    output rand_t        [                                     NumStreams-1:0] rand_head_o,
    output logic         [                                       NumParts-1:0] rand_next_avail_o,
    output rand_t        [                                       NumParts-1:0] rand_next_o,
    output logic         [$clog2(BlockW / RandW * Cfg.RandFifoBlocks + 1)-1:0] sys_draws_o,
    output logic                                                               key_loaded_o,
    output logic                                                               rand_switch_o,
    output logic                                                               empty_o,
    output logic                                                               key_busy_o
);

  // KEY SCHEDULES
  state_t [Rounds:0] keys_current;
  state_t [Rounds:0] keys_next;
  state_t [NumGens-1:0][Rounds:0] keys_rand;  // one schedule per key generation
  logic current_busy;
  logic next_busy;
  logic [NumGens-1:0] rand_busy;
  logic [NumGens-1:0] rand_load;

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

  for (genvar gen = 0; gen < NumGens; gen++) begin : gen_rand_keys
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
  state_t [NumGens-1:0] rand_first_key;
  state_t rand_key_active;
  logic rand_gen;
  logic switch_now;
  logic key_loaded;

  for (genvar gen = 0; gen < NumGens; gen++) begin : gen_rand_first
    assign rand_first_key[gen] = keys_rand[gen][0];
  end

  cb_cipher_key u_key (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rand_key_load_i (rand_key_load_i),
      .rand_busy_i     (rand_busy),
      .rand_first_key_i(rand_first_key),
      .rand_load_o     (rand_load),
      .rand_key_o      (rand_key_active),
      .rand_gen_o      (rand_gen),
      .switch_o        (switch_now),
      .key_loaded_o    (key_loaded),
      .rand_switch_o   (rand_switch_o),
      .current_busy_i  (current_busy),
      .next_busy_i     (next_busy),
      .key_busy_o      (key_busy_o)
  );

  assign key_loaded_o = key_loaded;

  // STREAMS
  logic rand_issue;
  stream_t rand_stream;
  state_t rand_block;
  rand_out_t [NumPaths-1:0] rand_out;
  state_t [NumPaths-1:0] cipher_out;

  cb_cipher_stream #(
      .Cfg    (Cfg),
      .SliceId(SliceId)
  ) u_stream (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stream_en_i      (stream_en_i),
      .rekey_mode_i     (rekey_mode_i),
      .refill_slot_i    (refill_slot_i),
      .key_loaded_i     (key_loaded),
      .switch_i         (switch_now),
      .rand_gen_i       (rand_gen),
      .rand_issue_o     (rand_issue),
      .rand_stream_o    (rand_stream),
      .rand_block_o     (rand_block),
      .rand_out_i       (rand_out),
      .cipher_i         (cipher_out),
      .rand_pop_i       (rand_pop_i),
      .rand_avail_o     (rand_avail_o),
      .rand_head_o      (rand_head_o),
      .rand_next_avail_o(rand_next_avail_o),
      .rand_next_o      (rand_next_o),
      .sys_draws_o      (sys_draws_o)
  );

  // DATAPATH INPUTS AND OP PIPE
  state_t [NumPaths-1:0] state_first;
  round_key_sel_t [NumPaths-1:0][Rounds:1] round_key_sel;

  cb_cipher_pipe #(
      .Cfg(Cfg)
  ) u_pipe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_valid_i  (issue_valid_i),
      .issue_op_i     (issue_op_i),
      .rekey_mode_i   (rekey_mode_i),
      .rand_issue_i   (rand_issue),
      .rand_stream_i  (rand_stream),
      .rand_block_i   (rand_block),
      .rand_gen_i     (rand_gen),
      .switch_i       (switch_now),
      .current_key_i  (keys_current[0]),
      .next_key_i     (keys_next[0]),
      .rand_key_i     (rand_key_active),
      .state_o        (state_first),
      .round_key_sel_o(round_key_sel),
      .cipher_i       (cipher_out),
      .rand_out_o     (rand_out),
      .c11_o          (c11_o),
      .empty_o        (empty_o)
  );

  // ROUNDS
  // Round r holds its state at stage r + 1 and adds its round key after that register.
  state_t [NumPaths-1:0][Rounds:1] round_key;
  state_t [NumPaths-1:0][Rounds:1] round_out;

  for (genvar r = 1; r <= Rounds; r++) begin : gen_round_key
    state_t [NumGens-1:0] rand_keys;
    round_key_sel_t [NumPaths-1:0] select;
    state_t [NumPaths-1:0] key_out;

    for (genvar gen = 0; gen < NumGens; gen++) begin : gen_rand
      assign rand_keys[gen] = keys_rand[gen][r];
    end

    for (genvar path = 0; path < NumPaths; path++) begin : gen_path
      assign select[path] = round_key_sel[path][r];
      assign round_key[path][r] = key_out[path];
    end

    cb_cipher_round_key u_round_key (
        .clk_i        (clk_i),
        .current_key_i(keys_current[r]),
        .next_key_i   (keys_next[r]),
        .rand_keys_i  (rand_keys),
        .select_i     (select),
        .round_key_o  (key_out)
    );
  end

  for (genvar path = 0; path < NumPaths; path++) begin : gen_path
    for (genvar r = 1; r <= Rounds; r++) begin : gen_round
      cb_aes_round #(
          .Last(r == Rounds)
      ) u_round (
          .clk_i      (clk_i),
          .state_i    ((r == 1) ? state_first[path] : round_out[path][r-1]),
          .round_key_i(round_key[path][r]),
          .state_o    (round_out[path][r])
      );
    end

    assign cipher_out[path] = round_out[path][Rounds];
  end

  // ASSERTIONS
  NoOpWhileKeyBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i |-> !current_busy && !(rekey_mode_i && next_busy));

  RefillCycleLeavesPathA :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rekey_mode_i && refill_slot_i && issue_valid_i |->
        issue_op_i.kind inside {OpWalk, OpReloc, OpInstall, OpMaintLine});

endmodule
