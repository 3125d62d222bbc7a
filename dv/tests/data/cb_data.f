rtl/cb_pkg.sv
rtl/common/cb_rst_stage.sv
rtl/common/cb_ram_sp.sv
rtl/common/cb_secded_enc.sv
rtl/common/cb_secded_dec.sv
rtl/cb_data_pkg.sv
rtl/cb_data_bank.sv
rtl/cb_data_free.sv
rtl/cb_data_resv.sv
rtl/cb_data_track.sv
rtl/cb_data_merge.sv
rtl/cb_data_check.sv
rtl/cb_data_stage.sv
rtl/cb_data_access.sv
rtl/cb_data_read.sv
rtl/cb_data_release.sv
rtl/cb_data_inval.sv
rtl/cb_data_resp.sv
rtl/cb_data.sv
+incdir+dv/tests/data
dv/tests/data/tb_cb_data.sv
