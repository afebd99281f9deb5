# Sign-off figures of the routed block, one line each, read by pnr/check_layout.py.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# PARASITICS
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

# TIMING
foreach corner $::env(CORNERS) {
  puts [format "SIGNOFF setup_slack %s %.3f" $corner [worst_slack -max -corner $corner]]
  puts [format "SIGNOFF hold_slack %s %.3f" $corner [worst_slack -min -corner $corner]]
}

# WIRING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "SIGNOFF unrouted_nets $unrouted"
puts "SIGNOFF wiring_faults [check_wiring]"
