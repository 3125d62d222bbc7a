// Round-key registers of one round of both cipher datapaths.
module cb_cipher_round_key
  import cb_aes_pkg::state_t;
  import cb_cipher_pkg::*;
(
    input  logic                          clk_i,
    input  state_t                        current_key_i,
    input  state_t                        next_key_i,
    input  state_t         [ NumGens-1:0] rand_keys_i,
    input  round_key_sel_t [NumPaths-1:0] select_i,
    output state_t         [NumPaths-1:0] round_key_o
);

  // The key is selected a stage ahead of its round and registered, so the
  // select does not lengthen the path from one round unit into the next.
  // The key is payload beside a valid bit that the cipher resets.
  state_t [NumPaths-1:0] round_key_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      unique case (select_i[path].key_sel)
        KeyNext: round_key_q[path] <= next_key_i;
        KeyRand: round_key_q[path] <= rand_keys_i[select_i[path].rand_gen];
        default: round_key_q[path] <= current_key_i;
      endcase
    end
  end

  assign round_key_o = round_key_q;

endmodule
