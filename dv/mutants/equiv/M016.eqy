# M016: the writeback-buffer index of a B keeps only the low log2(NumWb) bits of
# the ID, and the base 64 is a multiple of NumWb, so adding the base gives the
# same index as subtracting it. The proof runs at the reduced configuration,
# because the full one's 16 entries take the solver too long.
[gold]
read_slang --allow-use-before-declare gold/cb_pkg.sv boxes.sv gold/cb_rr_arb.sv gold/cb_rst_stage.sv gold/cb_mshr_wb.sv --top cb_mshr_wb -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_mshr_wb
async2sync

[gate]
read_slang --allow-use-before-declare gate/cb_pkg.sv boxes.sv gate/cb_rr_arb.sv gate/cb_rst_stage.sv gate/cb_mshr_wb.sv --top cb_mshr_wb -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_mshr_wb
async2sync

[strategy sat]
use sat
depth 1
