[tasks]
grants
slots
grants8
grants16

[options]
mode prove
grants: timeout 180
slots: depth 4
slots: timeout 180
grants8: depth 1
grants8: timeout 1100
grants16: depth 1
grants16: timeout 1900

[engines]
grants: abc pdr
slots: smtbmc bitwuzla
grants8: smtbmc bitwuzla
grants16: smtbmc bitwuzla

[script]
grants: read_slang cb_pkg.sv cb_issue_arb.sv issue_arb_bound.sv -G CheckSlots=0 --top issue_arb_bound
slots: read_slang cb_pkg.sv cb_issue_arb.sv issue_arb_bound.sv -G CheckSlots=1 --top issue_arb_bound
grants8: read_slang cb_pkg.sv cb_issue_arb.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=8 --top issue_arb_bound
grants16: read_slang cb_pkg.sv cb_issue_arb.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=16 -G WeightW=1 --top issue_arb_bound
prep -top issue_arb_bound
async2sync

[files]
rtl/cb_pkg.sv
rtl/cb_issue_arb.sv
harness/issue_arb_bound.sv
