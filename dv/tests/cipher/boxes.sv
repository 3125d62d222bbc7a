// Empty AES units, so that the proof takes their outputs as free inputs.
(* blackbox *)
module cb_aes_round #(
    parameter bit Last = 1'b0
) (
    input  logic               clk_i,
    input  cb_aes_pkg::state_t state_i,
    input  cb_aes_pkg::state_t round_key_i,
    output cb_aes_pkg::state_t state_o
);
endmodule

(* blackbox *)
module cb_aes_keyexp (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      load_i,
    input  cb_aes_pkg::state_t        key_i,
    output cb_aes_pkg::state_t [10:0] round_keys_o,
    output logic                      busy_o
);
endmodule
