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
# Timed once here, so that the library warnings come before the figures
report_worst_slack -max > /dev/null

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
# Logic cells and macros, without fill, tap and decap cells
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match {*WELLTAP*} [$master getType]]
      || [regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    continue
  }
  incr cells
}
puts "pnr cells $cells"
puts "pnr signal_nets $signal_nets"
puts "pnr unrouted_nets $unrouted_nets"
puts "pnr core_area [format %.1f [expr {[[$block getCoreArea] area] / pow([$block getDbUnitsPerMicron], 2)}]]"

# TIMING
foreach corner $::env(CORNERS) {
  puts "pnr corner $corner"
  foreach delay {max min} {
    puts "pnr delay $delay"
    report_checks -corner $corner -path_delay $delay -format slack_only -digits 1
  }
}
puts "pnr end"
