# Figures of one finished layout, one "name value" line each, read by
# pnr/pnr_report.py. Runs in the flow's environment after the final stage.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef
}

# ROUTING
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts "pnr cells [llength [$block getInsts]]"
puts "pnr signal_nets $signal_nets"
puts "pnr unrouted_nets $unrouted_nets"
puts "pnr core_area [format %.1f [expr {[[$block getCoreArea] area] / pow([$block getDbUnitsPerMicron], 2)}]]"

# TIMING
foreach corner $::env(CORNERS) {
  puts "pnr corner $corner"
  report_worst_slack -max -corner $corner -digits 1
  report_worst_slack -min -corner $corner -digits 1
  report_tns -max -corner $corner -digits 1
  report_tns -min -corner $corner -digits 1
}
puts "pnr end"
