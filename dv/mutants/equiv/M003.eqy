# M003: at a corrected-error total of exactly eight, one correction is reported
# and seven stay owed, which is also the saturated value, so > 8 and >= 8 agree.
# The tag RAMs and SECDED coders are the same empty boxes on both sides, and the
# proof runs at the reduced configuration, which has the same counter. The count,
# its total and the correction flag share one partition, because the owed value
# depends on the flag being set exactly when the total is nonzero.
[gold]
read_slang --allow-use-before-declare gold/cb_pkg.sv boxes.sv gold/cb_fifo.sv gold/cb_tag_bank.sv gold/cb_tag_wbuf.sv gold/cb_tag_sel.sv gold/cb_tag.sv --top cb_tag -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_tag
memory_map
opt_clean
async2sync

[gate]
read_slang --allow-use-before-declare gate/cb_pkg.sv boxes.sv gate/cb_fifo.sv gate/cb_tag_bank.sv gate/cb_tag_wbuf.sv gate/cb_tag_sel.sv gate/cb_tag.sv --top cb_tag -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_tag
memory_map
opt_clean
async2sync

[strategy sat]
use sat
depth 1

[collect *]
group corr_owed_q,corr_total,ecc_corr_o
