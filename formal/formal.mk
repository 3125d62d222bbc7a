# FORMAL PROOFS
# Each entry is name:sby-file:tasks, the tasks joined by +. An entry passes only
# when every task passes, and a cover task passes only when its trace reaches
# every goal. The RTL is read from a copy whose concurrent and deferred
# assertions are blanked, because the Yosys front end takes no implication.
# The harnesses restate what they prove. JOBS proofs run at once.
OUT ?= build
FORMAL_DIR ?= $(OUT)/formal/proofs
FORMAL_LIMIT ?= 5400
# The RTL list follows the design's own file list, so split units are read too.
FORMAL_RTL := $(shell cat rtl/cb_top.f)
# The two whole-slice proofs take longest, so they start first and the short
# proofs fill in behind them. An entry ci_<name> is the shorter run that CI
# makes of <name>, and it is left out when <name> runs as well.
FORMAL_PROOFS ?= noninterference:noninterference:goals \
    pointers:pointers:goals+rekeygoals+flipgoals \
    slice_persist:slice_grants:cover+parts4 \
    slice_persist14:slice_grants:cover14+credits14 \
    mshr_lines:mshr_lines:cover+bmc \
    port_order:port_order:goals \
    issue_arb_grants:issue_arb_bound:cover+grants \
    issue_arb_slots:issue_arb_bound:coverslots+slots \
    issue_arb_grants8:issue_arb_bound:cover8+grants8 \
    issue_arb_grants16:issue_arb_bound:cover16+grants16 \
    issue_arb_pairs16:issue_arb_bound:coverpair16w+pair16w+pairsteps16w+pairstep16w+pairbudget16w \
    queue_pointers:queue_pointers:cover+prove \
    ci_noninterference:noninterference:cigoals \
    ci_pointers:pointers:cigoals
formal_name = $(firstword $(subst :, ,$(1)))
FORMAL_SELECTED = $(foreach entry,$(FORMAL_PROOFS),$(if $(and $(filter ci_%,$(entry)),\
    $(filter $(patsubst ci_%,%,$(call formal_name,$(entry))):%,$(FORMAL_PROOFS))),,$(entry)))

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)/harness
	@python3 formal/strip_asserts.py $(FORMAL_DIR)/rtl $(FORMAL_RTL)
	@python3 formal/narrow_pkg.py $(FORMAL_DIR)/rtl/cb_pkg.sv $(FORMAL_DIR)/rtl/cb_pkg_narrow.sv --addr-width 38
	@python3 formal/narrow_pkg.py $(FORMAL_DIR)/rtl/cb_pkg.sv $(FORMAL_DIR)/rtl/cb_pkg_parts4.sv 4
	@python3 formal/narrow_pkg.py $(FORMAL_DIR)/rtl/cb_pkg.sv $(FORMAL_DIR)/rtl/cb_pkg_line8.sv 16 --line-bytes 8
	@cp formal/*.sv formal/*.v $(FORMAL_DIR)/harness/
	@cp formal/*.sby $(FORMAL_DIR)/
	@printf '%s\n' $(FORMAL_SELECTED) | \
	  xargs -P $(JOBS) -I{} formal/run_proof.sh $(FORMAL_DIR) $(FORMAL_LIMIT) {}
