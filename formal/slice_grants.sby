[options]
mode prove
timeout 1100

[engines]
abc pdr

[script]
read_slang cb_pkg.sv cb_secded_enc.sv cb_secded_dec.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_slice.sv slice_grant_check.sv slice_grants.sv --top slice_grants
prep -top slice_grants
async2sync

[files]
rtl/cb_pkg.sv
rtl/cb_secded_enc.sv
rtl/cb_secded_dec.sv
rtl/cb_fifo.sv
rtl/cb_rr_arb.sv
rtl/cb_ram_1r1w.sv
rtl/cb_part_queue.sv
rtl/cb_issue_arb.sv
rtl/cb_xbar_wbuf.sv
rtl/cb_xbar_slice.sv
harness/slice_grant_check.sv
harness/slice_grants.sv
