#!/bin/sh
# make pnr check of one unit from the flow's reports: every net routed, no router DRC
# violation, every port delayed and every endpoint checked, setup and hold WNS >= 0 at WC and BC
# (TNS printed). Prints one line; exits 1 on any failure.
# Arguments: flow work folder, unit, exit status of the flow, run time in seconds.
work=$1
unit=$2
flow_rc=$3
seconds=$4
signoff=$work/reports/asap7/ilx/$unit/6_ilx_signoff.rpt
route_log=$work/logs/asap7/ilx/$unit/5_2_route.log

fail() {
  echo "FAIL $unit: $1 (log $work/$unit.log)"
  exit 1
}

[ "$flow_rc" = 0 ] || fail "flow exited with status $flow_rc"
[ -s "$signoff" ] || fail "missing $signoff"
[ -s "$route_log" ] || fail "missing $route_log"

value() {
  awk -v key="$1" '$1 == key && NF == 2 && $2 ~ /^-?[0-9]+(\.[0-9]+)?$/ {print $2; found = 1}
                   END {if (!found) exit 1}' "$signoff"
}
cells=$(value cells) || fail "no cell count in $signoff"
macros=$(value macros) || fail "no macro count in $signoff"
area=$(value area_um2) || fail "no area in $signoff"
unrouted=$(value unrouted_nets) || fail "no unrouted net count in $signoff"
setup_wc=$(value setup_wns_WC) || fail "no WC setup slack in $signoff"
hold_wc=$(value hold_wns_WC) || fail "no WC hold slack in $signoff"
setup_bc=$(value setup_wns_BC) || fail "no BC setup slack in $signoff"
hold_bc=$(value hold_wns_BC) || fail "no BC hold slack in $signoff"
setup_tns_wc=$(value setup_tns_WC) || fail "no WC setup TNS in $signoff"
hold_tns_wc=$(value hold_tns_WC) || fail "no WC hold TNS in $signoff"
setup_tns_bc=$(value setup_tns_BC) || fail "no BC setup TNS in $signoff"
hold_tns_bc=$(value hold_tns_BC) || fail "no BC hold TNS in $signoff"
unchecked=0
for key in ports_no_input_delay ports_no_output_delay registers_no_clock unconstrained_endpoints loops; do
  count=$(value $key) || fail "no $key count in $signoff"
  [ "$count" = 0 ] || unchecked="$unchecked, $key $count"
done
# With no constrained path the timer's worst slack is its infinity (about 1e42 ps).
for slack in $setup_wc $hold_wc $setup_bc $hold_bc; do
  awk -v s="$slack" 'BEGIN {exit !(s > 1e9 || s < -1e9)}' && fail "no constrained path ($slack ps) in $signoff"
done

# The router's count after its last iteration.
drc=$(sed -n 's/.*Number of violations = \([0-9]*\)\..*/\1/p' "$route_log" | tail -n 1)
[ -n "$drc" ] || fail "no violation count in $route_log"

verdict=PASS
[ "$unrouted" = 0 ] || verdict=FAIL
[ "$drc" = 0 ] || verdict=FAIL
[ "$unchecked" = 0 ] || verdict=FAIL
# By its sign: a slack just under zero is printed as -0.0.
for slack in $setup_wc $hold_wc $setup_bc $hold_bc; do
  case $slack in -*) verdict=FAIL ;; esac
done

echo "$verdict $unit: cells $cells, macros $macros, area $area um^2," \
  "setup WNS WC $setup_wc BC $setup_bc ps, hold WNS WC $hold_wc BC $hold_bc ps," \
  "setup TNS WC $setup_tns_wc BC $setup_tns_bc ps, hold TNS WC $hold_tns_wc BC $hold_tns_bc ps," \
  "DRC $drc, unrouted nets $unrouted${unchecked#0}, ${seconds} s"
[ "$verdict" = PASS ]
