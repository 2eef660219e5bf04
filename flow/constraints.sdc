# brio-ports timing constraints: one clock, clk_i at 96 MHz. Every other input is asynchronous
# to it and lands on a brio_sync first stage (rst_ni on the reset synchronizers); every output
# but p0_oe_o comes straight from a flop (or is a constant where its unit is not built).
current_design brio_ports

set clk_period 10.416
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Clock quality. Setup: up to 150 ps of cycle-to-cycle jitter from the 96 MHz source, plus
# 150 ps for the difference between the flow's parasitics and sign-off extraction; before
# the clock tree exists it also stands for the tree's skew. Hold: launch and capture share
# one edge, so jitter cancels, and 100 ps covers the extraction difference and the on-chip
# variation that the corner libraries do not model.
set_clock_uncertainty -setup 0.30 [get_clocks clk_i]
set_clock_uncertainty -hold 0.10 [get_clocks clk_i]
# Slew at the flops' clock pins while the clock is ideal, that of a buffered tree's last
# stage; and the clock pad's slew into the tree's root once the tree is built.
set_clock_transition 0.15 [get_clocks clk_i]
set_input_transition 0.15 [get_ports clk_i]
# No set_propagated_clock here: the flow's clock tree synthesis propagates clk_i and every
# later stage keeps it so, while the stages before the tree need the ideal clock.

# The pads and the board sit outside the block. Each side of a port path gets 20 percent of
# the period for them, leaving the rest to the block's own port-to-flop or flop-to-port path.
set io_budget [expr {$clk_period * 0.2}]

# Port environment. The pad cells are not in the standard-cell libraries, so the platform's
# synthesis driver model (sg13g2_buf_4) stands in for a pad's core-side output, and every
# output carries 50 fF: the largest core-side input of the sg13g2 pad cells (c2p of the
# 4 mA output pad, 37 fF) plus a short wire.
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.05 [all_outputs]

# Host bus. ALE, AD7..0, A15..8, RD, WR and PSEN have no phase relation to clk_i; the delay
# bounds the pad-to-first-stage path, whose spread across the AD/A bits the bus chapter's
# margins of 37 ns and more absorb. PSEN is unused where the emulator is not built.
set_input_delay $io_budget -clock clk_i [get_ports {ale_i p0_ad_i* p2_a_i* rd_ni wr_ni psen_ni}]
# Host RST, the host oscillator and the reset push-button are sampled as data by their
# synchronizers, like the bus.
set_input_delay $io_budget -clock clk_i [get_ports {rst_host_i xtal_i pb_ni}]
# Port pins and peripheral inputs change at program or line rate, far below clk_i, and are
# sampled through brio_sync like the bus.
set_input_delay $io_budget -clock clk_i \
  [get_ports {pin_i* t0_i t1_i t2_i t2ex_i gate0_i gate1_i rxd_i}]
# Power-on reset: the same budget, so that no port is left without a delay; the exception
# below then takes its path out of timing.
set_input_delay $io_budget -clock clk_i [get_ports rst_ni]

# P0 data and enable to the P0 pad's tri-state buffer: the host needs the data 252 ns after
# RD falls (tRLDV at 12 MHz), so one period from the launching flop is ample.
set_output_delay $io_budget -clock clk_i [get_ports {p0_ad_o* p0_oe_o}]
# Port latches and strong pull-ups, serial outputs and the interrupt request: flops whose
# consumers sample them at machine-cycle or bit rate; the serial edges must stay within one
# period of ideal. pin_pu_o is a constant 0 where the port modes are not built.
set_output_delay $io_budget -clock clk_i \
  [get_ports {pin_o* pin_pu_o* txd_o rxd_o rxd_oe_o irq_no}]
# The supervisor's host RST drive is a flop held for many oscillator periods.
set_output_delay $io_budget -clock clk_i [get_ports rst_host_o]

# rst_ni only clears the reset synchronizers' flops and is released through them, so its
# arrival against clk_i is not a timed path (the release is resynchronized by design).
set_false_path -from [get_ports rst_ni]
# The synchronized resets por_rst_n and core_rst_n leave reset-synchronizer flops clocked by
# clk_i, so their release is timed as recovery and removal at every flop's asynchronous pin.
# core_rst_n's synchronous assertion on a host RST reaches other flops' D pins through the
# cleared flops' reset-to-output arcs, which the layout's timing (sta_layout.tcl) enables, as
# the timer leaves them out by default. The pre-placement timing turns these checks off, the
# reset trees being unbuffered there; the layout times them from placement on.

# p0_oe_o is the read drive flop gated by the raw rd_ni, wr_ni and psen_ni, and with the
# emulator also its fetch drive flop gated by the same pins, so P0 releases within a gate
# delay of RD or PSEN rising or WR falling, with no clk_i edge in the path. The host allows
# 97 ns after RD rises (tRHDZ at 12 MHz) and 63 ns after PSEN rises (tPXIZ). The bound is pin
# to pin and includes the pad budgets of both sides and the setup uncertainty (6.0 - 2 x 2.08 -
# 0.30 = 1.53 ns inside the block), which keeps the gate and its wires next to the pads and far
# below the one period the specification allows.
set_max_delay 6.0 -from [get_ports {rd_ni wr_ni psen_ni}] -to [get_ports p0_oe_o]

# The emulator's SRAM macros (brio_sram_1p), where built: a read's data leaves A_DOUT up to
# 9.1 ns after the access edge at the slow corner, and is captured at the second edge after it
# by registers enabled only then; the cycle between presents no access, so A_DOUT holds
# (SRAM bank: two-cycle read). Setup is checked at that second edge, hold at the access edge.
# Their inputs' hold times (0.5 to 1.4 ns, steep in the input slew) exceed a flop's
# clock-to-output delay, and the flow repairs hold on estimated and global-route parasitics; in
# a trial layout the routed paths into a macro then missed hold by 0.13 ns. So paths captured
# at a macro's clock pin carry 0.25 ns more hold uncertainty than the rest, which the repair
# meets and the routed design is checked against.
set sram_macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_1P_*"]
if {[llength $sram_macros] > 0} {
  set sram_dout [get_pins -of_objects $sram_macros -filter "direction == output"]
  set_multicycle_path -setup 2 -through $sram_dout
  set_multicycle_path -hold 1 -through $sram_dout
  set_clock_uncertainty -hold 0.35 [get_pins -of_objects $sram_macros -filter "lib_pin_name == A_CLK"]
}
