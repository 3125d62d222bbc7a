// One AES-128 round, registered after SubBytes and ShiftRows.
module cb_aes_round #(
    parameter bit Last = 1'b0  // the last round has no MixColumns
) (
    input  logic               clk_i,
    input  cb_aes_pkg::state_t state_i,
    input  cb_aes_pkg::state_t round_key_i,
    output cb_aes_pkg::state_t state_o
);
  import cb_aes_pkg::*;

  // The register sits after the S-boxes rather than after the key, so a path
  // between two round units is about half a round on each side of the border.
  // The state is payload and the cipher resets the valid bit beside it.
  state_t shifted_q;

  always_ff @(posedge clk_i) begin
    shifted_q <= sub_shift(state_i);
  end

  if (Last) begin : gen_last
    assign state_o = shifted_q ^ round_key_i;
  end else begin : gen_full
    assign state_o = mix_columns(shifted_q) ^ round_key_i;
  end

endmodule
