# Times the routed design at one corner with the extracted parasitics and reports the layout
# figures. Environment: RESULTS (the flow's results folder), CORNER, LIBERTY (the cells' file,
# then any macros'). Each section starts with a marker line that check_layout.sh reads.
foreach liberty $::env(LIBERTY) { read_liberty $liberty }
read_db [file join $::env(RESULTS) 6_final.odb]
read_sdc [file join $::env(RESULTS) 6_final.sdc]
read_spef [file join $::env(RESULTS) 6_final.spef]
# The reset trees are buffered now: time the release of por_rst_n and core_rst_n.
set sta_recovery_removal_checks_enabled 1
# core_rst_n also asserts at a clk_i edge on a host RST, and its fall reaches other flops' D pins
# through the cleared flops' reset-to-output arcs (the emulator's fetch request into its access
# register, say); OpenSTA leaves those arcs out by default, so they are timed here as well.
set sta_preset_clear_arcs_enabled 1

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# The launching flop's clock pin, to name a register start by its output past the clock tree.
set register_clocks [dict create]
foreach pin [all_registers -clock_pins] { dict set register_clocks [get_full_name $pin] 1 }

proc report_check_lines {min_max role count {start_pattern *}} {
  global register_clocks
  foreach path_end [find_timing_paths -path_delay $min_max -group_path_count 100000 \
                      -endpoint_path_count 1] {
    if {[$path_end check_role] ne $role} { continue }
    set names {}
    foreach pin [lreverse [[$path_end path] pins]] { lappend names [get_full_name $pin] }
    set start [lindex $names 0]
    foreach name [lrange $names 0 end-1] next [lrange $names 1 end] {
      if {[dict exists $register_clocks $name]} { set start $next; break }
    }
    if {![string match $start_pattern $start]} { continue }
    puts [format "PATH %s %s -> %s slack %.3f" $role $start [lindex $names end] \
            [expr {[$path_end slack] * 1e9}]]
    if {[incr count -1] == 0} { break }
  }
}

puts "CORNER $::env(CORNER)"
puts "SLACK begin"
report_worst_slack -max -digits 3
report_worst_slack -min -digits 3
report_tns -max -digits 3
report_tns -min -digits 3
puts "SLACK end"
# The worst endpoints of each check, start to end; recovery and removal once for por_rst_n
# and once for core_rst_n, each the output of its reset synchronizer's last flop.
puts "CHECKS begin"
report_check_lines max setup 3
report_check_lines min hold 3
foreach reset {por core} {
  report_check_lines max recovery 1 "u_reset_ctrl.u_${reset}_sync.*"
  report_check_lines min removal 1 "u_reset_ctrl.u_${reset}_sync.*"
}
puts "CHECKS end"
puts "BOUNDED_PATH begin"
# One report per pin, each its worst path; psen_ni has none where the emulator is not built.
foreach pin {rd_ni wr_ni psen_ni} {
  report_checks -path_delay max -from [get_ports $pin] -to [get_ports p0_oe_o] \
    -fields {slew capacitance fanout}
}
puts "BOUNDED_PATH end"
# Read latency at the block's ports (Bus front end, Read latency budget): the front end's
# whole-cycle count leaves one clk_i period for two port paths, each taken here from its worst
# setup path at this corner, without the ports' input and output delays. IN: rd_ni or psen_ni
# from its port to the D pin of the flop it reaches, the first stage of the bus synchronizer,
# plus that flop's setup time, less its clock latency from clk_i. OUT: each flop in p0_oe_o's
# fan-in (the drive flops), from the clk_i edge at the clk_i port through its clock latency,
# clock-to-output and the p0_oe_o gate to the port. check_layout.sh adds the worst of each.
proc ns {seconds} { return [format %.3f [expr {$seconds * 1e9}]] }
proc setup_ends {args} {
  set ends {}
  foreach path_end [find_timing_paths -path_delay max {*}$args -group_path_count 1000 \
                      -endpoint_path_count 1] {
    if {[$path_end check_role] in {setup "output setup"}} { lappend ends $path_end }
  }
  return $ends
}
puts "PORT_PATHS begin"
puts [format "period %.3f" [get_property [get_clocks clk_i] period]]
foreach port {rd_ni psen_ni} {
  foreach path_end [setup_ends -from [get_ports $port] -to [all_registers -data_pins]] {
    set data_pin [get_full_name [$path_end pin]]
    set port_arrival [[[$path_end path] start_path] arrival]
    puts [format "IN %s %s port_to_d %s setup %s clock_latency %s total %s" $port \
            [file dirname $data_pin] [ns [expr {[$path_end data_arrival_time] - $port_arrival}]] \
            [ns [$path_end margin]] [ns [$path_end target_clk_delay]] \
            [ns [expr {[$path_end data_arrival_time] - $port_arrival + [$path_end margin] \
                         - [$path_end target_clk_delay]}]]]
  }
}
foreach cell [get_fanin -to [get_ports p0_oe_o] -startpoints_only -only_cells] {
  set name [get_full_name $cell]
  if {$name eq ""} { continue }
  # The flop's clock latency, from its own data pin's setup check; the launching edge is at 0.
  set latency [[lindex [setup_ends -to $cell] 0] target_clk_delay]
  foreach path_end [setup_ends -from $cell -to [get_ports p0_oe_o]] {
    puts [format "OUT %s clock_latency %s total %s" $name [ns $latency] \
            [ns [$path_end data_arrival_time]]]
  }
}
puts "PORT_PATHS end"
puts "SETUP_DETAIL begin"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {slew fanout}
puts "SETUP_DETAIL end"
puts "HOLD_DETAIL begin"
report_checks -path_delay min -group_path_count 3 -endpoint_path_count 1 -fields {slew fanout}
puts "HOLD_DETAIL end"
puts "POWER begin"
report_power -digits 6
puts "POWER end"

# Logic cells: every instance but fillers, decaps and antenna diodes; macros: the SRAM banks.
set cells 0
set macros 0
set macro_area 0.0
set unrouted 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE"} { incr cells }
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set core [$block getCoreArea]
puts "LAYOUT begin"
puts "cells $cells"
puts "macros $macros"
puts [format "macro_area_um2 %.1f" $macro_area]
puts [format "core_area_um2 %.1f" [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]
report_design_area
puts "unrouted_nets $unrouted"
puts "antenna_nets [check_antennas]"
puts "LAYOUT end"
