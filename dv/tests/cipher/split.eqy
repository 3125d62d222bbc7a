# cb_cipher as a module that only connects its units, against the flat cb_cipher
# of an earlier commit, at the reduced configuration. The AES round and key
# schedule units are the same in both and are left as boxes, so their outputs
# are free inputs of the proof. Registers that moved into a unit are paired
# with their old names, and the old round-key registers with the round-key nets
# of the top. The port names of the units and the top's other names for their
# outputs are hidden, or they would stand for nets that the flat design names
# otherwise. Every register is paired, so each partition is combinational. Each
# group below is proved as one partition rather than bit by bit.
[gold]
read_slang --allow-use-before-declare --ignore-assertions gold/cb_pkg.sv gold/cb_aes_pkg.sv boxes.sv gold/cb_cipher.sv --top cb_cipher -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_cipher
flatten
opt_clean
async2sync

[gate]
read_slang --allow-use-before-declare --ignore-assertions gate/cb_pkg.sv gate/cb_aes_pkg.sv boxes.sv gate/cb_cipher_pkg.sv gate/cb_cipher_key.sv gate/cb_cipher_round_key.sv gate/cb_cipher_stream.sv gate/cb_cipher_pipe.sv gate/cb_cipher.sv --top cb_cipher -G Cfg=cb_pkg::CbCfgReduced
prep -top cb_cipher
flatten
rename -hide w:u_*.*_i w:u_*.*_ni w:u_*.*_o w:gen_round_key*
rename -hide w:state_first w:cipher_out w:round_key_sel w:rand_out w:rand_stream
rename -hide w:switch_now w:rand_gen w:key_loaded w:rand_first_key
opt_clean
async2sync

[match *]
gold-match /(rand_gen_q|shadow_pending_q|switch_q|switched_q|key_loaded_q)/ u_key.\1
gold-match /(rotation_q|slot_stream|counter_q|carry_q|stored_q|inflight_q|blocks_q|read_ptr_q|write_ptr_q|word_q|sys_draws_q)/ u_stream.\1
gold-match /(info_q|info_valid_q|state_q|pipe_q|pipe_valid_q)/ u_pipe.\1
gold-match round_key_q round_key

[collect *]
group pipe_q
group pipe_valid_q,empty_o
group c11_o
group info_q,info_valid_q
group state_q
group round_key_q
group blocks_q
group read_ptr_q,write_ptr_q,word_q
group rand_head_o
group counter_q,carry_q
group stored_q,inflight_q,sys_draws_q,rand_avail_o,sys_draws_o
group rotation_q,slot_stream,rand_gen_q,shadow_pending_q,switch_q,switched_q,key_loaded_q
group rand_block
group round_out

# The SAT pass of Yosys and ABC's PDR do not finish the three widest
# partitions (the first runs out of memory), whose registers feed back into
# themselves. Bitwuzla's word-level induction takes them.
[strategy sat]
use sat
depth 1

[strategy bitwuzla]
use sby
depth 1
engine smtbmc bitwuzla
pin cb_cipher.blocks_q
pin cb_cipher.pipe_q
pin cb_cipher.round_key_q
