# gatesyn script; settings come from the environment that synth.sh sets
set out [lindex $argv 0]
set top $::env(SYNTH_TOP)

foreach lib [concat $::env(SYNTH_CELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
foreach pattern $::env(SYNTH_DONT_USE) {
  set_dont_use -quiet $pattern
}
set_thread_count $::env(SYNTH_THREADS)

# sources
set handle [open $out/sources.txt r]
set sources [split [string trim [read $handle]] "\n"]
close $handle
set options [list -top $top -language 1364-2005]
foreach dir $::env(SYNTH_INCLUDES) {
  lappend options -include $dir
}
foreach parameter $::env(SYNTH_PARAMETERS) {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources
set_design_rules -same_polarity

read_sdc $::env(SYNTH_SDC)
synthesize -profile -stages $out/stages

write_netlist $out/$top.v
report_results > $out/results.rpt
report_worst_slack -max > $out/wns.rpt
report_tns -max > $out/tns.rpt
report_checks -path_count 10 -format end > $out/paths_end.rpt
report_checks -path_count 50000 -format end > $out/endpoints.rpt
report_checks -path_count 10 > $out/paths.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt

# paths from the reset input, the worst in full and one line for each endpoint
report_checks -from [get_ports rst_n] > $out/reset.rpt
report_checks -from [get_ports rst_n] -path_count 50000 -format end > $out/reset_endpoints.rpt
