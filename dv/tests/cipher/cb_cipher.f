rtl/cb_pkg.sv
rtl/common/cb_rst_stage.sv
rtl/cb_aes_pkg.sv
rtl/cb_aes_keyexp.sv
rtl/cb_aes_round.sv
rtl/cb_cipher_pkg.sv
rtl/cb_cipher_key.sv
rtl/cb_cipher_round_key.sv
rtl/cb_cipher_stream.sv
rtl/cb_cipher_pipe.sv
rtl/cb_cipher.sv
