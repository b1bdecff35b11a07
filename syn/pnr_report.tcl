# make pnr sign-off figures, run by the flow after its final report (routed design, final
# parasitics): worst and total negative setup and hold slack per corner, unconstrained ports
# and endpoints, unrouted nets, cells and area.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set rpt [open $::env(REPORTS_DIR)/6_ilx_signoff.rpt w]

set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts $rpt "cells $cells"
puts $rpt "macros $macros"
puts $rpt "area_um2 [format %.1f $area]"

# A signal net with two or more pins and no wire was not routed.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $rpt "nets [llength [$block getNets]]"
puts $rpt "unrouted_nets $unrouted"

# Ports with no delay, endpoints with no check, registers with no clock and combinational
# loops, counted from the timer's own checks.
foreach {key flags} {
  ports_no_input_delay {1 0 0 0 0 0 0}
  ports_no_output_delay {0 1 0 0 0 0 0}
  registers_no_clock {0 0 0 1 0 0 0}
  unconstrained_endpoints {0 0 0 0 1 0 0}
  loops {0 0 0 0 0 1 0}
} {
  set count 0
  foreach error [sta::check_timing_cmd {*}$flags] {
    incr count [expr { max(1, [llength $error] - 1) }]
  }
  puts $rpt "$key $count"
}

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $rpt "${check}_wns_$corner [format %.1f $slack]"
    puts $rpt "${check}_tns_$corner [format %.1f $tns]"
    report_checks -scenes $corner -path_delay $min_max -format full -digits 1 \
      > $::env(REPORTS_DIR)/6_ilx_worst_${check}_$corner.rpt
  }
}
close $rpt
