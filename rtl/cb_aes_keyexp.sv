// AES-128 key schedule, one round key per cycle, held in registers.
module cb_aes_keyexp (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      load_i,
    input  cb_aes_pkg::state_t        key_i,
    output cb_aes_pkg::state_t [10:0] round_keys_o,
    output logic                      busy_o
);
  import cb_aes_pkg::*;

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned StepW = 4;
  localparam logic [StepW-1:0] LastStep = 4'd10;

  state_t [10:0] round_keys_q;
  logic [StepW-1:0] step_q;  // next round key to compute, 0 when idle
  logic [7:0] rcon;

  always_comb begin
    rcon = 8'h01;
    for (int unsigned i = 1; i <= 10; i++) begin
      if (step_q == StepW'(i)) rcon = RoundConst[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      // The zero key is expanded in the cycles after reset
      round_keys_q <= '0;
      step_q <= 4'd1;
    end else if (load_i) begin
      round_keys_q[0] <= key_i;
      step_q <= 4'd1;
    end else if (step_q != '0) begin
      round_keys_q[step_q] <= next_round_key(round_keys_q[step_q-1], rcon);
      step_q <= (step_q == LastStep) ? '0 : step_q + 4'd1;
    end
  end

  assign round_keys_o = round_keys_q;
  assign busy_o = load_i || (step_q != '0);

  // ASSERTIONS
  StepRange :
  assert property (@(posedge clk_i) disable iff (!rst_n) step_q <= LastStep);

endmodule
