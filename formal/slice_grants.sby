[tasks]
parts16
parts4
cover
cover14
credits14

[options]
vcd_sim on
parts16: mode prove
parts4: mode prove
credits14: mode prove
cover: mode bmc
cover: depth 12
cover: expect fail
cover14: mode bmc
cover14: depth 12
cover14: expect fail

[engines]
parts16: abc pdr
parts4: abc pdr
credits14: abc pdr
cover: abc bmc3
cover14: abc bmc3

[script]
parts16: read_slang cb_pkg.sv cb_secded_enc.sv cb_secded_dec.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_fifo.sv cb_xbar_ingress.sv cb_xbar_wdata.sv cb_xbar_issue.sv cb_xbar_slice.sv unit_reset.sv reach_goals.sv slice_grant_check.sv slice_grants.sv --top slice_grants
parts4: read_slang cb_pkg_parts4.sv cb_secded_enc.sv cb_secded_dec.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_fifo.sv cb_xbar_ingress.sv cb_xbar_wdata.sv cb_xbar_issue.sv cb_xbar_slice.sv unit_reset.sv reach_goals.sv slice_grant_check.sv slice_grants.sv --top slice_grants
credits14: read_slang cb_pkg_parts4.sv cb_secded_enc.sv cb_secded_dec.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_fifo.sv cb_xbar_ingress.sv cb_xbar_wdata.sv cb_xbar_issue.sv cb_xbar_slice.sv unit_reset.sv reach_goals.sv slice_grant_check.sv slice_grants.sv --top slice_grants -G Credits=14
cover: read_slang cb_pkg_parts4.sv cb_secded_enc.sv cb_secded_dec.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_fifo.sv cb_xbar_ingress.sv cb_xbar_wdata.sv cb_xbar_issue.sv cb_xbar_slice.sv unit_reset.sv reach_goals.sv slice_grant_check.sv slice_grants.sv --top slice_grants -G Reach=4
cover14: read_slang cb_pkg_parts4.sv cb_secded_enc.sv cb_secded_dec.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_fifo.sv cb_xbar_ingress.sv cb_xbar_wdata.sv cb_xbar_issue.sv cb_xbar_slice.sv unit_reset.sv reach_goals.sv slice_grant_check.sv slice_grants.sv --top slice_grants -G Credits=14 -G Reach=4
prep -top slice_grants
async2sync
cover: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d
cover14: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d

[files]
rtl/cb_pkg.sv
rtl/cb_pkg_parts4.sv
rtl/cb_secded_enc.sv
rtl/cb_secded_dec.sv
rtl/cb_rst_stage.sv
rtl/cb_fifo.sv
rtl/cb_rr_arb.sv
rtl/cb_ram_1r1w.sv
rtl/cb_part_queue.sv
rtl/cb_issue_arb.sv
rtl/cb_xbar_wbuf.sv
rtl/cb_xbar_fifo.sv
rtl/cb_xbar_ingress.sv
rtl/cb_xbar_wdata.sv
rtl/cb_xbar_issue.sv
rtl/cb_xbar_slice.sv
harness/unit_reset.sv
harness/reach_goals.sv
harness/slice_grant_check.sv
harness/slice_grants.sv
