Clocking and reset
==================

One clock
---------

``clk_i`` (96 MHz, T = 10.42 ns) clocks every flop, and, with the program-memory emulator,
every SRAM macro (its A_CLK, *Program-memory emulator*, SRAM bank). There is no derived
clock, no clock gating and no latch. Every flop has the active-low asynchronous reset of its
domain and none relies on an initial value. Slower activity is expressed as one-cycle
enables (the ticks below), never as a clock.

Asynchronous inputs
-------------------

Every input except ``clk_i`` and ``rst_ni`` passes through ``brio_sync``, a chain of
``CFG.sync_stages`` (2 or 3) flops per bit, and nothing else samples a pin. Each instance
resets to its input's idle level, so reset release alone never looks like an edge or a
strobe.

=============================  ===========  ===================================================
input                          reset value  why
=============================  ===========  ===================================================
``ale_i``                      0            ALE idles low between pulses; a qualified fall must
                                            first see ALE high
``rd_ni``, ``wr_ni``           1            strobes idle high; reset never makes a strobe
``p0_ad_i``, ``p2_a_i``        FFh          the bus floats high on its pull-ups
``rst_host_i``                 0            RST idles low
``xtal_i``                     1            with the edge detector's history also at 1, the
                                            first counted edge is a real low-to-high transition
``pin_i``                      FFh          released pins read high
``t0_i`` .. ``t2ex_i``         1            counter inputs count falling edges; idle high
``gate0_i``, ``gate1_i``       1            INT0/INT1 are active low
``rxd_i``                      1            serial line idles at mark
=============================  ===========  ===================================================

The same rule holds inside the units: every edge detector's history register resets so
that the first sample after reset cannot form an edge.

Latency of a synchronized level. A pin change is first caught by the clk_i edge that
follows it, up to one period later (the *sampling phase*; a metastable first flop
resolving to the old level moves the capture to the next edge, which is still within
about one period of the pin change). The level then appears at the chain's output
``sync_stages - 1`` edges after that first capture.

Multi-bit buses
---------------

``p0_ad_i`` and ``p2_a_i`` are synchronized bit by bit. Independent synchronizers may tear
a word whose bits change near a sampling edge, because each bit may resolve to its old or
new value. The block therefore uses the synchronized buses only at instants where every
bit has been stable at the pins for several clk_i periods before the capturing edge and
stays stable for several periods after it:

Figures at 12 MHz; T = clk_i period, m = ``min_strobe``.

===================  ===========================  ====================  =======================
use                  capturing edge               stable before it      stable after it
===================  ===========================  ====================  =======================
address at ALE fall  0 .. 1 T after ALE falls     tAVLL >= 43 ns        tLLAX - T >= 37 ns
write data           m .. m + 1 T after WR falls  tQVWX + m T >= 44 ns  tWLWH + tWHQX - (m + 1)
                                                                        T >= 380 ns
===================  ===========================  ====================  =======================

Every bit's first flop therefore sees a settled input with its setup and hold met, all
bits are captured from the same pin word, and the synchronized word equals it. The
figures and their source are in *Bus front end*, Margin at 12 MHz.

Resets
------

Two domains::

   rst_ni ---+------------------------------------------> brio_rst_sync --> por_rst_n
             |                                            (clear_i = 0)
             |
             +------------------------------------------> brio_rst_sync --> core_rst_n
                                                                ^ clear_i
   rst_host_i --> brio_sync --> host RST detector --------------+
                  (power-on     (counts osc edge      detection OR request
                   domain)       pulses)

- **Power-on domain** (``por_rst_n``): every brio_sync, the xtal_i edge detector and the
  host RST detector; with the extension units, the reset supervisor's registers and the
  program-memory emulator's (table below). Reset by ``rst_ni`` alone: asynchronous
  assertion, synchronous release through brio_rst_sync.
- **Core domain** (``core_rst_n``): every other register and state machine, including the
  strobe filters, the bus front end, the phase counter and all SFRs. Its brio_rst_sync has
  ``rst_ni`` alone on its asynchronous reset, so ``rst_ni`` asserts the core reset
  asynchronously. The host RST detector enters as the chain's synchronous clear
  (``clear_i``): the detection, and the request flop after it, empty the chain at the next
  clk_i edge, so the core reset asserts in the clk_i cycle after the detection. Release is
  synchronous either way, ``sync_stages`` edges after ``rst_ni`` rises or the clear drops.
  brio_rst_sync is ``sync_stages`` flops deep.

Which state sits in which domain, release-2 units included (a unit that is not built has
no state):

+--------------------------------------+-------------+---------------------------------------+
| state                                | domain      | why                                   |
+======================================+=============+=======================================+
| every brio_sync, the xtal_i edge     | power-on    | they time the host RST; a core reset  |
| detector, the host RST detector      |             | must not stop them                    |
+--------------------------------------+-------------+---------------------------------------+
| reset supervisor: registers 90h-94h, | power-on    | it drives the host RST and records    |
| timers, watchdog, reset cause        |             | its cause: both survive the reset     |
|                                      |             | they cause (*Reset supervisor*)       |
+--------------------------------------+-------------+---------------------------------------+
| program-memory emulator: PMCTL, the  | power-on    | a host loads code, enables the        |
| pointer, the read buffer, the        |             | emulator and resets into it; a host   |
| pending write and prefetch, the      |             | RST must leave them (*Program-memory  |
| self-test engine and its results,    |             | emulator*, Reset domains)             |
| the port arbiter                     |             |                                       |
+--------------------------------------+-------------+---------------------------------------+
| program-memory emulator: the fetch   | core        | a host RST cuts a fetch at once and   |
| state machine, the fetch drive and   |             | drops ``p0_oe_o``, as it ends a read  |
| select flops, the fetch data         |             |                                       |
| register; the PSEN filter in the bus |             |                                       |
| front end                            |             |                                       |
+--------------------------------------+-------------+---------------------------------------+
| SRAM contents (the macros)           | none        | not reset; undefined after power-on   |
+--------------------------------------+-------------+---------------------------------------+
| port extensions: PSEL, PM1, PM0,     | core        | a host RST returns every pin to       |
| PCMSK, PCPATn, PCIF, PCIE; each      |             | quasi-bidirectional mode with         |
| port's pull-up window and output     |             | ``pin_pu_o`` 0 and its latch at FFh   |
| flops in brio_qport                  |             | (*Ports*, Extension registers,        |
|                                      |             | A0h-AFh)                              |
+--------------------------------------+-------------+---------------------------------------+
| the identification registers         | --          | constants, no flops                   |
+--------------------------------------+-------------+---------------------------------------+
| every other register and state       | core        | release 1                             |
| machine                              |             |                                       |
+--------------------------------------+-------------+---------------------------------------+

A unit in the power-on domain that reads core state (the supervisor watches the core
reset, the emulator's registers serve the core-domain fetch path) takes both resets, as
``brio_rstsup`` and ``brio_pmem`` do.

No logic sits on the path from the reset pin: the request is a flop on ``clk_i``, so it can
use the synchronous clear and needs no gate in front of an asynchronous reset, which could
glitch.

Host RST. The detector counts the power-on domain's *osc edge pulse* (``osc_edge`` of
brio_timebase: synchronized xtal_i high while the edge detector's history is low), not the
tick struct's ``osc``. The pulse is combinational and comes one clk_i cycle before ``osc``;
``osc`` is a core-domain flop, held at 0 by the very reset the detector causes, while the
pulse keeps coming. The count runs while the synchronized ``rst_host_i`` is high and restarts
from zero at any low sample; a pulse in the cycle of the first low sample does not count.
The 24th pulse with RST high (two machine cycles of the host) is the *detection*. The
detection and the request flop that it sets empty the core chain at the end of the
detection's cycle, so the core reset asserts in the next cycle; the request holds it while
RST stays high. When RST falls, the request drops after the first low sample and the core
reset releases ``sync_stages`` edges later; release needs no xtal_i edge.

Host RST timing, exact to the cycle. E is the first clk_i edge that samples the 24th
counted xtal_i rise high, F the first edge that samples the RST fall low, s =
``sync_stages``; cycle k is the clk_i cycle that begins at edge k:

======================================  ===============================  ===============
event                                   clk_i edge or cycle              s = 2
======================================  ===============================  ===============
24th counted xtal_i rise at the pin     0 to 1 T before edge E           -
osc edge pulse of that rise             cycle E + s - 1                  E + 1
detection: 24th pulse, RST still high   cycle E + s - 1                  E + 1
first cycle of core reset               cycle E + s (``core_rst_n`` low  E + 2
                                        from edge E + s)
RST falls at the pin                    0 to 1 T before edge F           -
first low sample at the detector        cycle F + s - 1                  F + 1
request drops                           edge F + s                       F + 2
first cycle out of core reset           cycle F + 2s (``core_rst_n``     F + 4
                                        high from edge F + 2s)
first osc tick after the release        the first osc edge pulse in      -
                                        cycle F + 2s or later, one
                                        cycle after that pulse
======================================  ===============================  ===============

In time, the core reset asserts s to s + 1 clk_i periods after the 24th counted xtal_i
rise, in the cycle in which that rise's ``osc`` tick would have started (it never reaches
the core), and releases 2s to 2s + 1 periods after RST falls. An osc edge pulse in the last
cycle of core reset, cycle F + 2s - 1, makes no tick: the tick flops are still held at the
release edge. The first tick after the release starts S1P1.

What a RST pulse does, by the table above (T = one clk_i period). The reset bound is the
requirements' two machine cycles (24 oscillator periods) to within the one clk_i period with
which an asynchronous pin is sampled. A pulse holds 24 xtal_i rises whenever it lasts 24
oscillator periods or more, and may when it lasts over 23, by its phase against the xtal_i
edges; sampling RST and xtal_i on clk_i edges moves each bound by up to T. At 12, 6 and
1.2 MHz, whose oscillator periods are whole numbers of clk_i periods, the bounds stay at 23
and 24 periods: a pulse of 23 periods or less does nothing, one of 24 or more resets.

=========================================  ======================================================
RST high for                               effect
=========================================  ======================================================
24 oscillator periods + T or more          core reset, held while RST is high
fewer than 23 oscillator periods - T       nothing
from 23 periods - T up to 24 periods + T   depends on the pulse's phase against the xtal_i and
                                           clk_i edges
any time, with xtal_i stopped              nothing: without ticks the pulse cannot be timed. A
                                           core reset already asserted still releases when RST
                                           falls.
=========================================  ======================================================

The RST detector itself is in the power-on domain, so it keeps counting across the core
reset it causes. During a core reset, outputs take their reset values at once
(``p0_oe_o`` low, ``pin_o`` released, ``pin_pu_o`` 0, ``txd_o`` high, ``rxd_oe_o`` low,
``irq_no`` high), and a write whose WR interval is cut by the reset is never committed.

xtal_i sampling
---------------

A rising edge of the synchronized ``xtal_i`` is one oscillator tick. There is no filter on
xtal_i, so each high and each low phase must be caught cleanly by at least one clk_i
edge:

- **Requirement**: xtal_i high time and low time each at least 2 clk_i periods
  (20.8 ns), with clean monotonic edges. A 12 MHz oscillator at 40/60 duty has a shortest
  phase of 33 ns, 12 ns above the limit. A glitch or a shorter phase is outside the
  specification and may add or lose a tick.
- **Latency**: the osc tick is a one-cycle pulse that starts at the
  (``sync_stages`` + 1)-th clk_i edge counted from, and including, the first edge that
  samples the new high level: ``sync_stages`` edges through the synchronizer and 1 for
  the edge detector, plus the sampling phase of up to one period before the first edge.
  In time: between ``sync_stages`` and ``sync_stages`` + 1 periods after the pin edge. The
  latency is the same for every edge, so intervals between ticks equal intervals between
  xtal_i edges to within one clk_i period.

Time base
---------

brio_timebase turns the osc ticks into the tick struct (``brio_tick_t``), a bundle of
one-cycle enables that every peripheral uses instead of a clock:

=========  ===================================================================================
field      meaning
=========  ===================================================================================
``osc``    high for one clk_i cycle per synchronized xtal_i rising edge: an oscillator period
           begins
``phase``  0..11 = S1P1, S1P2, S2P1 .. S6P2 of the oscillator period now running; advances by
           one (11 wraps to 0) in the cycle of each ``osc``
``state``  high together with ``osc`` when the new phase is even (P1 of a state): every second
           oscillator period
``mc``     high together with ``osc`` when the new phase is 0 (S1P1): the machine-cycle tick,
           every twelfth ``osc``
=========  ===================================================================================

All four fields are registered and change at the same clk_i edge: in the cycle in which
``osc`` is high, ``phase`` already holds the new period's value. The phase counter is in
the core domain and resets to 11 (S6P2), so the first osc tick after core reset release
starts S1P1 and carries ``state`` and ``mc``. The block's S1P1 has no fixed relation to
the host's own S1P1; the block does not align to the host's ALE, and only counts matter
to the peripherals.

Ticks after a core reset release, 12 MHz host, ``sync_stages`` = 2 (``#`` = one-cycle
pulse)::

   clk_i cycle     0   4   8   12  16  20  24  28  32  36
                   |...|...|...|...|...|...|...|...|...|...
   xtal_i (pin)    __/~~~\___/~~~\___/~~~\___/~~~\___/~~~\_
   synchronized    ____/~~~\___/~~~\___/~~~\___/~~~\___/~~~
   osc             _____#_______#_______#_______#_______#__
   state           _____#_______________#_______________#__
   mc              _____#__________________________________
   phase           11   |0      |1      |2      |3      |4

No drift. Each osc tick is one counted xtal_i edge: no edge is lost (the 2-period
minimum phase guarantees a sample in each phase) and none is doubled (one edge detector
fires once per low-to-high transition of the synchronized signal). State and
machine-cycle ticks are exact divisions of that count, so a timer counts whole machine
cycles of the host oscillator for as long as it runs, with an error that never
accumulates beyond the one-period sampling jitter of a single edge.

When xtal_i stops, the ticks stop: the timers and the serial port freeze where they are,
and resume from the same state on the next edge. The bus front end needs no tick and keeps
answering.
