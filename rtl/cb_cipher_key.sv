// Random key switch of cb_cipher: shadow schedule, generation and loaded flag.
module cb_cipher_key
  import cb_aes_pkg::state_t;
  import cb_cipher_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rand_key_load_i,
    input  logic   [NumGens-1:0] rand_busy_i,
    input  state_t [NumGens-1:0] rand_first_key_i,  // round key 0 of each generation
    output logic   [NumGens-1:0] rand_load_o,
    output state_t               rand_key_o,        // round key 0 of the key in effect
    output logic                 rand_gen_o,
    output logic                 switch_o,
    output logic                 key_loaded_o,
    output logic                 rand_switch_o,
    input  logic                 current_busy_i,
    input  logic                 next_busy_i,
    output logic                 key_busy_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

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
    rand_load_o = '0;
    rand_load_o[shadow_gen] = rand_key_load_i;
  end

  // A write in the cycle the expansion ends restarts it, so the last write wins
  assign switch_d = shadow_pending_q && !rand_busy_i[shadow_gen] && !rand_key_load_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  // OUTPUTS
  assign rand_key_o = rand_first_key_i[rand_gen_q];
  assign rand_gen_o = rand_gen_q;
  assign switch_o = switch_q;
  assign key_loaded_o = key_loaded_q;
  assign rand_switch_o = switched_q;
  assign key_busy_o = current_busy_i || next_busy_i;

  // ASSERTIONS
  ActiveScheduleExpanded :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    key_loaded_q && !switch_q |-> !rand_busy_i[rand_gen_q] && !rand_load_o[rand_gen_q]);

endmodule
