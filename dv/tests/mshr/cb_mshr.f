rtl/cb_pkg.sv
rtl/common/cb_rst_stage.sv
rtl/common/cb_fifo.sv
rtl/common/cb_rr_arb.sv
rtl/cb_mshr_wb.sv
rtl/common/cb_ram_1r1w.sv
rtl/common/cb_secded_enc.sv
rtl/common/cb_secded_dec.sv
rtl/cb_mshr_buf.sv
rtl/cb_mshr_rsp.sv
rtl/cb_mshr_part.sv
rtl/cb_mshr_entry.sv
rtl/cb_mshr_mem.sv
rtl/cb_mshr_decide.sv
rtl/cb_mshr_k.sv
rtl/cb_mshr_stat.sv
rtl/cb_mshr.sv
+incdir+dv/tests/mshr
dv/tests/mshr/tb_cb_mshr.sv
