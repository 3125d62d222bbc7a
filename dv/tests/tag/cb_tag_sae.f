rtl/cb_pkg.sv
rtl/cb_aes_pkg.sv
rtl/cb_aes_keyexp.sv
rtl/cb_cipher.sv
rtl/common/cb_ram_sp.sv
rtl/common/cb_fifo.sv
rtl/common/cb_secded_enc.sv
rtl/common/cb_secded_dec.sv
rtl/cb_tag_bank.sv
rtl/cb_tag_wbuf.sv
rtl/cb_tag_sel.sv
rtl/cb_tag.sv
dv/tests/tag/tb_cb_tag_sae.sv
