# checks of the routed design, run by the flow's "run" target with its variables
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set handle [open $::env(PNR_CHECK_FILE) w]
set block [ord::get_db_block]
set reports $::env(REPORTS_DIR)

# worst slack and total negative slack of each corner, from one line per endpoint
proc corner_slacks { corner delay file } {
  report_checks -path_delay $delay -corner $corner -format end -endpoint_path_count 1 \
    -group_path_count 1000000 > $file
  set worst ""
  set total 0.0
  set count 0
  set source [open $file r]
  while { [gets $source line] >= 0 } {
    if { ![regexp {\s(-?[0-9.]+) \((MET|VIOLATED)\)\s*$} $line -> slack] } {
      continue
    }
    incr count
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
    if { $slack < 0 } {
      set total [expr { $total + $slack }]
    }
  }
  close $source
  if { $count == 0 } {
    return [list missing missing 0]
  }
  return [list $worst $total $count]
}

foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    lassign [corner_slacks $corner $delay $reports/7_${kind}_${corner}_ends.rpt] worst total count
    puts $handle "${kind}_wns_$corner $worst"
    puts $handle "${kind}_tns_$corner $total"
    puts $handle "${kind}_endpoints_$corner $count"
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -fields {slew cap fanout} \
      > $reports/7_${kind}_${corner}_paths.rpt
  }
}

# nets that connect two or more pins but carry no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $handle "unrouted_nets $unrouted"
puts $handle "wiring_faults [check_wiring]"

# cells without fill, taps and decaps, macros and die
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![$master isFiller] && [$master getType] ni {CORE_WELLTAP CORE_SPACER}
    && ![string match -nocase *decap* [$master getName]]
    && ![string match -nocase *tapcell* [$master getName]] } {
    incr cells
  }
}
set die [$block getDieArea]
set unit [$block getDbUnitsPerMicron]
set area [expr { double([$die dx]) * [$die dy] / $unit / $unit }]
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "die_area_um2 %.1f" $area]
puts $handle [format "die_um %.2f x %.2f" [expr { double([$die dx]) / $unit }] [expr { double([$die dy]) / $unit }]]
puts $handle "checks done"
close $handle
