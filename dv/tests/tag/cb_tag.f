rtl/cb_pkg.sv
rtl/common/cb_rst_stage.sv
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
dv/tests/tag/tb_cb_tag.sv
