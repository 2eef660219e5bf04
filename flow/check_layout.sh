#!/usr/bin/env bash
# Reads the routed design's reports (the flow work folder is the argument; FLOW_MACROS SRAM
# macros expected, BOUNDED_PINS to p0_oe_o): the timing of both corners from sta_layout.tcl, the
# router's DRC count and the layout figures. Prints them; fails on a missing report or section,
# an unparsed figure, a negative slack, an ideal clock, untimed reset pins, the bounded path
# over its bound, the read-latency port paths over one clk_i period, a macro count off, an
# unrouted net, a DRC or an antenna violation.
set -u
dir=$1
macros=${FLOW_MACROS:-0}
bounded_pins=${BOUNDED_PINS:-rd_ni wr_ni}
number='^-?[0-9]+(\.[0-9]+)?$'
# Read latency at the ports (Bus front end, Read latency budget): the whole-cycle count takes
# at most 7 of the target's 8 clk_i cycles, so the input path of RD (and of PSEN, where the
# emulator is built) to its first synchronizer flop and the drive flops' path to p0_oe_o share
# one clk_i period, 10.416 ns at 96 MHz.
port_budget=10.416
latency_pins="rd_ni"
drive_flops="u_bus_fe.drive_q"
if [ "$macros" -gt 0 ]; then
  latency_pins="rd_ni psen_ni"
  drive_flops="u_bus_fe.drive_q u_pmem.u_fetch.drive_q"
fi
fail() { echo "check_layout: $*"; exit 1; }
section() { sed -n "/^$1 begin\$/,/^$1 end\$/p" "$report" | sed '1d;$d'; }
figure() { # name value: prints it, fails unless it is a number
  [[ "$2" =~ $number ]] || fail "unparsed $1 in $report: '$2'"
  echo "$1 $2"
}

status=0
for corner in slow fast; do
  report="$dir/sta_layout_$corner.rpt"
  [ -s "$report" ] || fail "missing report $report"
  ! grep -E '^(Error|Warning)' "$report" || fail "$report has errors or warnings"
  for name in SLACK CHECKS BOUNDED_PATH PORT_PATHS SETUP_DETAIL HOLD_DETAIL POWER LAYOUT; do
    grep -q "^$name end\$" "$report" || fail "missing section $name in $report"
  done
  for key in "worst slack max" "worst slack min" "tns max" "tns min"; do
    value=$(section SLACK | awk -v key="$key" 'index($0, key " ") == 1 {print $NF}')
    figure "$corner $key" "$value"
    [[ "$key" == worst* && "$value" == -* ]] && status=1
  done
  section SETUP_DETAIL | grep -q 'clock network delay (propagated)' \
    && ! section SETUP_DETAIL | grep -q '(ideal)' || fail "clk_i is not propagated in $report"
  for role in setup hold; do
    section CHECKS | grep -q "^PATH $role " || fail "no $role check in $report"
  done
  for reset in por core; do
    for role in recovery removal; do
      line=$(section CHECKS | grep "^PATH $role u_reset_ctrl\.u_${reset}_sync\.")
      [ -n "$line" ] || fail "${reset}_rst_n has no $role check in $report"
      echo "$corner ${reset}_rst_n $role slack ${line##* }"
    done
  done
  for pin in $bounded_pins; do
    slack=$(section BOUNDED_PATH | awk -v pin="$pin" '/^Startpoint: / {on = $2 == pin}
      on && /[0-9] +max_delay$/ {bound = 1} on && bound && /slack \(MET\)/ {print $1; exit}')
    [ -n "$slack" ] || fail "$pin to p0_oe_o does not meet its max_delay in $report"
    figure "$corner $pin to p0_oe_o max_delay met, slack" "$slack"
  done
  # IN port flop port_to_d a setup b clock_latency c total d; OUT flop clock_latency a total b.
  worst_in=
  for pin in $latency_pins; do
    lines=$(section PORT_PATHS | awk -v pin="$pin" '$1 == "IN" && $2 == pin')
    [ "$(printf '%s\n' "$lines" | grep -c .)" = 1 ] \
      || fail "$pin does not reach exactly one flop in $report: '$lines'"
    flop=$(echo "$lines" | awk '{print $3}')
    [[ "$flop" =~ (^|\.)u_bus_sync\.stage_q\[[0-9]+\] ]] \
      || fail "$pin reaches $flop, not a first synchronizer stage, in $report"
    total=$(echo "$lines" | awk '$10 == "total" {print $11}')
    figure "$corner $pin to its first synchronizer flop, with setup, less clock latency" "$total"
    worst_in=$(awk -v a="$worst_in" -v b="$total" 'BEGIN {print (a == "" || b > a) ? b : a}')
  done
  worst_out=
  for flop in $drive_flops; do
    lines=$(section PORT_PATHS | grep -E "^OUT ([^ ]*\.)?${flop//./\\.}(\\\$[^ ]*)? ")
    [ "$(printf '%s\n' "$lines" | grep -c .)" = 1 ] \
      || fail "no single path from $flop to p0_oe_o in $report: '$lines'"
    total=$(echo "$lines" | awk '$5 == "total" {print $6}')
    figure "$corner $flop clock to p0_oe_o" "$total"
    worst_out=$(awk -v a="$worst_out" -v b="$total" 'BEGIN {print (a == "" || b > a) ? b : a}')
  done
  out_count=$(section PORT_PATHS | grep -c '^OUT ')
  [ "$out_count" -eq "$(echo $drive_flops | wc -w)" ] \
    || fail "$out_count flops reach p0_oe_o in $report, expected the drive flops $drive_flops"
  sum=$(awk -v a="$worst_in" -v b="$worst_out" 'BEGIN {printf "%.3f", a + b}')
  figure "$corner read-latency port paths, input + output" "$sum"
  awk -v s="$sum" -v b="$port_budget" 'BEGIN {exit !(s <= b)}' \
    || fail "$corner port paths $worst_in + $worst_out = $sum ns exceed one clk_i period ($port_budget ns)"
  if [ $corner = slow ]; then
    watts=$(section POWER | awk '$1 == "Total" {print $5; exit}')
    [[ "$watts" =~ ^[0-9.]+e[-+][0-9]+$ ]] || fail "unparsed total power in $report: '$watts'"
    figure "slow power_mw" "$(awk -v w="$watts" 'BEGIN {printf "%.3f", w * 1000}')"
    figure cells "$(section LAYOUT | awk '$1 == "cells" {print $2}')"
    found=$(section LAYOUT | awk '$1 == "macros" {print $2}')
    figure macros "$found"
    [ "$found" = "$macros" ] || fail "$report has $found SRAM macros, expected $macros"
    [ "$macros" -eq 0 ] || figure macro_area_um2 "$(section LAYOUT | awk '$1 == "macro_area_um2" {print $2}')"
    figure core_area_um2 "$(section LAYOUT | awk '$1 == "core_area_um2" {print $2}')"
    figure utilization_percent "$(section LAYOUT | awk '/^Design area/ {sub("%", "", $5); print $5}')"
    for key in unrouted_nets antenna_nets; do
      value=$(section LAYOUT | awk -v key=$key '$1 == key {print $2}')
      figure "$key" "$value"
      [ "$value" = 0 ] || status=1
    done
  fi
done

# The router's own count after its last iteration; where the router ran again (to repair
# antennas), its last run's.
metrics="$dir/logs/ihp-sg13g2/brio_ports/base/5_2_route.json"
[ -s "$metrics" ] || fail "missing report $metrics"
drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9]*' "$metrics" | awk 'END {print $NF}')
report=$metrics figure drc_violations "$drc"
[ "$drc" = 0 ] || status=1
[ $status -eq 0 ] || fail "negative slack, unrouted net, DRC or antenna violation"
