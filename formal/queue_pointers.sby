[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang cb_pkg.sv cb_fifo.sv cb_part_queue.sv queue_pointers.sv --top queue_pointers
prep -top queue_pointers
async2sync

[files]
rtl/cb_pkg.sv
rtl/cb_fifo.sv
rtl/cb_part_queue.sv
harness/queue_pointers.sv
