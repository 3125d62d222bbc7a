# FORMAL PROOFS
# Each entry is name:sby-file:task, with an empty task for a file without tasks.
# The RTL is read from a copy whose concurrent assertions are blanked, because
# the Yosys front end takes no implication. The harnesses restate what they prove.
OUT ?= build
FORMAL_DIR ?= $(OUT)/formal/proofs
FORMAL_LIMIT ?= 1200
FORMAL_RTL := rtl/cb_pkg.sv rtl/common/cb_fifo.sv rtl/common/cb_rr_arb.sv \
    rtl/cb_issue_arb.sv rtl/cb_part_queue.sv \
    rtl/cb_mshr.sv rtl/cb_mshr_part.sv rtl/cb_mshr_rsp.sv rtl/cb_mshr_wb.sv \
    rtl/cb_mshr_entry.sv rtl/cb_mshr_mem.sv rtl/cb_mshr_decide.sv \
    rtl/common/cb_ram_1r1w.sv rtl/common/cb_secded_enc.sv rtl/common/cb_secded_dec.sv rtl/cb_mshr_buf.sv rtl/cb_port_order.sv rtl/cb_port_rob.sv rtl/cb_port_wtrack.sv \
    rtl/cb_port.sv rtl/cb_xbar_ret.sv rtl/cb_xbar_wbuf.sv rtl/cb_xbar_slice.sv
FORMAL_PROOFS ?= issue_arb_grants:issue_arb_bound:grants \
    issue_arb_slots:issue_arb_bound:slots \
    issue_arb_grants8:issue_arb_bound:grants8 \
    queue_pointers:queue_pointers: \
    mshr_lines:mshr_lines: \
    port_order:port_order: \
    slice_persist:slice_grants:

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)/harness
	@python3 formal/strip_asserts.py $(FORMAL_DIR)/rtl $(FORMAL_RTL)
	@cp formal/*.sv $(FORMAL_DIR)/harness/
	@cp formal/*.sby $(FORMAL_DIR)/
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$${proof%%:*}; rest=$${proof#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	  log=$(FORMAL_DIR)/$$name.log; \
	  start=$$(date +%s); rc=0; \
	  ( cd $(FORMAL_DIR) && timeout $(FORMAL_LIMIT) sby -f $$file.sby $$task ) > $$log 2>&1 || rc=$$?; \
	  took=$$(( $$(date +%s) - start )); echo "wall time $$took s" >> $$log; \
	  done_line=$$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' $$log | tail -n 1 || true); \
	  if [ $$rc -eq 0 ] && [ "$$done_line" = "DONE (PASS, rc=0)" ]; then \
	    echo "PASS formal.$$name"; \
	  else \
	    failed=1; \
	    if [ $$rc -eq 124 ]; then reason="no result within $(FORMAL_LIMIT) s"; \
	    elif [ -n "$$done_line" ]; then reason="sby $$done_line, see $$log"; \
	    else reason="sby exited with $$rc and no result, see $$log"; fi; \
	    echo "FAIL formal.$$name: $$reason"; \
	  fi; \
	done; \
	exit $$failed
