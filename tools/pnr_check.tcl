# Sign-off figures of a finished layout, one "name value" line each.
set results $::env(PNR_RESULTS)

read_db $results/6_final.odb
define_corners WC BC
foreach lib $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_sdc $results/6_final.sdc
read_spef -corner WC $results/6_final.spef
read_spef -corner BC $results/6_final.spef
set_propagated_clock [all_clocks]

# TIMING
foreach corner {WC BC} {
  puts "setup_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts "hold_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signal_nets $nets"
puts "unrouted_nets $unrouted"
