# OpenROAD timing of the synthesized netlist at the slow (WC) and fast (BC) corners, ideal
# clock, no wires. Reported as mapped, after gain buffering of the high-fanout nets that
# per-unit mapping leaves unbuffered (repair_design -pre_placement), and after hold repair.
foreach lef $::env(TIMING_LEFS) { read_lef $lef }
define_corners WC BC
foreach lib $::env(WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIBS) { read_liberty -corner BC $lib }
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
# Before placement only data pins are timed: resets are still unbuffered.
set sta_recovery_removal_checks_enabled 0
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set report [open $::env(STA_REPORT) w]
proc slacks {report stage} {
  foreach corner {WC BC} {
    set setup [sta::worst_slack_scene [sta::find_scene $corner] max]
    set hold [sta::worst_slack_scene [sta::find_scene $corner] min]
    puts $report "setup $corner $stage: worst slack [format %.1f [sta::time_sta_ui $setup]] ps"
    puts $report "hold $corner $stage: worst slack [format %.1f [sta::time_sta_ui $hold]] ps"
  }
  flush $report
}
slacks $report "as mapped"
repair_design -pre_placement
slacks $report "after repair_design -pre_placement"
repair_timing -hold -skip_last_gasp
slacks $report "after hold repair"
close $report
foreach corner {WC BC} {
  # Net names show which register a path starts and ends at (mapped flops are unnamed).
  report_checks -scenes $corner -path_delay max -format full -fields {net} -digits 1
  report_checks -scenes $corner -path_delay min -format full -fields {net} -digits 1
}
