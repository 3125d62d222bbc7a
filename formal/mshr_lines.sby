[tasks]
bmc
cover

[options]
vcd_sim on
mode bmc
bmc: depth 21
cover: depth 20
cover: expect fail

[engines]
abc bmc3

[script]
bmc: read_slang --allow-use-before-declare cb_pkg.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_secded_enc.sv cb_secded_dec.sv cb_mshr_buf.sv cb_mshr_part.sv cb_mshr_rsp.sv cb_mshr_wb.sv cb_mshr_entry.sv cb_mshr_mem.sv cb_mshr_decide.sv cb_mshr_k.sv cb_mshr_stat.sv cb_mshr.sv unit_reset.sv reach_goals.sv mshr_lines_check.sv mshr_lines.sv --top mshr_lines
cover: read_slang --allow-use-before-declare cb_pkg.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_secded_enc.sv cb_secded_dec.sv cb_mshr_buf.sv cb_mshr_part.sv cb_mshr_rsp.sv cb_mshr_wb.sv cb_mshr_entry.sv cb_mshr_mem.sv cb_mshr_decide.sv cb_mshr_k.sv cb_mshr_stat.sv cb_mshr.sv unit_reset.sv reach_goals.sv mshr_lines_check.sv mshr_lines.sv --top mshr_lines -G Reach=5
prep -top mshr_lines
async2sync
cover: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d

[files]
rtl/cb_pkg.sv
rtl/cb_rst_stage.sv
rtl/cb_fifo.sv
rtl/cb_rr_arb.sv
rtl/cb_ram_1r1w.sv
rtl/cb_secded_enc.sv
rtl/cb_secded_dec.sv
rtl/cb_mshr_buf.sv
rtl/cb_mshr_part.sv
rtl/cb_mshr_rsp.sv
rtl/cb_mshr_wb.sv
rtl/cb_mshr_entry.sv
rtl/cb_mshr_mem.sv
rtl/cb_mshr_decide.sv
rtl/cb_mshr_k.sv
rtl/cb_mshr_stat.sv
rtl/cb_mshr.sv
harness/unit_reset.sv
harness/reach_goals.sv
harness/mshr_lines_check.sv
harness/mshr_lines.sv
