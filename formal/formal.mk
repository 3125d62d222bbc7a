# FORMAL PROOFS
# Each entry is name:sby-file:tasks, the tasks joined by +. An entry passes only
# when every task passes, and a cover task passes only when its trace reaches
# every goal. The RTL is read from a copy whose concurrent and deferred
# assertions are blanked, because the Yosys front end takes no implication.
# The harnesses restate what they prove. JOBS proofs run at once.
OUT ?= build
FORMAL_DIR ?= $(OUT)/formal/proofs
FORMAL_LIMIT ?= 2400
FORMAL_RTL := rtl/cb_pkg.sv rtl/common/cb_fifo.sv rtl/common/cb_rr_arb.sv \
    rtl/common/cb_secded_enc.sv rtl/common/cb_secded_dec.sv \
    rtl/common/cb_ram_sp.sv rtl/common/cb_ram_1r1w.sv \
    rtl/cb_issue_arb.sv rtl/cb_part_queue.sv \
    rtl/cb_mshr.sv rtl/cb_mshr_part.sv rtl/cb_mshr_rsp.sv rtl/cb_mshr_wb.sv rtl/cb_mshr_buf.sv \
    rtl/cb_mshr_entry.sv rtl/cb_mshr_mem.sv rtl/cb_mshr_decide.sv \
    rtl/cb_port_order.sv rtl/cb_port_rob.sv rtl/cb_port_wtrack.sv rtl/cb_port.sv \
    rtl/cb_xbar_ret.sv rtl/cb_xbar_wbuf.sv rtl/cb_xbar_slice.sv \
    rtl/cb_tag_bank.sv rtl/cb_tag_sel.sv rtl/cb_tag_wbuf.sv rtl/cb_tag.sv rtl/cb_rekey.sv \
    rtl/cb_data_bank.sv rtl/cb_data_free.sv rtl/cb_data_resv.sv rtl/cb_data_track.sv \
    rtl/cb_data_check.sv rtl/cb_data_merge.sv rtl/cb_data.sv \
    rtl/cb_evict.sv rtl/cb_mem.sv rtl/cb_maint.sv rtl/cb_slice.sv
# The two whole-slice proofs take longest, so they start first and the short
# proofs fill in behind them. An entry ci_<name> is the shorter run that CI
# makes of <name>, and it is left out when <name> runs as well.
FORMAL_PROOFS ?= noninterference:noninterference:bmc+cover \
    pointers:pointers:bmc+cover \
    slice_persist:slice_grants:cover+parts4 \
    mshr_lines:mshr_lines:cover+bmc \
    port_order:port_order:cover+bmc \
    issue_arb_grants:issue_arb_bound:cover+grants \
    issue_arb_slots:issue_arb_bound:coverslots+slots \
    issue_arb_grants8:issue_arb_bound:cover8+grants8 \
    issue_arb_grants16:issue_arb_bound:cover16+grants16 \
    queue_pointers:queue_pointers:cover+prove \
    ci_noninterference:noninterference:ci+cicover \
    ci_pointers:pointers:ci+cicover
formal_name = $(firstword $(subst :, ,$(1)))
FORMAL_SELECTED = $(foreach entry,$(FORMAL_PROOFS),$(if $(and $(filter ci_%,$(entry)),\
    $(filter $(patsubst ci_%,%,$(call formal_name,$(entry))):%,$(FORMAL_PROOFS))),,$(entry)))

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)/harness
	@python3 formal/strip_asserts.py $(FORMAL_DIR)/rtl $(FORMAL_RTL)
	@python3 formal/narrow_pkg.py $(FORMAL_DIR)/rtl/cb_pkg.sv $(FORMAL_DIR)/rtl/cb_pkg_narrow.sv
	@python3 formal/narrow_pkg.py $(FORMAL_DIR)/rtl/cb_pkg.sv $(FORMAL_DIR)/rtl/cb_pkg_parts4.sv 4
	@cp formal/*.sv $(FORMAL_DIR)/harness/
	@cp formal/*.sby $(FORMAL_DIR)/
	@printf '%s\n' $(FORMAL_SELECTED) | \
	  xargs -P $(JOBS) -I{} formal/run_proof.sh $(FORMAL_DIR) $(FORMAL_LIMIT) {}
