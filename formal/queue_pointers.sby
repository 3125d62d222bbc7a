[tasks]
prove
cover

[options]
vcd_sim on
prove: mode prove
cover: mode bmc
cover: depth 16
cover: expect fail

[engines]
prove: abc pdr
cover: abc bmc3

[script]
prove: read_slang cb_pkg.sv cb_fifo.sv cb_part_queue.sv reach_goals.sv queue_pointers.sv --top queue_pointers
cover: read_slang cb_pkg.sv cb_fifo.sv cb_part_queue.sv reach_goals.sv queue_pointers.sv --top queue_pointers -G Reach=4
prep -top queue_pointers
async2sync
cover: chformal -assert -remove t:$check t:$assert %u a:src=*reach_goals.sv* %d

[files]
rtl/cb_pkg.sv
rtl/cb_fifo.sv
rtl/cb_part_queue.sv
harness/reach_goals.sv
harness/queue_pointers.sv
