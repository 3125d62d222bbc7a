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
rtl/common/cb_ram_sp.sv
rtl/common/cb_fifo.sv
rtl/common/cb_secded_enc.sv
rtl/common/cb_secded_dec.sv
rtl/cb_tag_bank.sv
rtl/cb_tag_wbuf.sv
rtl/cb_tag_sel.sv
rtl/cb_front_buf.sv
rtl/cb_tag_init.sv
rtl/cb_tag_port.sv
rtl/cb_tag_inv.sv
rtl/cb_tag_post.sv
rtl/cb_tag_probe.sv
rtl/cb_tag_decode.sv
rtl/cb_tag_victim.sv
rtl/cb_tag_pick.sv
rtl/cb_tag_evt.sv
rtl/cb_tag.sv
dv/tests/tag/tb_cb_tag_sae.sv
