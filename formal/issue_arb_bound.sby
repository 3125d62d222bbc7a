[tasks]
grants
slots
grants8
grants16
grants16w
grants16wpdr
grants16wbw
pair16w
pairsum16w
pairsum16wbw
pairsteps16w
pairstep16w
pairbudget16w
cover
coverslots
cover8
cover16
cover16w
coverpair16w

[options]
vcd_sim on
grants: mode prove
slots: mode prove
slots: depth 4
grants8: mode prove
grants8: depth 1
grants16: mode prove
grants16: depth 1
grants16w: mode prove
grants16w: depth 1
grants16wpdr: mode prove
grants16wbw: mode prove
grants16wbw: depth 1
pair16w: mode prove
pair16w: depth 1
pairsum16w: mode prove
pairsum16w: depth 1
pairsum16wbw: mode prove
pairsum16wbw: depth 1
pairsteps16w: mode prove
pairsteps16w: depth 1
pairstep16w: mode prove
pairstep16w: depth 1
pairbudget16w: mode prove
cover: mode bmc
coverslots: mode bmc
cover8: mode bmc
cover16: mode bmc
cover16w: mode bmc
cover: depth 24
coverslots: depth 24
cover8: depth 24
cover16: depth 32
cover16w: depth 32
coverpair16w: mode bmc
coverpair16w: depth 24
coverpair16w: expect fail
cover: expect fail
coverslots: expect fail
cover8: expect fail
cover16: expect fail
cover16w: expect fail

[engines]
grants: abc pdr
slots: smtbmc bitwuzla
grants8: smtbmc bitwuzla
grants16: smtbmc bitwuzla
grants16w: smtbmc yices
grants16wpdr: abc pdr
grants16wbw: smtbmc bitwuzla
pair16w: smtbmc yices
pairsum16w: smtbmc yices
pairsum16wbw: smtbmc bitwuzla
pairsteps16w: smtbmc yices
pairstep16w: smtbmc yices
pairbudget16w: abc pdr
cover: abc bmc3
coverslots: abc bmc3
cover8: abc bmc3
cover16: abc bmc3
cover16w: abc bmc3
coverpair16w: abc bmc3

[script]
grants: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 --top issue_arb_bound
slots: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=1 --top issue_arb_bound
grants8: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=8 --top issue_arb_bound
grants16: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=16 -G WeightW=1 --top issue_arb_bound
grants16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=16 -G WeightW=8 --top issue_arb_bound
grants16wpdr: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=16 -G WeightW=8 --top issue_arb_bound
grants16wbw: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=16 -G WeightW=8 --top issue_arb_bound
pair16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G NumReq=16 -G WeightW=8 -G PairBound=1 --top issue_arb_bound
pairsum16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G NumReq=16 -G WeightW=8 -G PairBound=2 --top issue_arb_bound
pairsum16wbw: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G NumReq=16 -G WeightW=8 -G PairBound=2 --top issue_arb_bound
pairsteps16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G NumReq=16 -G WeightW=8 -G PairBound=3 --top issue_arb_bound
pairstep16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G NumReq=16 -G WeightW=8 -G PairBound=4 --top issue_arb_bound
pairbudget16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G NumReq=16 -G WeightW=8 -G PairBound=5 --top issue_arb_bound
coverpair16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G NumReq=16 -G WeightW=8 -G PairBound=1 -G Reach=3 --top issue_arb_bound
cover: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G Reach=3 --top issue_arb_bound
coverslots: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=1 -G Reach=3 --top issue_arb_bound
cover8: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=8 -G Reach=3 --top issue_arb_bound
cover16: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=16 -G WeightW=1 -G Reach=3 --top issue_arb_bound
cover16w: read_slang cb_pkg.sv cb_issue_arb.sv reach_goals.sv issue_arb_bound.sv -G CheckSlots=0 -G RotationLemmas=1 -G NumReq=16 -G WeightW=8 -G Reach=3 --top issue_arb_bound
prep -top issue_arb_bound
async2sync
cover: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d
coverslots: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d
cover8: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d
cover16: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d
cover16w: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d
coverpair16w: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d

[files]
rtl/cb_pkg.sv
rtl/cb_issue_arb.sv
harness/reach_goals.sv
harness/issue_arb_bound.sv
