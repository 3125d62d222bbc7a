# M057: reassign_q is loaded from the command at every start and read only in
# MaintDrain, which a start always precedes, so its reset value is never read.
# A proof from an arbitrary state cannot show this, because a drain that holds
# either value is a state of its own. Each side is therefore simulated through
# reset and keeps that state as its initial one (sim -w), the flag is left
# unmatched, and the whole unit is one partition proved by PDR, which finds the
# invariant. The reset input stays free after the first state. The proof runs
# at the reduced configuration.
[gold]
read_slang --allow-use-before-declare gold/cb_pkg.sv gold/cb_rst_stage.sv gold/cb_maint.sv --top cb_maint -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_maint
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 3 -zinit -w cb_maint

[gate]
read_slang --allow-use-before-declare gate/cb_pkg.sv gate/cb_rst_stage.sv gate/cb_maint.sv --top cb_maint -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_maint
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 3 -zinit -w cb_maint

[match *]
gold-nomatch reassign_q
gate-nomatch reassign_q

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
