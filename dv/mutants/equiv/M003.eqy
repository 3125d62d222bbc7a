# M003: at a corrected-error total of exactly eight, one correction is reported
# and seven stay owed, which is also the saturated value, so > 8 and >= 8 agree.
# The proof runs on cb_tag_evt, the unit that holds the counter, at the reduced
# configuration. The count, its total and the correction flag share one
# partition, because the owed value depends on the flag being set exactly when
# the total is nonzero.
[gold]
read_slang --allow-use-before-declare gold/cb_pkg.sv gold/cb_rst_stage.sv gold/cb_tag_evt.sv --top cb_tag_evt
prep -top cb_tag_evt
memory_map
opt_clean
async2sync

[gate]
read_slang --allow-use-before-declare gate/cb_pkg.sv gate/cb_rst_stage.sv gate/cb_tag_evt.sv --top cb_tag_evt
prep -top cb_tag_evt
memory_map
opt_clean
async2sync

[strategy sat]
use sat
depth 1

[collect *]
group corr_owed_q,corr_total,corr_now
