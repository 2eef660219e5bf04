Targets
=======

The requirements set three measurable targets and a clock target for the layout. The
figures in the table are the requirements'; the only results recorded here are those of the
layout and gate-level runs at the end, each with its make target and commit. A target that
is missed is not rewritten from the result: it stays as stated, and the miss is recorded
with its reason.

+--------------------------+----------------------------------------------+-----------------------+
| target                   | how it is measured                           | where                 |
+==========================+==============================================+=======================+
| Read latency at most 8   | On every read of every top-level run the bus | ``make test``:        |
| clk_i cycles (83 ns),    | monitor measures from the ``rd_ni`` fall at  | ``bus_rates`` (1.2, 6 |
| under one state (two     | the block's pin to the first instant at      | and 12 MHz, default   |
| oscillator periods, 167  | which ``p0_oe_o`` is high, and fails above   | and slowest legal     |
| ns at 12 MHz)            | its configuration's whole-cycle budget s + m | configurations) and   |
|                          | + 1 (at most 7; the eighth cycle is the port |                       |
|                          | paths', timed on the routed design by ``make |                       |
|                          | pnr``); ``p0_ad_o`` must then hold           |                       |
|                          | the byte the host samples, unchanged while   | every other top-level |
|                          | driven. Each run prints its worst latency    | run                   |
|                          | per host rate in clk_i cycles and ns         |                       |
|                          | (``READ_LATENCY``); ``make test`` prints the |                       |
|                          | worst per configuration and rate over all    |                       |
|                          | runs.                                        |                       |
+--------------------------+----------------------------------------------+-----------------------+
| Timer 0 in mode 1,       | Timer 0 in mode 1 as a timer, started near   | ``make test``:        |
| reloaded with 65536 -    | overflow, with TR0, EA and ET0 set. In each  | ``timer0_50000``      |
| 50000, overflows exactly | overflow machine cycle the bench reloads TL0 |                       |
| every 50,000 machine     | with B0h by a MOVX write scheduled from the  |                       |
| cycles (600,000 xtal_i   | reference model's prediction of the          |                       |
| periods) over three      | overflow, then writes TH0 = 3Ch before TL0   |                       |
| overflows                | next carries, and clears TF0. It timestamps  |                       |
|                          | each TF0 set by the fall of ``irq_no`` and   |                       |
|                          | counts its own xtal_i rising edges between   |                       |
|                          | consecutive sets: each of the three          |                       |
|                          | intervals between four sets must be exactly  |                       |
|                          | 600,000 periods. The run prints them         |                       |
|                          | (``TARGET``).                                |                       |
+--------------------------+----------------------------------------------+-----------------------+
| Serial mode 2 bit period | At an oscillator frequency that is not a     | ``make test``:        |
| of 64 oscillator periods | divisor of 96 MHz, 11.059 MHz (the bench     | ``uart_mode2_period`` |
| (SMOD = 0) and 32 (SMOD  | sets whole kHz), the bench sends seven mode  |                       |
| = 1); each edge within   | 2 frames with SMOD = 0 and seven with SMOD = |                       |
| one clk_i period of      | 1 and timestamps every ``txd_o`` edge and    |                       |
| ideal                    | every xtal_i rising edge. The ideal grid is  |                       |
|                          | counted from the bench's own xtal_i edges:   |                       |
|                          | an edge at bit boundary k lies ideally 64 k  |                       |
|                          | (or 32 k) periods after the frame's first    |                       |
|                          | edge. Each measured interval from the        |                       |
|                          | frame's first edge must match the grid       |                       |
|                          | within one clk_i period; the run prints the  |                       |
|                          | largest error (``TARGET``).                  |                       |
+--------------------------+----------------------------------------------+-----------------------+
| IHP SG13G2, one clock    | The stock OpenROAD flow with the project's   | ``make synth``        |
| ``clk_i`` at 96 MHz,     | constraints: every port has a delay, the     | (pre-placement        |
| slow and fast corners,   | ``rd_ni``/``wr_ni`` to ``p0_oe_o`` path is   | timing, an early      |
| delays on every port: no | bound to less than one clk_i period, and the | look) and ``make      |
| negative setup or hold   | clock carries uncertainty and a transition.  | pnr`` (the release    |
| slack, every net routed, | ``make synth`` times the synthesized netlist | figure), both outside |
| no router DRC violation  | before placement (data pins only; recovery   | CI                    |
|                          | and removal wait for the buffered reset      |                       |
|                          | trees). ``make pnr`` takes the default       |                       |
|                          | configuration through floorplan, placement,  |                       |
|                          | clock tree, routing and fill, then times the |                       |
|                          | routed design with its extracted parasitics  |                       |
|                          | at both corners: setup, hold (reset-to-output|                       |
|                          | arcs included, so the core reset's assertion |                       |
|                          | on a host RST is timed), and recovery and    |                       |
|                          | removal of ``por_rst_n`` and ``core_rst_n``; |                       |
|                          | also the read-latency port paths (RD or PSEN |                       |
|                          | to its first synchronizer flop, the drive    |                       |
|                          | flops to ``p0_oe_o``), which together must   |                       |
|                          | stay within one clk_i period. A short script |                       |
|                          | prints the figures and fails on a negative   |                       |
|                          | slack, an ideal clock, the bound missed, the |                       |
|                          | port paths over the period, an unrouted net, |                       |
|                          | a DRC or antenna violation, or a missing     |                       |
|                          | report.                                      |                       |
+--------------------------+----------------------------------------------+-----------------------+

The first three targets are checked inside the normal test run, with assertions on. A run
that measures a target prints the measured value in a ``TARGET`` or ``READ_LATENCY`` line of
its log beside the verdict, and ``make test`` gathers these lines after the results, so the
log records the figure and not just the verdict.

Layout and gate-level results
-----------------------------

``make pnr NUM_CORES=3`` of the default configuration at commit d4c7dea and of the one-bank
emulator (``FLOW_CFG=pmem``) at commit 05ce643, each routed design timed again with
``flow/sta_layout.tcl`` of commit a1ce475 (``flow/check_layout.sh`` reads the figures from the
routed design's reports). The synthesized netlists of the final tree are identical to these
two. Figures are slow / fast corner, in ns:

+--------------------------------------------+---------------------+---------------------+
| figure                                     | default             | emulator, one bank  |
+============================================+=====================+=====================+
| worst setup slack                          | 0.881 / 1.262       | 0.689 / 1.188       |
+--------------------------------------------+---------------------+---------------------+
| worst hold slack                           | 0.195 / 0.022       | 0.550 / 0.100       |
+--------------------------------------------+---------------------+---------------------+
| total negative slack, setup and hold       | 0 / 0               | 0 / 0               |
+--------------------------------------------+---------------------+---------------------+
| ``por_rst_n`` recovery, removal slack      | 7.453, 0.569 /      | 6.765, 0.831 /      |
|                                            | 8.998, 0.167        | 8.742, 0.255        |
+--------------------------------------------+---------------------+---------------------+
| ``core_rst_n`` recovery, removal slack     | 6.879, 0.439 /      | 6.849, 0.923 /      |
|                                            | 8.756, 0.116        | 8.746, 0.310        |
+--------------------------------------------+---------------------+---------------------+
| ``rd_ni``, ``wr_ni`` (, ``psen_ni``) to    | 0.88, 0.94 /        | 0.72, 0.91, 0.69 /  |
| ``p0_oe_o`` (6.0 ns bound) slack           | 1.26, 1.29          | 1.20, 1.28, 1.19    |
+--------------------------------------------+---------------------+---------------------+
| read-latency port paths: input side (RD,   | -0.148 + 1.280 =    | -0.305 + 1.656 =    |
| PSEN to the first synchronizer flop, with  | 1.132 /             | 1.371 /             |
| setup, less clock latency) + drive flop to | -0.106 + 0.572 =    | -0.219 + 0.765 =    |
| ``p0_oe_o``, against 10.416                | 0.466               | 0.556               |
+--------------------------------------------+---------------------+---------------------+
| total power at the default activity, mW    | 2.859               | 4.501               |
+--------------------------------------------+---------------------+---------------------+

Both corners use the flow's extracted parasitics of the routed design and the propagated clock,
with 0.30 ns setup and 0.10 ns hold uncertainty (0.35 ns hold at the SRAM macro's clock pin).
Default: 2,100 cells (fillers, decaps and antenna diodes not counted), a core of 85,921 um2 at
44 percent utilization. Emulator: 3,812 cells, 586 of them hold buffers, and the macro in a
299,714 um2 core at 71 percent; its hold into the macro is met with a 0.20 ns hold-repair
margin (``HOLD_SLACK_MARGIN`` in ``flow/config_pmem.mk``), after two earlier layouts without
it missed by 0.13 and 0.081 ns. Both: every net routed, 0 router DRC violations after the last
iteration and 0 antenna violations.

``make gates`` on the netlists of the default layout of d4c7dea (the synthesized
``1_2_yosys.v`` and the routed ``6_final.v``; a netlist build leaves out the checks that read
internal nets), with the same results as on the earlier layouts of d3e6b8e, 790fd0c and
5d62d0d:

+----------------------------------------------------+-------------+-------------+
| run                                                | synthesized | routed      |
+====================================================+=============+=============+
| Icarus Verilog 13 with the IHP cell models, from   | PASS        | PASS        |
| X: ``tests/gates/tb_gates.sv`` at 12 MHz           |             |             |
+----------------------------------------------------+-------------+-------------+
| the same at 1.2 MHz                                | PASS        | PASS        |
+----------------------------------------------------+-------------+-------------+
| Verilator with the cells' Liberty functions,       | 11 passed   | 11 passed   |
| two-state: the 11 top-level runs of                |             |             |
| ``tests/gates/netlist_tests.txt``                  |             |             |
+----------------------------------------------------+-------------+-------------+

``tb_gates`` starts the netlist from X, with no initial values and no random state, and drives
only rst_ni low; from the release on every output must be known at every clk_i cycle. A plain
host then reads every offset from 00h to 50h (each byte must be known), checks the reset values
of P1, TCON, TMOD, TL0, TH0, SCON, T2CON and an unused offset, writes P1 and TMOD and reads them
back, and holds the host RST for 30 oscillator periods, after which P1 and TMOD read their reset
values again.

The top-level bench does not build in Icarus Verilog 13: it rejects unpacked structs, assignment
patterns with member names (also in the package), ``inside``, unpacked array parameters and the
process class, used across the bench, the model and the monitors. The top-level tests therefore
run on the netlists in Verilator, whose two-state model cannot show X: that is a functional
check of the netlist with the same bench, model and monitors, not a run from X. A netlist has no
internal nets, so its build (``TB_NETLIST``) leaves out the monitor that compares Timer 2's
overflow, RCLK and TCLK with the model each cycle and the count of Timer 1 overflow pulses;
``timer2_baud``, ``timer2_reset``, ``timer2_absent``, ``timer01_modes``, ``timer0_mode3`` and
``t01_absent`` fail at once there and are not in the list.
