# A net that joins an input port straight to an output port has no cell that
# hold repair could pad, so each such net gets a buffer after its input port.
set buffer_cell BUFx2_ASAP7_75t_R
set feedthroughs 0
foreach net [[ord::get_db_block] getNets] {
  set has_input 0
  set has_output 0
  foreach bterm [$net getBTerms] {
    switch [$bterm getIoType] {
      INPUT { set has_input 1 }
      OUTPUT { set has_output 1 }
    }
  }
  if {$has_input && $has_output} {
    insert_buffer -buffer_cell $buffer_cell -net [$net getName] \
      -buffer_name feedthrough -net_name feedthrough
    incr feedthroughs
  }
}
puts "Buffered $feedthroughs nets from an input port to an output port"
