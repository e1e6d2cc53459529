# gatesyn script: times a netlist written by synth.tcl and reports the worst
# path between two groups of cells.
# Run as: gatesyn tools/synth_paths.tcl NETLIST OUTFILE FROM TO [FROM TO ..]
# FROM and TO are cell name patterns, such as gen_port[0].u_route.head_q*.

set netlist [lindex $argv 0]
set outfile [lindex $argv 1]
set pairs [lrange $argv 2 end]
if {$netlist eq "" || $outfile eq "" || [llength $pairs] % 2 != 0 || [llength $pairs] == 0} {
  error "usage: gatesyn tools/synth_paths.tcl NETLIST OUTFILE FROM TO \[FROM TO ..\]"
}

foreach lib [concat $env(SYN_CELL_LIBS) $env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_rtl -top cal_top $netlist
link_design -as_written cal_top
read_sdc $env(SYN_SDC)

set channel [open $outfile w]
close $channel
foreach {from to} $pairs {
  report_checks -from [get_cells $from] -to [get_cells $to] -digits 1 >> $outfile
}
