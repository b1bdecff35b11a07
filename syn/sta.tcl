# OpenSTA of the synthesized netlist at one corner, ideal clock, no wires.
# Before placement only data pins are timed: resets are still unbuffered.
foreach lib $::env(STA_LIBS) { read_liberty $lib }
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
set sta_recovery_removal_checks_enabled 0

set corner $::env(STA_CORNER)
set report [open $::env(STA_REPORT) w]
puts $report "setup $corner: worst slack [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd max]]] ps"
puts $report "hold $corner: worst slack [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd min]]] ps"
close $report
report_checks -path_delay max -format full -digits 1
report_checks -path_delay min -format full -digits 1
