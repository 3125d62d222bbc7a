[tasks]
goals full
cigoals ci

[options]
vcd_sim on
mode bmc
goals: depth 17
cigoals: depth 12

[engines]
# -a solves every output, and -x keeps the counterexample of each, without
# which the engine's write_cex -a crashes.
abc bmc3 -a -x

[script]
full: read_slang --allow-use-before-declare cb_pkg_narrow.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_sp.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_fifo.sv cb_xbar_ingress.sv cb_xbar_wdata.sv cb_xbar_issue.sv cb_xbar_slice.sv cb_tag_bank.sv cb_tag_sel.sv cb_tag_wbuf.sv cb_front_buf.sv cb_tag_init.sv cb_tag_port.sv cb_tag_inv.sv cb_tag_post.sv cb_tag_probe.sv cb_tag_decode.sv cb_tag_victim.sv cb_tag_pick.sv cb_tag_evt.sv cb_tag.sv cb_rekey.sv cb_data_pkg.sv cb_data_bank.sv cb_data_free.sv cb_data_resv.sv cb_data_track.sv cb_data_check.sv cb_data_merge.sv cb_data_stage.sv cb_data_access.sv cb_data_read.sv cb_data_release.sv cb_data_inval.sv cb_data_resp.sv cb_data.sv cb_evict.sv cb_mem.sv cb_mshr_wb.sv cb_mshr_buf.sv cb_mshr_rsp.sv cb_mshr_part.sv cb_mshr_entry.sv cb_mshr_mem.sv cb_mshr_decide.sv cb_mshr_k.sv cb_mshr_stat.sv cb_mshr.sv cb_maint.sv cb_slice_ctl.sv cb_slice_evt.sv cb_slice.sv proof_pkg.sv held_value.sv settings_contract.sv request_contract.sv secded_enc_standin.sv secded_dec_standin.sv cipher_standin.sv mem_model.sv slice_copy.sv warm_taps.sv ni_check.sv ni_decisions.sv unit_reset.sv reach_goals.sv noninterference.sv --top noninterference -G Reach=7
ci: read_slang --allow-use-before-declare cb_pkg_narrow.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_sp.sv cb_ram_1r1w.sv cb_part_queue.sv cb_issue_arb.sv cb_xbar_wbuf.sv cb_xbar_fifo.sv cb_xbar_ingress.sv cb_xbar_wdata.sv cb_xbar_issue.sv cb_xbar_slice.sv cb_tag_bank.sv cb_tag_sel.sv cb_tag_wbuf.sv cb_front_buf.sv cb_tag_init.sv cb_tag_port.sv cb_tag_inv.sv cb_tag_post.sv cb_tag_probe.sv cb_tag_decode.sv cb_tag_victim.sv cb_tag_pick.sv cb_tag_evt.sv cb_tag.sv cb_rekey.sv cb_data_pkg.sv cb_data_bank.sv cb_data_free.sv cb_data_resv.sv cb_data_track.sv cb_data_check.sv cb_data_merge.sv cb_data_stage.sv cb_data_access.sv cb_data_read.sv cb_data_release.sv cb_data_inval.sv cb_data_resp.sv cb_data.sv cb_evict.sv cb_mem.sv cb_mshr_wb.sv cb_mshr_buf.sv cb_mshr_rsp.sv cb_mshr_part.sv cb_mshr_entry.sv cb_mshr_mem.sv cb_mshr_decide.sv cb_mshr_k.sv cb_mshr_stat.sv cb_mshr.sv cb_maint.sv cb_slice_ctl.sv cb_slice_evt.sv cb_slice.sv proof_pkg.sv held_value.sv settings_contract.sv request_contract.sv secded_enc_standin.sv secded_dec_standin.sv cipher_standin.sv mem_model.sv slice_copy.sv warm_taps.sv ni_check.sv ni_decisions.sv unit_reset.sv reach_goals.sv noninterference.sv --top noninterference -G GoalSet=5'b00110 -G Reach=4
prep -top noninterference
select -assert-min 16 c:$driver$*u_tag.u_init.busy_q c:$driver$*u_port.init_busy_q c:$driver$*u_data.u_stage.init_done_q c:$driver$*u_data.u_free.free_q* c:$driver$*u_evict.occ_q* %u %u %u %u
techmap -map warm_map.v c:$driver$*u_tag.u_init.busy_q c:$driver$*u_port.init_busy_q c:$driver$*u_data.u_stage.init_done_q c:$driver$*u_data.u_free.free_q* c:$driver$*u_evict.occ_q* %u %u %u %u
async2sync
memory_map -formal
techmap t:$shiftx
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/cb_pkg_narrow.sv
rtl/cb_rst_stage.sv
rtl/cb_fifo.sv
rtl/cb_rr_arb.sv
rtl/cb_ram_sp.sv
rtl/cb_ram_1r1w.sv
rtl/cb_part_queue.sv
rtl/cb_issue_arb.sv
rtl/cb_xbar_wbuf.sv
rtl/cb_xbar_fifo.sv
rtl/cb_xbar_ingress.sv
rtl/cb_xbar_wdata.sv
rtl/cb_xbar_issue.sv
rtl/cb_xbar_slice.sv
rtl/cb_tag_bank.sv
rtl/cb_tag_sel.sv
rtl/cb_tag_wbuf.sv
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
rtl/cb_rekey.sv
rtl/cb_data_pkg.sv
rtl/cb_data_bank.sv
rtl/cb_data_free.sv
rtl/cb_data_resv.sv
rtl/cb_data_track.sv
rtl/cb_data_check.sv
rtl/cb_data_merge.sv
rtl/cb_data_stage.sv
rtl/cb_data_access.sv
rtl/cb_data_read.sv
rtl/cb_data_release.sv
rtl/cb_data_inval.sv
rtl/cb_data_resp.sv
rtl/cb_data.sv
rtl/cb_evict.sv
rtl/cb_mem.sv
rtl/cb_mshr_wb.sv
rtl/cb_mshr_buf.sv
rtl/cb_mshr_rsp.sv
rtl/cb_mshr_part.sv
rtl/cb_mshr_entry.sv
rtl/cb_mshr_mem.sv
rtl/cb_mshr_decide.sv
rtl/cb_mshr_k.sv
rtl/cb_mshr_stat.sv
rtl/cb_mshr.sv
rtl/cb_maint.sv
rtl/cb_slice_ctl.sv
rtl/cb_slice_evt.sv
rtl/cb_slice.sv
harness/proof_pkg.sv
harness/held_value.sv
harness/settings_contract.sv
harness/request_contract.sv
harness/secded_enc_standin.sv
harness/secded_dec_standin.sv
harness/cipher_standin.sv
harness/mem_model.sv
harness/slice_copy.sv
harness/warm_taps.sv
harness/warm_map.v
harness/ni_check.sv
harness/ni_decisions.sv
harness/unit_reset.sv
harness/reach_goals.sv
harness/noninterference.sv
