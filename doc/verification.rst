Verification
============

Status: this is the plan, brought in line with the benches, harnesses and targets as built.
The test lists in ``tests/cases/`` are the authority for what runs, one run per line; the
results are in the logs of ``make test``, ``make elab``, ``make formal`` and ``make coverage``,
and the README gives each figure with the target that measured it. Only the *Formal* section
below records results.

=====================  ========================================================  ============
target                 what it runs                                              in CI
=====================  ========================================================  ============
``make lint``          Verilator ``-Wall`` and slang on eleven configurations,   yes
                       the Verible format check
``make test``          every run of the test lists and the sigrok-cli check,     yes
                       on benches built with coverage (below)
``make elab``          the crossed configuration sets of *Configurations*        yes
                       through ``read_slang``, and the range refusals
``make formal``        66 SymbiYosys tasks over the units (*Formal*)             yes
``make coverage``      ``make test``, then the merged data against the targets   yes
                       (*Coverage*)
``make synth``         synthesis of the default top in the OpenROAD flow and     no
                       its pre-placement timing at the slow and fast corners
``make mutants``       the deliberate test bugs of *Mutants*, each on a copy     no
``make pnr``           the stock OpenROAD flow to the routed layout (*Targets*)  no
``make gates``         the synthesized and routed netlists from X (*Targets*)    no
=====================  ========================================================  ============

Principles
----------

- Module-based SystemVerilog benches built from tasks; no UVM and no imitation of it.
- Expected values come from the reference model, or from a unit bench's own model, written
  from this specification independently of the RTL; never from the RTL.
- Every test is self-checking, prints ``PASS <name>`` or ``FAIL <name>: reason`` and ends
  with ``$finish``. A failing check calls ``$error``. A cycle watchdog in every bench ends a
  hung test as a FAIL.
- Assertions are on in every run (Verilator ``--assert``): the concurrent assertions at the
  end of every module and the bench's own.
- Random stimulus uses ``$urandom`` seeded once per run from the seed on its line of the
  test list (``+SEED``); the seed is printed with the result so a failure can be rerun
  exactly.
- Every run starts from a random initial state: Verilator builds with
  ``--x-initial unique --x-assign unique`` and runs with ``+verilator+rand+reset+2`` and
  ``+verilator+seed+<seed>``, so no flop's value before reset is assumed.
- A check that cannot run fails; nothing is skipped silently.
- A failing run named in ``tests/cases/known_issues.txt`` is reported as KNOWN and does not
  fail ``make test``; each such run stands in the known-issues list with its reason.
- Every bench is built with Verilator ``--coverage-line --coverage-user`` and
  ``+define+TB_COVERAGE`` (which adds ``tb_coverage`` to ``tb_top``), so one build serves
  ``make test`` and ``make coverage``: each run of ``make test`` writes its own data file into
  ``build/coverage``.

Benches
-------

+----------------------------+------------------------------------------------------------------+
| bench                      | what it checks                                                   |
+============================+==================================================================+
| ``tb_strobe_filter``       | six filters on one input, ``min_strobe`` 2, 3 and 4, each with   |
| (unit)                     | idle level 0 and 1, against the bench's model of the             |
|                            | qualification rule in every cycle: pulse widths of 1 to 6        |
|                            | samples, random trains, asynchronous resets                      |
+----------------------------+------------------------------------------------------------------+
| ``tb_timebase`` (unit)     | brio_sync and brio_timebase at ``sync_stages`` 2 and 3 against   |
|                            | the bench's record of every xtal_i rising edge: tick latency, no |
|                            | lost or doubled tick, phase order with ``state`` and ``mc``;     |
|                            | 1.2, 6, 11.0592 and 12 MHz with jitter and 40/60 duty, the       |
|                            | 2-clk_i minimum phase, xtal_i stopping, the phase restart at     |
|                            | core reset                                                       |
+----------------------------+------------------------------------------------------------------+
| ``tb_reset_ctrl`` (unit)   | brio_reset_ctrl at ``sync_stages`` 2 and 3 with the synchronized |
|                            | host RST and the osc edges driven directly, every cycle against  |
|                            | the bench's model; a pin-level run through brio_sync and         |
|                            | brio_timebase at 12 MHz                                          |
+----------------------------+------------------------------------------------------------------+
| ``tb_timer01`` (unit)      | brio_timer01 with the tick struct and the SFR request driven by  |
|                            | the bench: every register, flag and the Timer 1 overflow pulse   |
|                            | against the bench's cycle-level model in every cycle, the        |
|                            | same-cycle collision rules cycle-exactly                         |
+----------------------------+------------------------------------------------------------------+
| ``tb_timer2`` (unit)       | brio_timer2 in the same way: reload, capture, baud-rate mode and |
|                            | the collision rules, every register, flag and output in every    |
|                            | cycle                                                            |
+----------------------------+------------------------------------------------------------------+
| ``tb_pmem`` (unit)         | brio_pmem at four windows (one bank at 0000h, two at 1000h, four |
|                            | at 0000h, two at E000h) on one stimulus, the SFR request and     |
|                            | fetch bus driven by the bench, each against its ``ref_pmem`` in  |
|                            | every cycle: every register, the fetch response, and the macro   |
|                            | pins (``tb_sram_probe``, bound into each bank's model) in cycle  |
|                            | c + 1 against the access the model presents in c                 |
+----------------------------+------------------------------------------------------------------+
| ``tb_top`` (top)           | brio_ports at its pins: host BFM, pin model, serial peer,        |
|                            | reference model, checks and functional coverage (below); the     |
|                            | test programs ``tests_bus``, ``tests_timers``,                   |
|                            | ``tests_timer2``, ``tests_uart`` and ``tests_cover`` hold the    |
|                            | tests, one per run                                               |
+----------------------------+------------------------------------------------------------------+

A unit bench takes ``+TEST=<name> +SEED=<n>``; ``tb_top`` also takes ``+OSC_KHZ=<kHz>``, the
host oscillator in whole kHz.

``tb_timer01`` and ``tb_timer2`` share one driver module, ``tb_sfr_driver``: clk_i, ``rst_ni``,
the tick struct on an oscillator-tick schedule planned 48 ticks ahead (so a test can aim a
write at a chosen cycle around a chosen tick), host writes committed in planned cycles, reads
in the second half of a cycle, the cycle count, the watchdog and the verdict. Each bench keeps
its own cycle-level model, its inputs and its compare sweep, which reads every own and some
foreign offsets through the driver in every cycle.

The top-level bench::

   +---------------+ ale_i p0_ad_i p2_a_i rd_ni wr_ni +------------+
   | tb_host_bfm   | xtal_i rst_host_i                |            |--- pin_o --> tb_pins
   | on tb_xtal,   |--------------------------------->|            |<-- pin_i --- (pull-up,
   | S1-S6/P1-P2,  |<---------------------------------| brio_ports |              pull-downs)
   | code fetches  | p0_ad_o p0_oe_o                  |   (DUT)    |--- txd_o rxd_o rxd_oe_o
   +---------------+                                  |            |<-- rxd_i --- tb_serial_peer
          | the same pins                             |            |<-- t0_i..t2ex_i, gate0_i,
          v                                           |            |    gate1_i --- test program
   ref_model ------ expected ----> checks <-----------|            |--- irq_no
   (ref_timers, ref_timer2,        (tb_bus_monitor,   +------------+
    ref_uart)                       tb_top, tests_uart,
                                    tests_timer2)

Every asynchronous input reaches the DUT, the model and the bus monitor through an edge
guard in ``tb_top``: a change that would land within 5 ps of a rising clk_i edge is moved to
just after it, so no simulator race decides which edge samples it.

- **Host BFM** (``tb_host_bfm``, on the oscillator ``tb_xtal``). Runs its own xtal_i at the
  run's rate (1.2, 6 or 12 MHz; 11.059 MHz for the serial targets) on an absolute grid, with
  optional edge jitter and 40/60 duty, and derives S1-S6/P1-P2 from it. Between accesses it
  runs code fetches: ALE twice a machine cycle over changing addresses, program memory on P0
  under PSEN, inside the page when a test asks. It replays MOVX read and write cycles in both
  forms, ``@DPTR`` (P2 = DPH) and ``@Ri`` (P2 = its P2 latch), with the skipped ALE pulse of
  the second machine cycle and every edge at the worst case of *Bus front end*, Host AC
  figures. It samples read data at the end of the RD pulse and fails if P0 then differs from
  its value at tRLDV. Tasks: ``movx_read``, ``movx_write``, ``movx_read_ri``,
  ``movx_write_ri`` and their ``_page`` forms for other pages, ``idle_mc``, ``host_reset``.
  For bad input a test takes the bus (``bus_take``, ``bus_give``) and drives the pins with
  ``raw_ale``, ``raw_read``, ``raw_write``, ``set_rd``, ``set_wr``; knobs add a short ALE
  inside a MOVX, internal-ROM fetches and fetches inside the page.
- **Pin model** (``tb_pins``). Each port pin is the wired-AND of ``pin_o`` (released =
  pull-up) and a bench-controlled external pull-down (``pull_down``, ``release_all``);
  ``pin_i`` sees the result. The bench can hold any pin low whatever its latch.
- **Serial peer** (``tb_serial_peer``). Modes 1 to 3: sends frames on ``rxd_i`` at a chosen
  bit time, with chosen data, ninth bit, stop bit value, start-bit length and glitches;
  receives ``txd_o`` frames with its own 16-times sampler. Mode 0: captures ``rxd_o`` on the
  rising edges of ``txd_o`` and supplies ``rxd_i`` data as a 74HC165-style shift register
  would.
- **Reference model** (``ref_model`` with ``ref_timers``, ``ref_timer2`` and ``ref_uart``).
  A task-level SystemVerilog model of the register semantics of *Registers* and the unit
  chapters. It derives its own ticks and core reset from the bench's pins (``xtal_i``,
  ``rst_ni``, ``rst_host_i``) with the specified latencies, not from the DUT, and applies
  each host write in the cycle the specified commit lands in, so writes race the ticks as
  they do in the block. The BFM reports each write at its WR rise (``note_write``); tests
  also use ``model_write`` and ``model_read``. A read is scored against every value the
  latched offset held from ``sync_stages`` + 3 cycles before the acceptance edge to 1 cycle
  after it: the pin synchronizer's delay plus one cycle of slack on each side, and only
  there.
- **Checks.** ``tb_bus_monitor`` keeps its own copy of strobe qualification and address
  latch, which says when a selected read may drive P0. P0 driven at any other time, while
  ``wr_ni`` is low or ``rd_ni`` high, data changing while driven, a selected read not driven
  within 8 clk_i cycles of RD falling, and a driven byte the model does not accept all fail.
  It measures the latency of every read, fails one over the configuration's specified worst
  case (``sync_stages`` + ``min_strobe`` + 1 cycles, never over 8) and prints the worst per
  rate (``READ_LATENCY``).
  ``tb_top`` compares ``pin_o`` with the model's latches and ``irq_no`` with the model's
  equation in every cycle, allowing a lag of ``sync_stages`` + ``min_strobe`` + 6 cycles,
  and fails on P0 driven by more than one of host, program memory and DUT. Around resets
  it allows nothing: the block's core reset must assert and release in the model's cycles
  (*Clocking and reset*, host RST timing), every output must sit at its reset value in every
  cycle of it, and out of it the ``osc`` and ``mc`` ticks must fall in the model's cycles. ``tests_uart``
  compares ``txd_o``, ``rxd_o`` and ``rxd_oe_o`` with ``ref_uart`` in every cycle and the
  frames with the serial peer; ``tests_timer2`` compares Timer 2's overflow pulse, RCLK and
  TCLK to the serial port with the model in every cycle.

Configurations
--------------

The configurations of ``tb_top``, each built with ``+define+TB_CFG_<NAME>`` (for example
``TB_CFG_SLOW_SYNC``; without one, ``default``). ``make test`` builds one bench for each name
in the lists. The ``CFG`` column gives page, ``port_en`` and units, then ``sync_stages`` and
``min_strobe``. Two build the reset supervisor with short times (*Reset supervisor tests*);
in every configuration the board's RST line is ``rst_host_o`` OR the bench's RST driver:

=================  ============================================  ==================================
name               ``CFG``                                       runs
=================  ============================================  ==================================
``default``        ``BRIO_CFG_DEFAULT``: page FFh, ``port_en``   every list; ``uart_sigrok``
                   1111b, all units, ``sync_stages`` 2,
                   ``min_strobe`` 2
``min``            page FFh, ``port_en`` 0001b, no timers, no    bus and port tests,
                   serial port, 2, 2                             ``t01_absent``, ``irq_combine``,
                                                                 ``timer2_absent``,
                                                                 ``uart_absent``
``uart_only``      page FFh, all ports, no timers, serial port,  bus tests, ``timer2_absent``,
                   2, 2                                          ``uart_no_timer``, ``uart_mode2``
``uart_t2``        page FFh, all ports, Timer 2 and serial       bus tests, ``t01_absent``,
                   port, no Timers 0/1, 2, 2                     ``irq_combine``, ``timer2_modes``,
                                                                 ``timer2_irq``, ``uart_t2_only``,
                                                                 ``uart_mode1``
``page42``         page 42h, all ports and units, 2, 2           bus and page tests
``page00``         page 00h, all ports and units, 2, 2: the      bus and page tests, resets,
                   address register's reset value lies inside    ``strobe_before_ale``
                   the page
``slow_sync``      page FFh, all ports and units,                bus suite, ``th_write_overflow``,
                   ``sync_stages`` 3, ``min_strobe`` 3: a        ``timer01_modes``,
                   slowest legal front end, read latency up to   ``timer2_collision``,
                   7 cycles                                      ``timer2_modes``, ``uart_mode0``,
                                                                 ``uart_mode1``,
                                                                 ``uart_ri_collision``,
                                                                 ``uart_ti_collision``,
                                                                 ``cover_strobe_swap``
``rstsup``         ``default`` with the reset supervisor,         ``tests_rstsup``
                   ``tick_cycles`` 4, hold 200, debounce 50,
                   oscillator timeout 64 ticks
``rstsup_locked``  ``rstsup`` with ``wdt_locked``                ``rstsup_por``,
                                                                 ``rstsup_wdt_locked``,
                                                                 ``rstsup_swrst``, ``rstsup_random``
=================  ============================================  ==================================

``make elab`` reads the design through Yosys ``read_slang`` in 615 configurations, in sets
that are each crossed in full; the expected count is the sum of the sets' products, compared
with the run set by set, and the target fails unless every configuration ran:

==============  =====  =====================================================================
set             count  value lists
==============  =====  =====================================================================
units           256    ``has_t01``, ``has_t2``, ``has_uart``, the supervisor, ``portx.modes``,
                       ``portx.pcint`` and ``pmem.banks`` (0, 1, 2, 4), at the default ports
units_wide      32     the supervisor, both port extensions and every bank count, with the
                       sparse port set A1h
ports           120    the 15 release-1 port sets with the 8 release-1 unit combinations
ports_x         80     those 15 sets and FFh, 90h, A1h, 10h, 80h, with every port-extension
                       combination, all release-1 units built
ports_x_bare    80     the same, no release-1 unit built
bus             40     every legal (``sync_stages``, ``min_strobe``) pair with ``pmem.banks``
                       0 and 1, the supervisor and ``portx.modes``
window          7      1, 2 and 4 banks at base 1h and Ch, one bank at Fh
==============  =====  =====================================================================

The SRAM macro is read once as a black box from its Liberty file under ``$PDK_ROOT`` (the
target stops if the file is missing), and every emulator configuration must hold exactly
``pmem.banks`` macros. Each configuration fails on a latch, a combinational loop, or an
undriven or multiply driven net. The target then checks refusals, one value at a time:
``sync_stages`` 1 and 4, ``min_strobe`` 1 and 5, the pair (3, 4) over the read-latency
budget, ``pmem.banks`` 3 and 8, and 4 banks at base Dh (a window past FFFFh): ``read_slang``
and Verilator ``--lint-only`` must each stop with the design's own message, and a tool that
stops without it (a missing file, a crash, another error first) fails the check.

``make lint`` runs Verilator ``-Wall`` and slang ``-Wextra -Werror`` on the default and on ten
more configurations: port 0 alone with nothing else; ports 1 and 3 with Timer 2 and the
serial port at (3, 3); no Timer 2 at page 42h; the reset supervisor built at its default
times; the supervisor at its shortest times (``tick_cycles`` 2, hold and debounce of one
tick, the oscillator timeout of 96 ticks) with the watchdog locked; the emulator with one
bank; all eight ports with both port extensions; the sparse set P7 and P4; the port
extensions with no port and no timer; and every extension unit at once with four banks at
base Ch, the ports A1h and (2, 4). Verible checks the format of every SystemVerilog file.

Test list
---------

Runs are at 12 MHz unless a rate is given; seeds are in brackets. Directed tests use their
seed for the random initial state.

Unit tests (``tests/cases/unit.txt``):

=========================  ================  ==============================================  =======
test                       bench             checks                                          seeds
=========================  ================  ==============================================  =======
``reset_state``            tb_strobe_filter  from a random initial state: reset holds the    1
                                             idle level whatever the input; the other level
                                             needs ``min_strobe`` samples
``filter_pulse_sweep``     tb_strobe_filter  every pulse width from 1 to 6 samples, both     1, 2, 3
                                             polarities, all six filters; then a seeded
                                             random train
``glitch_random``          tb_strobe_filter  40,000-sample random train; fails unless every  1
                                             filter rejected a ``min_strobe`` - 1 pulse and
                                             accepted a ``min_strobe`` pulse at both levels
``reset_async``            tb_strobe_filter  asynchronous resets at random points of random  1
                                             trains
``tb_tick_spacing``        tb_timebase       100,000 periods at 12 MHz with jitter: every    1
                                             tick's latency, no lost or extra tick, phase
                                             order, no drift
``tb_phase_restart``       tb_timebase       40 core resets at random instants: the first    1
                                             tick after release starts S1P1 with ``state``
                                             and ``mc``
``tb_xtal_stop``           tb_timebase       xtal_i stopped low and high: no tick while      1
                                             stopped, the phase resumes where it stood
``min_phase``              tb_timebase       high and low phases of 2 clk_i periods plus up  1
                                             to 4 ns: still one tick per edge
``osc_12m_duty40``         tb_timebase       every count exact over 12,000 periods: 12 MHz,  1
                                             40 % duty
``osc_12m_duty60``         tb_timebase       the same at 12 MHz, 60 % duty                   1
``osc_11m0592``            tb_timebase       the same at 11.0592 MHz, 50 % duty              1
``osc_11m0592_duty40``     tb_timebase       the same at 11.0592 MHz, 40 % duty              1
``osc_11m0592_duty60``     tb_timebase       the same at 11.0592 MHz, 60 % duty              1
``osc_6m``                 tb_timebase       the same at 6 MHz                               1
``osc_1m2``                tb_timebase       the same at 1.2 MHz                             1
``rst_host_24``            tb_reset_ctrl     24 ticks with RST high: core reset from the     1
                                             cycle after the 24th, held far past the count,
                                             released ``sync_stages`` cycles after the
                                             first low sample
``rst_host_short``         tb_reset_ctrl     22 and 23 ticks, and 23, one low sample, 23     1
                                             again: no reset; a tick in the cycle of the
                                             first low sample does not count
``rst_host_no_xtal``       tb_reset_ctrl     no osc edges: RST does nothing; a core reset    1
                                             already asserted releases when RST falls
``rst_host_pins``          tb_reset_ctrl     pulses at every phase against xtal_i at the     1, 2
                                             pins at 12 MHz (whole clk_i periods, so the
                                             bounds are exact): fewer than 23 periods never
                                             reset, more than 24 always, at the expected
                                             clk_i edge
``rst_por_async``          tb_reset_ctrl     ``rst_ni`` at random instants, host RST in any  1, 2
                                             state: both resets assert at once, release at
                                             the ``sync_stages``-th edge, the detector
                                             restarts from zero
``rst_host_random``        tb_reset_ctrl     random RST levels and osc edge patterns,        1, 2
                                             ``rst_ni`` now and then
``t01_reset``              tb_timer01        reset values, storage of every bit with the     1
                                             timers stopped, the offsets answered, reset in
                                             operation
``t01_overflow_examples``  tb_timer01        the overflow-machine-cycle examples of          1
                                             *Timers*, the carry, the mode 2 reload and the
                                             TF clear cases, with literal values
``t01_collision``          tb_timer01        a write from two cycles before a tick to three  1, 2, 3
                                             after, every byte, mode and case (count,
                                             carry, overflow); TCON flag races; TR and TMOD
                                             changed at the tick
``t01_counter``            tb_timer01        one count per 1-to-0 between ``mc`` samples,    1
                                             none for changes between samples; GATE from
                                             the same sample
``t01_t1_overflow``        tb_timer01        Timer 1 overflow pulse in modes 0-2, none in    1
                                             mode 3; with Timer 0 split, Timer 1 runs
                                             without TR1 and sets no TF1
``t01_int_flags``          tb_timer01        IE0/IE1 in edge and level mode, a clear in the  1
                                             cycle of a fall, type switches
``t01_random``             tb_timer01        random writes, inputs and tick spacing; ticks   1, 2
                                             stopping now and then
``t2_reset``               tb_timer2         reset values, storage of every bit, the         1
                                             offsets answered, reset in operation
``t2_reload_cycle``        tb_timer2         the tables of *Timers*, Reload, cycle by        1
                                             cycle, and T2EX, with literal values
``t2_collision_directed``  tb_timer2         each rule of *Timers*, Timer 2 collisions,      1
                                             once with literal values
``t2_collision``           tb_timer2         a write from two cycles before the tick to      1, 2, 3
                                             three after, every mode, case and register
``t2_counter``             tb_timer2         counter mode in every mode; a fall while TR2 =  1
                                             0 is neither counted nor remembered
``t2_baud``                tb_timer2         baud mode over 130 machine cycles: one pulse    1
                                             per 65536 - RCAP2 states with RCLK or TCLK, no
                                             TF2
``t2_random``              tb_timer2         random writes around ticks, random inputs and   1, 2
                                             tick spacing, the oscillator stopping
=========================  ================  ==============================================  =======

Emulator unit tests (``tb_pmem``, ``tests/cases/unit.txt``), each on the bench's four windows:

============================  ==============================================  =======
test                          checks                                          seeds
============================  ==============================================  =======
``pmem_reset_cycle0``         reset values from cycle 0; no access on the     1
                              pins in cycles 0 and 1, the reset-pending
                              prefetch presented in cycle 1 (on the pins in
                              2), PMDATA 00h in cycles 0 to 4
``pmem_reset``                core and power-on reset in operation:           1
                              registers at reset, PMCTL and the pointer kept
                              by a core reset, the SRAM kept by both
``pmem_reset_between_edges``  ``rst_ni`` falling 4.6 ns into a cycle during   1
                              a served data-port write (in W + 1, the cycle
                              it is presented, and W + 2, the cycle it is on
                              the pins), during a fetch with a write waiting
                              (L and L + 1) and during the self-test (M0,
                              M1's idle slot and write): every bank's A_ADDR
                              and A_DIN watched at each change and A_MEN,
                              A_WEN and A_REN for a rise, to the next edge
                              and on while ``rst_ni`` holds and up to cycle
                              2 out of reset; the words around each write
                              and 0000h scored after the reset
``pmem_loader``               pointer, data port, post-increment and its      1, 2
                              carry, the wrap at FFFFh, write-protect, the
                              pointer outside the window, the loader timing
                              table (PMDATA from t + 5 after a pointer
                              write, t + 6 after a data-port write, D + 5
                              after read done)
``pmem_fetch``                d = 1 to 6 and 13: the read presented in L,     1, 2
                              select from L + 4, drive from P + 1 for d >= 4
                              and from L + 5 below; EN = 0, outside the
                              window, PSEN low at the load; RD, WR, EN = 0,
                              a new address load and a core reset ending
                              the fetch; two PSEN pulses after one ALE
``pmem_arbiter``              a fetch never waits; a host write 2 or 3        1, 2
                              cycles after W behind a fetch read or a
                              prefetch; the prefetch rules with EN = 1 and 0
``pmem_selftest``             March C- on every window with stuck-at faults:  1
                              the schedule at each element's first word,
                              FAIL from the failing read's c + 4 and the
                              first-failure registers, BUSY 15N + 2 cycles
                              from S + 1 (the ``TARGET pmem_selftest``
                              lines), the prefetch as BUSY falls, the array
                              00h after it
``pmem_refusal``              START refused with EN = 1, WP = 1 and while     1
                              BUSY; START = 0 does nothing; ``rst_ni``
                              stopping a running test
``pmem_random``               random loader traffic, fetches, EN and WP       1, 2
                              changes, strobe overlaps and core resets
============================  ==============================================  =======

Top-level bus and port tests, ``tests_bus`` (``tests/cases/top_bus.txt``, and
``tests/cases/top_configs.txt`` for the configurations other than ``default``):

======================  ===============================================  ===========================
test                    checks                                           runs
======================  ===============================================  ===========================
``port_pins_latch``     each built port through both offsets; ports not  default (1; 6 MHz: 1); min,
                        built read FFh                                   uart_only, slow_sync (1)
``port_pin_low``        every bit of every port held low outside while   default, min, uart_t2,
                        its latch is 1: 0 at the pin offset, 1 at the    slow_sync (1)
                        latch offset
``pin_change_in_read``  a pin that changes after read acceptance does    default, min, slow_sync (1)
                        not reach the byte on P0
``all_offsets``         every offset read (reset values, FFh where       every configuration (1)
                        nothing is built); writes to unused offsets
                        change nothing
``off_page``            accesses with A15..8 not equal to the page: no   default (1, 2); page42,
                        write, P0 never driven                           page00 (1)
``ale_hold``            an address held just over one clk_i period       default, page42, page00,
                        after ALE falls is still decoded right           slow_sync (1)
``ale_skip_read``       the read right after the skipped ALE returns     default (1 at 12, 6 and 1.2
                        the MOVX address's register, code fetches        MHz); page42, page00,
                        inside the page on either side                   slow_sync (1)
``ri_form``             MOVX @Ri reads and writes, P2 from the host's    default (1)
                        P2 latch
``bus_rates``           reads and writes at 1.2, 6 and 12 MHz in one     default (1, 2, 3);
                        run, both forms; worst latency per rate          slow_sync (1)
``bad_ale_short``       ALE pulses, and low glitches inside ALE,         default (1, 2; 6 MHz: 1);
                        shorter than ``min_strobe``                      min, page42, page00,
                                                                         slow_sync (1)
``bad_strobe_glitch``   RD and WR glitches shorter than ``min_strobe``:  default (1, 2); uart_only,
                        no access starts, none is voided or ended        slow_sync (1)
``bad_rd_wr_both``      RD and WR low together, either first or at       default (1, 2); min,
                        once: no access, P0 released                     uart_t2, slow_sync (1)
``reset_mid_access``    ``rst_ni`` and host RST in the middle of a read  default (1, 2, 3; 6 MHz:
                        and of a write: outputs at reset at once, no     1); page00, slow_sync (1)
                        commit, no access before a new ALE
``host_rst``            RST of 23 periods does nothing; 24, 25 and 60    default (1; 6 MHz: 1);
                        reset, held while RST is high, a write           page00, slow_sync (1)
                        meanwhile lost
``host_rst_short``      RST of 22 and 23 periods during traffic: no      default (1)
                        reset
``host_rst_phase``      RST of 26 periods (reset) and 22 (none) rising   default (1; 6 MHz: 2);
                        and falling at every clk_i phase of the          slow_sync (1)
                        oscillator period: with ``tb_top``'s cycle
                        check, the first and last core reset cycles
                        and the first tick after the release
``strobe_before_ale``   after ``rst_ni`` and after a host RST, RD and    default (1); page00 (1; 6
                        WR before any qualified ALE fall, also with the  MHz: 2)
                        page on P2 and after a short ALE: no drive, no
                        write; the first qualified ALE then reads the
                        reset values
``xtal_stop``           xtal_i stopped: timers freeze, the bus answers,  default (1)
                        host RST does nothing; a core reset already
                        asserted releases
``random_movx``         random MOVX traffic from a random register and   default (11-14; 6 MHz: 21,
                        pin state: ports, control registers (timers      22; 1.2 MHz: 31); min (41),
                        stopped, serial port idle), unused and off-page  uart_only (42), uart_t2 (6
                        offsets, pull-downs, strobe glitches, host       MHz: 43), page42 (44),
                        fetch modes. The seed also picks jitter (seed    page00 (46), slow_sync
                        mod 3 = 1) and 40/60 duty (seed mod 4 = 2, 3)    (45)
======================  ===============================================  ===========================

Timers 0/1 and the interrupt output, ``tests_timers`` (``tests/cases/top_timers.txt``):

======================  ===============================================  ===========================
test                    checks                                           runs
======================  ===============================================  ===========================
``timer01_modes``       modes 0-3 of both timers as timer and counter,   default (1; 6 MHz: 2;
                        GATE with the gate input low and high, mode 2    1.2 MHz: 3); slow_sync (2)
                        reload, TF cleared by the host and driving
                        ``irq_no``, the Timer 1 overflow pulse; fails
                        unless every combination was hit
``timer0_mode3``        TH0 on TR1/TF1 while Timer 1 runs beside it on   default (1; 1.2 MHz: 2)
                        its C/T source alone
``gate_int``            IE0/IE1 in level and edge mode, with EX0/EX1     default (1; 1.2 MHz: 1)
                        and EA to ``irq_no``
``irq_combine``         every flag with its enable, EA, the enables of   default, uart_t2, min (1)
                        units not built
``th_write_overflow``   a count-byte write swept in clk_i steps across   default, slow_sync (1)
                        the overflow tick: the written value stands and
                        TF sets from the tick's own cycle on
``timer0_50000``        target: three intervals of exactly 600,000       default (1)
                        xtal_i periods between TF0 sets (*Targets*)
``timers_xtal_stop``    xtal_i stopped: the timers and the INT flags     default (6 MHz: 1)
                        freeze, the bus answers
``timers_host_rst``     host RST while the timers count: every timer     default (1)
                        register back at reset
``t01_absent``          without Timers 0/1 their offsets read FFh,       uart_t2 (1); min (6 MHz: 1)
                        writes are ignored, their IE bits read 0
======================  ===============================================  ===========================

Timer 2, ``tests_timer2`` (``tests/cases/top_timer2.txt``):

======================  ===============================================  ===========================
test                    checks                                           runs
======================  ===============================================  ===========================
``timer2_reload``       auto-reload by overflow and by a T2EX fall with  default (1; 6 MHz: 2)
                        EXEN2, TF2, EXF2, host clears and sets of both
                        flags, a changed RCAP2, TR2 = 0 holding the
                        count
``timer2_capture``      capture of TH2:TL2 into RCAP2 with EXF2, the     default (1; 1.2 MHz: 2)
                        count going on; overflow to 0000h with TF2;
                        capture with TR2 = 0; none without EXEN2
``timer2_counter``      C/T2 = 1: one count per fall of ``t2_i``, none   default (1; 1.2 MHz: 2)
                        while TR2 = 0; overflow and reload as a
                        counter; the counter in baud-rate mode
``timer2_baud``         RCLK only, TCLK only and both: states counted,   default (1; 6 MHz: 2)
                        a reload every 65536 - RCAP2 states, one pulse
                        per overflow, no TF2; a T2EX fall sets EXF2
                        only
``timer2_irq``          TF2 and EXF2 through ET2 and EA to ``irq_no``,   default (1; 1.2 MHz: 2);
                        with the specified latency from the flag's tick  uart_t2 (6 MHz: 1)
                        and from the clearing write
``timer2_collision``    host writes committed in chosen cycles around    default (1; 6 MHz: 2);
                        the overflow and T2EX ticks, each rule of        slow_sync (1)
                        *Timers*, Timer 2 collisions
``timer2_modes``        random episodes over every mode, scored against  default (1; 6 MHz: 2);
                        the model; fails unless every mode's cover       slow_sync (3); uart_t2 (4)
                        counter moved
``timer2_reset``        host RST of 25 periods in baud mode with both    default (1)
                        flags set and enabled: registers at 00h, no
                        more pulses, ``irq_no`` released
``timer2_absent``       without Timer 2 its offsets read FFh and ignore  uart_only (1); min (1.2
                        writes, ET2 reads 0, the pins do nothing, no     MHz: 1)
                        pulse reaches the serial port
======================  ===============================================  ===========================

Serial port, ``tests_uart`` (``tests/cases/top_uart.txt``):

======================  ===============================================  ===========================
test                    checks                                           runs
======================  ===============================================  ===========================
``uart_mode0``          shift register out and in, half duplex, a        default (1; 6 MHz: 2; 1.2
                        dropped and a lost reception                     MHz: 1); slow_sync (1)
``uart_mode1``          Timer 1 with SMOD 0 and 1, Timer 2 for both      default (1; 6 MHz: 2; 1.2
                        directions and for each alone                    MHz: 1); slow_sync (1);
                                                                         uart_t2 (2)
``uart_mode2``          fixed rates, SMOD 0 and 1, TB8/RB8 both ways     default (1; 1.2 MHz: 1);
                                                                         uart_only (2)
``uart_mode3``          TB8/RB8 with each baud source; SM2 filtering on  default (1)
                        the ninth bit
``uart_mode2_period``   target: every ``txd_o`` edge on the 64- and      default (11.059 MHz: 1)
                        32-period grid of the bench's xtal_i, within
                        one clk_i period (*Targets*)
``uart_sm2_stop0``      mode 1, SM2 = 1, stop bit 0: RI stays clear,     default (1, 2)
                        SBUF and RB8 unchanged
``uart_overrun``        a frame that ends while RI = 1 is lost, in       default (1, 2)
                        modes 1 and 3
``uart_false_start``    start bits shorter than half a bit; glitches in  default (1, 2)
                        idle and inside bits
``uart_ri_collision``   a SCON write clearing RI committed one clk_i     default (1; 6 MHz: 2);
                        cycle before, in and after the frame-end cycle,  slow_sync (3)
                        with RI clear and set before, in mode 2 (SMOD
                        = 1) and mode 1 (Timer 1): RI, SBUF and RB8
                        against the model and the flag and Loading
                        rules; the commit cycle is checked at the
                        block's register interface
``uart_rb8_collision``  the RB8 load and a SCON write of the other RB8   default (1; 6 MHz: 2)
                        value (also setting SM2, flipping TB8) one
                        cycle before, in and after the frame-end cycle,
                        modes 1 (Timer 1), 2 and 3, bit 9 = 0 and 1:
                        the load wins in its cycle (*Serial port*,
                        Registers), the old SM2 decides that frame
``uart_ti_collision``   TI set by the transmitter and a SCON write of    default (1; 6 MHz: 2);
                        TI = 0 (also flipping TB8) committed one clk_i   slow_sync (3)
                        cycle before, in and after the TI tick's cycle,
                        with TI clear and set before, in modes 0, 1
                        (Timer 1) and 2 (SMOD = 1): SCON against the
                        model and the flag rule; the model's TI cycle
                        and the commit cycle at the block's register
                        interface are checked
``uart_sbuf_busy``      SBUF writes while a frame waits or is sent are   default (1, 2)
                        ignored; one during the stop bit starts the
                        next frame back to back
``uart_reset_frame``    ``rst_ni`` and host RST in the middle of frames  default (1; 6 MHz: 2)
``uart_xtal_stop``      the oscillator stops in the middle of frames;    default (1)
                        everything holds and resumes
``uart_irq``            RI and TI through ES and EA to ``irq_no``        default (1)
``timer0_mode3_uart``   Timer 0 in mode 3 while Timer 1 clocks the       default (1)
                        serial port
``uart_sigrok``         ``txd_o`` dumps in modes 1, 2 and 3 for          default (11.059 MHz: 1),
                        sigrok-cli (below)                               from ``make test``
``uart_no_timer``       no timers: modes 1 and 3 have no baud source     uart_only (1)
                        and send or receive nothing; modes 0 and 2 work
``uart_t2_only``        no Timer 1: a direction on Timer 1 waits until   uart_t2 (1)
                        RCLK/TCLK moves it to Timer 2
``uart_absent``         no serial port: PCON, SCON and SBUF read FFh,    min (1)
                        ES reads 0, pins idle
======================  ===============================================  ===========================

Reset supervisor tests
~~~~~~~~~~~~~~~~~~~~~~

``tests_rstsup`` (``tests/cases/top_rstsup.txt``) against ``ref_rstsup``, the supervisor's
part of the model, written from the *Reset supervisor* chapter. The bench closes the board's
RST line: ``rst_host_i`` is ``rst_host_o`` OR the bench's own RST driver, so the
supervisor's drive resets the core through the host RST detector as on a board, and the
model ORs its own prediction of ``rst_host_o`` into the same line. ``rst_host_o`` is
compared with the model in every clk_i cycle, with no window; every read of 90h-9Fh and IE
is scored; ``irq_no`` is compared as for the other units. A push-button driver puts every
``pb_ni`` change in the middle of a clk_i cycle, so a level held n cycles is n samples. The
model commits each write in the cycle the *Bus front end* chapter gives, counted from the WR
rise as the block's pin sees it: a rise that the bench's edge guard moves past a clk_i edge
commits one cycle later.

Two configurations build the supervisor with short times, inside the chapter's legal
ranges: ``rstsup`` (all units, ``tick_cycles`` 4, ``hold_ticks`` 200, ``debounce_ticks``
50, ``osc_timeout_ticks`` 64: H = 800, B = 200, O = 256 clk_i cycles, O >= 192) and
``rstsup_locked`` (the same with ``wdt_locked``). Without the supervisor every test of the
list checks that it is absent.

=======================  ================================================  ========================
test                     checks                                            runs
=======================  ================================================  ========================
``rstsup_absent``        not built: 90h-9Fh read FFh and ignore writes     default (1; 1.2 MHz: 2);
                         (keys included), IE bit 6 reads 0, the button     min (1)
                         does nothing, ``rst_host_o`` stays 0
``rstsup_por``           figure: ``rst_host_o`` low from cycle H after     rstsup (1; 6 MHz: 2; 1.2
                         power-on; reset values; RSCAUSE W1C; oscillator   MHz: 3); rstsup_locked
                         starting after the hold (released the cycle       (1)
                         after the 25th edge, OSCF set); oscillator never
                         starting (held for 10 H, one failure only)
``rstsup_button``        figure: the debounce threshold, presses of B - 2  rstsup (1, 2)
                         .. B + 1 samples; bounces shorter than B; a
                         bouncing press and release: one reset, held
                         while pressed; a press of 50 B: one reset, one
                         core reset
``rstsup_wdt_short``     figures: WDSEL 0-5, timeout and early warning     rstsup (1)
                         (``irq_no`` through WDWIE, IE bit 6 and EA) in
                         clk_i cycles from the enabling write's commit;
                         the setting survives its reset; WDSEL 0 again
                         from the core's release
``rstsup_wdt_long``      the same for WDSEL 6 and 7 (2^17 x 4 = 524,288    rstsup (1)
                         cycles, about 27 s of simulation)
``rstsup_wdt_kick``      right kicks for ten timeouts; a wrong byte        rstsup (1)
                         between the keys, AAh alone, 55h twice, other
                         writes and reads between the keys, a wrong byte
                         then a full sequence: each timeout measured from
                         the last right kick or the core's release
``rstsup_warning``       WDWF to ``irq_no`` with each of WDWIE, IE bit 6   rstsup (1)
                         and EA missing; the routine's clear; a host
                         write of 1
``rstsup_wdt_settings``  WDSEL ignored while the watchdog runs, one write  rstsup (1)
                         choosing and enabling, bits 7-6 read 0; held at
                         zero while off and during a board RST longer
                         than the timeout
``rstsup_wdt_locked``    RSCTL 0Fh, WDE and WDSEL ignore writes; figure:   rstsup_locked (1)
                         WDSEL 7 from the core's release after power-on,
                         then from a kick
``rstsup_swrst``         eight wrong keys and eight random ones do         rstsup (1; 6 MHz: 2);
                         nothing, SWRST reads 00h; figure: A5h holds       rstsup_locked (1)
                         ``rst_host_o`` high H cycles from the commit's
                         next cycle
``rstsup_osc``           xtal_i stopped with OSCRE 0 (OSCF, OSCRUN, one    rstsup (1; 1.2 MHz: 2)
                         failure per stop, no reset) and OSCRE 1 (figure:
                         the failure O cycles after the last edge pulse;
                         the core not reset while stopped; released the
                         cycle after the 25th edge back); a stop inside a
                         software reset's hold
``rstsup_cause``         PB, WDT, SW, OSC and EXT accumulated to 3Fh; W1C  rstsup (1, 2)
                         bit by bit; a press and an early warning placed
                         at -2 .. +2 cycles from a clearing write's
                         commit on the held bus (fails unless a same-
                         cycle race happened)
``rstsup_core_reset``    a board RST resets the core (port latch, TL0,     rstsup (1; 11.059 MHz:
                         IE) while RSCTL, RSFLAG, WDKICK and RSCAUSE       2)
                         survive and EXT sets; a board RST of 20 periods
                         does nothing; the supervisor's own drive,
                         released at many oscillator phases, resets the
                         core and never sets EXT
``rstsup_random``        160 random steps: RSCTL writes (mostly WDSEL 0    rstsup (1, 2, 8; 6 MHz:
                         and 1), right and wrong kick bytes, RSFLAG,       3); rstsup_locked (4)
                         RSCAUSE, IE and SWRST writes, reads, bounce
                         patterns around B, oscillator stops of O / 2 to
                         3 O, board RSTs of 10 to 40 periods; scored by
                         the model alone, no access started within 1,200
                         cycles of a timeout
=======================  ================================================  ========================

The measured figures print as ``TARGET rstsup_*`` lines: the hold (power-on and software
reset), each WDSEL's timeout and early warning, the locked timeout, the debounce threshold
and the oscillator timeout. No unit bench: every WDSEL fits the top-level bench's budget.

Coverage closure, ``tests_cover`` (``tests/cases/top_cover.txt``). Each fills bins of the
covergroups (*Coverage*) that the other programs leave open, and like every test it scores
every read against the reference model:

======================  ===============================================  ===========================
test                    checks                                           runs
======================  ===============================================  ===========================
``cover_timers``        Timers 0 and 1 in every mode as timer and        default (1)
                        counter, GATE off and on, each through an
                        overflow; Timer 1 in modes 0-2 beside Timer 0
                        in mode 3, and TH0 through its overflow there
``cover_timer2``        auto-reload, capture and baud-rate mode as       default (1)
                        timer and counter, each with overflows and a
                        T2EX fall; baud mode with RCLK, TCLK and both
``cover_serial``        modes 1 and 3 with SMOD 0 and 1 on Timer 1 and   default (1)
                        Timer 2, and mode 2 with SMOD 0 and 1: a frame
                        loaded, one lost with RI set, one filtered by
                        SM2, a false start; a mode 1 zero stop bit
                        loaded with SM2 = 0
``cover_collisions``    host writes aimed at the exact clk_i edge of a   default (1)
                        tick, an overflow or a flag set, at 12 MHz:
                        TCON against TF0 and IE0, TL2 at a count, TI
                        and RI written 0 as they set, RI cleared as a
                        frame is lost, SCON written as RB8 loads
``cover_strobe_swap``   RD rising as WR falls and WR rising as RD        default, slow_sync (1)
                        falls, each in one pin change
======================  ===============================================  ===========================

Planned, not written
~~~~~~~~~~~~~~~~~~~~

- Random MOVX traffic with the timers and the serial port running and bad input mixed in,
  scored against the model (the plan's ``rand_regs``). ``random_movx`` keeps the timers
  stopped and the serial port idle; ``t01_random``, ``t2_random`` and ``timer2_modes``
  randomize one unit each.
- A test of every register's reset value and write mask (the plan's ``reg_reset_rw``).
  ``all_offsets`` reads every reset value, ``t01_reset`` and ``t2_reset`` (unit) store every
  timer bit, and ``random_movx`` writes random data to PCON and IE, read-only bits included.
- Top-level benches with ``min_strobe`` 3 and without Timer 2 alone (the plan's C2 and C4).

Cover points
------------

A cover point is met when it has been hit at least once. ``make coverage`` measures most of
them as bins of the functional covergroups of ``tests/top/tb_coverage.sv`` (*Coverage*),
summed over every run of the test lists, and fails on a bin never hit. Each row names those
bins, the tests that hit the point by construction and the counter that shows it where one
exists; a part that no bin counts says so, and "not yet measured" stands only where nothing
counts the point.

+--------------------------------------------------------+-------------------------------------+
| cover point                                            | where checked                       |
+========================================================+=====================================+
| MOVX read and write at 1.2, 6 and 12 MHz, ``@DPTR``    | ``cg_access`` (read, write x rate); |
| and ``@Ri``                                            | ``bus_rates`` (both forms),         |
|                                                        | ``ri_form``; the bus monitor counts |
|                                                        | reads per rate. The form is not a   |
|                                                        | bin                                 |
+--------------------------------------------------------+-------------------------------------+
| read immediately after the skipped ALE pulse           | ``ale_skip_read``; not a bin        |
+--------------------------------------------------------+-------------------------------------+
| read latency equal to the configuration's worst case   | bus monitor, ``READ_LATENCY`` line  |
|                                                        | (the worst per rate; reaching the   |
|                                                        | worst case is not asserted and not  |
|                                                        | a bin)                              |
+--------------------------------------------------------+-------------------------------------+
| ALE, RD and WR pulses of ``min_strobe`` - 1 samples    | tb_strobe_filter counters;          |
| (rejected) and ``min_strobe`` samples (accepted), both | ``glitch_random`` fails on one not  |
| polarities                                             | hit (unit). At the top:             |
|                                                        | ``cg_bad_input`` short ALE, low     |
|                                                        | glitch in ALE, RD glitch, WR glitch |
+--------------------------------------------------------+-------------------------------------+
| RD and WR low together, RD first and WR first          | ``bad_rd_wr_both``;                 |
|                                                        | ``cg_bad_input`` RD and WR low      |
|                                                        | together (one bin for either order) |
+--------------------------------------------------------+-------------------------------------+
| off-page read and write; read of every implemented and | ``cg_access`` off-page and unused x |
| every unused offset                                    | read, write; ``off_page``,          |
|                                                        | ``all_offsets``. The bins count     |
|                                                        | classes of offset (port pin, port   |
|                                                        | latch, timer, serial, IE), not each |
|                                                        | offset                              |
+--------------------------------------------------------+-------------------------------------+
| write of every implemented offset                      | ``cg_access`` write x each class of |
|                                                        | offset; each offset alone: not yet  |
|                                                        | measured                            |
+--------------------------------------------------------+-------------------------------------+
| pin held low with latch 1, on each port                | ``port_pin_low``; ``cg_bad_input``  |
|                                                        | pin low with latch 1 (one bin for   |
|                                                        | all ports)                          |
+--------------------------------------------------------+-------------------------------------+
| each timer in each mode, as timer and as counter, with | ``cg_timer0``, ``cg_timer1`` (mode  |
| GATE = 1 and the gate input low and high               | x C/T x GATE x overflow),           |
|                                                        | ``cover_timers``; model counters,   |
|                                                        | ``timer01_modes`` fails on one not  |
|                                                        | hit. The gate input's level is not  |
|                                                        | a bin                               |
+--------------------------------------------------------+-------------------------------------+
| Timer 0 in mode 3 while Timer 1 overflows clock the    | ``timer0_mode3_uart``; ``cg_split`` |
| serial port                                            | counts Timer 1 beside Timer 0 in    |
|                                                        | mode 3, not the serial port it      |
|                                                        | clocks                              |
+--------------------------------------------------------+-------------------------------------+
| TH and TL write in the tick's own cycle and later in   | ``cg_collision`` (TH/TL written at  |
| the overflow machine cycle                             | the overflow tick and later in its  |
|                                                        | machine cycle); ``t01_collision``,  |
|                                                        | ``t2_collision`` (unit);            |
|                                                        | ``th_write_overflow``               |
+--------------------------------------------------------+-------------------------------------+
| hardware set of TF0, TF1, IE0, IE1, TF2, EXF2 in the   | ``cg_collision`` (TF0/TF1,          |
| cycle of a host write of 0                             | edge-mode IE0/IE1, TF2/EXF2 written |
|                                                        | 0 as they set);                     |
|                                                        | ``cover_collisions``;               |
|                                                        | ``t01_collision``,                  |
|                                                        | ``t01_int_flags``,                  |
|                                                        | ``t2_collision_directed`` (unit)    |
+--------------------------------------------------------+-------------------------------------+
| hardware set of TI or RI in the cycle of a host write  | ``cg_collision`` (TI/RI written 0   |
| of 0                                                   | as they set, one bin for both);     |
|                                                        | ``cover_collisions``;               |
|                                                        | ``uart_ri_collision`` (fails unless |
|                                                        | one SCON write met a frame end),    |
|                                                        | ``uart_ti_collision`` (fails unless |
|                                                        | one met a TI tick)                  |
+--------------------------------------------------------+-------------------------------------+
| Timer 2 reload by overflow and by T2EX, capture, baud  | ``cg_timer2`` (mode x event x       |
| mode with RCLK only and with TCLK only                 | C/T2), ``cg_timer2_baud`` (RCLK     |
|                                                        | only, TCLK only, both),             |
|                                                        | ``cover_timer2``; model counters,   |
|                                                        | ``timer2_modes`` fails on one not   |
|                                                        | hit                                 |
+--------------------------------------------------------+-------------------------------------+
| serial modes 0-3, transmit and receive, SMOD 0 and 1   | ``cg_serial_variable``,             |
|                                                        | ``cg_serial_fixed``,                |
|                                                        | ``cg_serial_shift`` (receptions by  |
|                                                        | mode, SMOD and baud source),        |
|                                                        | ``cover_serial``; ``uart_mode0`` to |
|                                                        | ``uart_mode3``, frames counted in   |
|                                                        | each run's serial summary.          |
|                                                        | Transmission is not a bin           |
+--------------------------------------------------------+-------------------------------------+
| SM2 = 1 with stop or ninth bit 0 and 1; frame with RI  | ``cg_serial_variable``,             |
| = 1; false start; SBUF write during transmission       | ``cg_serial_fixed`` (SM2-filtered,  |
|                                                        | lost with RI set, false start),     |
|                                                        | ``cg_serial_stop0``,                |
|                                                        | ``cg_bad_input`` (mode 1 zero stop  |
|                                                        | with SM2, frame with RI set, false  |
|                                                        | start, SBUF busy);                  |
|                                                        | ``uart_sm2_stop0``, ``uart_mode3``, |
|                                                        | ``uart_overrun``,                   |
|                                                        | ``uart_false_start``,               |
|                                                        | ``uart_sbuf_busy``; lost frames,    |
|                                                        | false starts and ignored SBUF       |
|                                                        | writes counted in the serial        |
|                                                        | summary                             |
+--------------------------------------------------------+-------------------------------------+
| each IE enable with its flag driving ``irq_no`` low    | ``irq_combine``; not a bin          |
+--------------------------------------------------------+-------------------------------------+
| host RST of 22 and 25 periods; host RST with xtal_i    | ``cg_bad_input`` short host RST,    |
| stopped                                                | xtal_i stopped; ``rst_host_short``, |
|                                                        | ``rst_host_24``,                    |
|                                                        | ``rst_host_no_xtal`` (unit);        |
|                                                        | ``host_rst``, ``host_rst_short``,   |
|                                                        | ``host_rst_phase``, ``xtal_stop``   |
+--------------------------------------------------------+-------------------------------------+
| core reset during a read, during a write and during a  | ``cg_bad_input`` reset in an access |
| frame                                                  | (one bin for read and write), reset |
|                                                        | in a frame; ``reset_mid_access``,   |
|                                                        | ``uart_reset_frame``                |
+--------------------------------------------------------+-------------------------------------+
| xtal_i at 40/60 duty and with jitter                   | tb_timebase runs (unit);            |
|                                                        | ``random_movx`` prints the jitter   |
|                                                        | and duty its seed picked; not a bin |
+--------------------------------------------------------+-------------------------------------+

Top-level assertions
--------------------

Besides the assertions at the end of every module, ``brio_ports`` asserts:

- ``p0_oe_o`` is high only while ``rd_ni`` is low and ``wr_ni`` is high;
- at most one unit hits any offset;
- a write commit follows a qualified WR rise (``min_strobe`` high samples of the
  synchronized WR just before it).

The rest of the plan's invariants are asserted in the units: ``read_data`` is 00h where
``hit`` is low (every register unit), the write strobe lasts one cycle (``brio_bus_fe``),
and the tick rules (``brio_timebase``: ``mc`` only with ``osc`` and ``state`` at S1P1,
``state`` only with ``osc`` at a P1 phase, the phase moving only with ``osc``, one edge
pulse at a time).

sigrok-cli check
----------------

``make test`` runs ``tests/sigrok_uart.sh`` on the default bench after the test lists. The
script runs ``uart_sigrok`` at 11.059 MHz, seed 1, which writes a VCD dump of ``txd_o`` and
the reference model's frames for three streams of six frames: mode 1 on Timer 1 with
SMOD = 1, mode 2 with SMOD = 0, and mode 3 on Timer 2 (RCAP2 = FFFDh). sigrok-cli's ``uart``
decoder reads each dump at the stream's bit rate, with 8 data bits in mode 1 and 9 in modes
2 and 3 (the ninth bit as the top data bit), and the decoded values must equal the model's,
in order. A missing sigrok-cli, decoder or dump fails the check, not passes it.

Mutants
-------

``make mutants`` runs outside CI. Each mutant is a deliberate test bug: one line of one unit
rewritten in a copy of the tree under ``build/mutants/<id>``, never in ``rtl/`` and never a
switch in the product. The table is ``tests/mutants/mutants.tsv``, one row a mutant: id,
unit, control or data, category, the line before (leading indentation aside, it must occur
exactly once in the file), the line after, what the edit changes, the runs that test it, a
waiver column (the reason, for a survivor proved equivalent or waived) and the result that
``tests/mutants/run_mutants.sh`` writes back. Rows m01 to m32 fault the release-1 units; m33
to m46 the reset supervisor and the release-2 units.

How the lines were drawn
~~~~~~~~~~~~~~~~~~~~~~~~

The closure list names the behaviours to fault (filter thresholds, ALE history depth, the
P0 gate, the page compare, the write commit, timebase off-by-ones, each collision rule, the
mode 0 13-bit boundary, the mode 2 reload, GATE, mode 3 ownership of TF1, Timer 2 reload and
capture, the baud divider and SMOD, the receiver's sample points and majority, each RI rule,
TI timing, IE masks, the host RST count); the table adds one row for each unit the list does
not name (the synchronizer, the reset synchronizer, the ports, the SCON update and the read
combine). For each row, ``tests/mutants/draw.txt`` lists the candidate lines: the lines of
that unit, at commit 67a4433, that implement the category, functional code only. Candidates
whose text occurs more than once in the file are dropped, then one line is drawn, once::

   sed -n '<candidates>p' rtl/<file> | shuf -n 1 --random-source=<(yes <id>)

The fault was then written by hand on the drawn line. The choice of candidates is ours; the
line within them is the draw's. Some categories have one candidate (the P0 gate, the page
compare); the three RI rules share one line of ``brio_uart_rx``, so m26 to m28 are three
different edits of that line. 25 of the 32 rows are in control logic (conditions, enables,
priorities, state sequencing), 7 in data (values stored, compared or returned).

Rows m33 to m46 were drawn the same way, once, at commit cbeac1b, over the units that came
after the first draw:

=============================  =====  =========================================================
units                          rows   categories
=============================  =====  =========================================================
supervisor                     3      ``brio_rstsup``: the drive's release; ``_debounce``: the
                                      run; ``_wdt``: the watchdog's count taps
emulator core and self-test    4      ``brio_pmem``: the port arbiter, the loader's service
                                      rules; ``brio_pmem_march``: the sequence, the compare
fetch path                     2      ``brio_pmem_fetch``: the request and states;
                                      ``brio_bus_fe``: the PSEN terms
port extensions, drive modes   3      ``brio_portx``: the PM registers, the pin-change flag;
                                      ``brio_qport``: the pull-up window and mode table
identification                 1      ``brio_ident``: the register fields
top                            1      ``brio_ports``: the release-2 wiring (PSEN's
                                      synchronizer, the extension units' connections, the
                                      tie-offs of absent extensions)
=============================  =====  =========================================================

Besides repeated lines, the candidates leave out the top's tie-offs that nothing built reads
(``port_mode``, ``port_mode_next``, ``pin_sync_all`` and ``fetch_rsp`` with their units
absent); ``draw.txt`` names them. 9 of the 14 rows are in control logic and 5 in data; over
all 46 rows, 34 and 12.

Running them
~~~~~~~~~~~~

For every row the script copies ``Makefile``, ``rtl/`` and ``tests/`` to
``build/mutants/<id>``, replaces the line (and fails the row if the old text is not there
exactly once, so a table made stale by an RTL change shows at once), builds with the
Makefile's own rules only the benches its runs need, and runs them in order until one fails.
A kill is a ``FAIL`` line (a failed check of the bench or its cycle watchdog) or a failed
assertion (``%Error`` with "Assertion failed"; the design's own assertions run in every
test). Any other ``%Error``, a wall-clock time-out or a crash without such a line is no
result, and a mutant that does not build is
invalid; both fail ``make mutants``. Before any mutant, the same runs must all pass on an
unmodified copy (``build/mutants/base``), or the script stops. At most two mutants run at
once. Unit benches are used where they reach the fault; the bus front end, the ports, the
serial port, the interrupt combiner and the read combine need ``tb_top`` in its default
configuration. Of the later rows, the supervisor's run on ``tb_top``'s ``rstsup``
configuration (its short times), the emulator core, self-test and fetch unit on ``tb_pmem``,
and the port extensions, drive modes, identification registers and top wiring on the
``portx`` and ``ports8`` configurations, and the bus front end's PSEN row (m41) on the
emulator's ``pmem`` configuration.

A survivor with a configuration ``tests/mutants/<id>.eqy`` is checked with eqy against the
unmodified RTL (``read_slang -D SYNTHESIS``, the ``sat`` strategy) and counts only when eqy
proves the two equivalent; as a check of the setup, the m12 configuration pointed at the
non-equivalent m10 copy fails (run by hand once, not by the target). Any other survivor needs a new test, or is one of at most two
waived with a reason. ``make mutants`` prints the table and fails on any row that is not
killed, proved equivalent or waived.

New tests
~~~~~~~~~

Tests written for survivors, and for a mutant that only an assertion of the design caught,
are in ``tests/top/tests_mutants.sv`` (a test program of ``tb_top`` like the others) and
listed in ``tests/cases/top_mutants.txt``, so ``make test`` runs them too. Their expected
values come from the reference model.

============================  ===============================================  ===========================
test                          checks                                           runs
============================  ===============================================  ===========================
``uart_majority``             32 mode 1 frames, each with a 0 glitch on        default (1: Timer 1; 2:
                              sample 8 alone of one data bit that is 1 (the    Timer 2)
                              eighth sixteenth of the bit, less an eighth of
                              a sixteenth at each end): the model's frame is
                              the byte sent; SBUF is scored after each frame
``uart_ti_mode0_collision``   mode 0 transmissions with an SCON write of       default (1)
                              TI = 0 committed one cycle before, in and one
                              cycle after the cycle of the TI set, aimed from
                              the model's last shifted bit with the Timer 2
                              program's edge arithmetic: the set wins in its
                              own cycle; SCON is scored against the model
``rstsup_wdwf_timeout``       the watchdog at WDSEL 0, WDWF cleared after the  rstsup (1)
                              early warning: after the timeout and the reset
                              it causes, WDWF still reads 0 (the warning is
                              at T/2 only); RSFLAG and RSCAUSE are scored
                              against the model and the chapter
============================  ===============================================  ===========================

Last result
~~~~~~~~~~~

All 46 rows were run last on commit cd52cc6, the tree with the emulator's access register
between the port arbiter and the macro pins, the fetch unit's WAIT3 and the self-test's third
compare stage, with ``tests/mutants/run_mutants.sh`` and their ids, in three batches, each
after its own sanity run and beside other builds on the 8-core machine; the result column of
the table holds these runs' results.

=====================================  ===========  ==========  ==========
rows                                   sanity runs  wall time   CPU time
=====================================  ===========  ==========  ==========
m33 to m46                             22           31 min      76 min
m12, m17 to m20 and m32 (eqy again)    11           7 min       19 min
m01 to m11, m13 to m16, m21 to m31     36           14 min      44 min
=====================================  ===========  ==========  ==========

The third batch ran with the script's rule that a ``%Error`` line kills only as a failed
assertion; every ``%Error`` kill of the first two batches is a failed assertion as well (read
in their logs), so that rule gives them the same results. Before this, m01 to m32 had last run
on commit d3e6b8e, m33 to m40 and m42 to m46 on the commits that added them, and m41 once
the emulator's top-level list had landed.

- 44 of 46 killed: 24 by a check of the bench (a model comparison, a bus monitor or pin
  check), 20 by one of the design's own assertions (m02, m03, m04, m05, m08, m20, m27, m29,
  m30, m31, m33, m34, m35, m36, m38, m40, m41, m42, m43, m44).
- 2 proved equivalent with eqy, both proofs run again by the script on this commit: m12 (an
  extra update of THx in mode 2 writes the value it holds) and m32 (the combined hit has no
  consumer). ``brio_ports.sv``, m32's file, changed since the previous proof; m12's
  ``brio_timer01_counter.sv`` did not, but its proof also reads the package, which did.
- None waived, none open.

Every row was killed by the same run as in its previous result. What changed: m36 is now
caught by the emulator's assertion that at most one access is presented a cycle
(``a_one_presented``; before, by ``tb_pmem``'s comparison of the SRAM access), m38 by the
emulator's ``a_idle_after_read`` (before, by the SRAM wrapper's idle cycle after a read);
m20 and m40 stop at the same assertions on moved lines, m39 one cycle later (cycle 4145, for
the access register's cycle), and the ``FAIL`` lines of m19 and m21 carry the bench's pull-up
column beside ``pin_o``.

The 20 rows caught by an assertion were run again by hand on their copies on the same commit,
through the same runs in order, with every assertion off (``+verilator+noassert``, the
design's and the bench's). 18 fail on a check of the bench: the timebase's tick and phase
checks (m02, m03, m05), the reset model (m04), the register comparison of the timers and
the serial port (m08, m27, m30), the pin model (m20, m42, m44), the serial line against the
model (m29), irq_no against the model (m31; m43 at ``pcint``'s check that irq_no is not
released while PCIF is cleared during a mismatch, which that test gained after m43's previous
run), the supervisor's ``rst_host_o`` (m33, m34) and ``tb_pmem``'s comparison of the macro
pins (m36, m38, m40). Two pass:

- m35: no named run sees a second warning at T that coincides with the timeout (WDWF is
  already set from T/2 unless the host cleared it in between). ``rstsup_wdwf_timeout`` (New
  tests) was written for it: run by hand on the m35 copy, it fails with assertions off at the
  model's comparison of RSFLAG (81h read, 80h expected), and with them on at the design's
  warning assertion first.
- m41: no run sees a MOVX read that PSEN fails to void. The raw gate keeps P0 released while
  PSEN is low, ``pmem_bad_psen_rdwr`` raises PSEN only after RD and reads the P1 latch, and
  the host cycles of ``pmem_mix`` keep PSEN high inside a read. It still needs a test: a MOVX
  read of PMDATA (pointer in the window, BUSY = 0) with PSEN qualified low inside the RD pulse
  and high again before RD rises; P0 must stay released until RD rises and PMPTR must not
  increment. By the RTL as read (not run), m41 keeps the drive flop set, so P0 would be
  driven again once PSEN is high, and the read's done pulse would increment the pointer.

The first full run, on commit 67a4433 before the supervisor, coverage and formal work joined,
had left m25 and m30 alive; the tests written for them (New tests) kill them in this run
too. m25 (majority) passed ``uart_false_start`` (seeds 1 and 2), whose glitches avoid
the middle samples, and ``uart_mode1``; ``uart_majority`` kills it. m30 (a host SCON write
beating the TI set in its cycle) passed ``uart_irq``, ``uart_sbuf_busy`` and ``uart_mode1``,
none of which aims a write at that cycle; ``uart_ti_mode0_collision`` kills it (the design's
assertion that a TI set is kept fires in the collision cycle). The runs named for m11 were
corrected after its first run: ``t01_overflow_examples`` (modes 1 and 2 only) and
``t01_random`` (whose mode 0 counts did not reach an overflow with TL[7:5] not 111b) let it
survive; ``t01_collision`` kills it. m07 passes ``t01_counter``, which drives GATE on Timer 1
only, and is killed by ``t01_random``.

Over the whole table: 44 of 46 killed, 2 proved equivalent, none waived, none open.

Formal
------

``make formal`` runs SymbiYosys on one harness per unit (``tests/formal/fv_<unit>.sv``), each
with its ``.sby`` file and one task per parameter set, two tasks at a time. Every property is a
``prove`` task with the smtbmc engine on Yices: k-induction, so a PASS is a proof for every
trace from reset, not a bounded run. Every task that does not end PASS (FAIL, UNKNOWN from an
induction step that does not close, ERROR, a missing status) fails the target. A ``cover``
task per parameter set then reaches the unit's cover points, the triggers of its implications
(a collision of a host write with a count or an overflow, a qualified strobe, a void access,
the 24th edge, a phase wrap), so that no proof holds vacuously; an unreached cover fails the
target too. Invariants with no trigger (``state_legal``, ``phase_in_range``) have none.

How the properties are written. Yosys reads the design through ``read_slang``, which takes
only immediate assertions and a clocked ``assert property`` of one expression. Each proved
property therefore stands twice at the end of its module, inside the ``ifndef SYNTHESIS``
block:

- under ``ifdef FORMAL``, as one expression, with small formal-only flops holding the previous
  cycle's values that ``$past``, ``$stable`` and ``|=>`` read (names ending ``_prev_q``); the
  properties are named ``f_<name>`` and the cover points ``c_<name>``;
- otherwise, as the concurrent assertion ``a_<name>`` that Verilator checks in every unit and
  top-level run.

The formal build reads the sources with ``--no-synthesis-define -D FORMAL``. Each script first
asserts the number of assertions, covers and assumptions it read, so a property that the reader
dropped fails the run instead of passing unseen, and ``make formal`` lints the harnesses and the
formal-only code with Verilator ``-Wall`` and slang before it starts.

Assumptions sit in the harnesses only, never in ``rtl/``: reset in the first cycle
(``fv_start``), then every input and the reset free; the tick struct follows brio_timebase
(``fv_tick_rules``: no tick in reset, never two cycles in a row, ``mc`` only with ``state`` at
S1P1, ``state`` only with ``osc`` at a P1 phase, the phase in 0..11); in the timebase harness
the core reset is low whenever the power-on reset is. The bus front end is proved with its
three strobe filters inside and the Timer 0/1 unit with its counters and flags inside, so their
assertions hold there too; each is also proved alone, with free inputs.

.. list-table:: Formal tasks
   :header-rows: 1
   :widths: 22 30 48

   * - unit (``.sby``)
     - parameter sets (tasks)
     - properties (``f_`` and ``a_`` names)
   * - brio_strobe_filter (``strobe_filter``)
     - ``min_strobe`` 2, 3, 4 with idle level 1 and 0: 6 proofs, 6 covers
     - ``change_after_run``: no level change (rise or fall pulse) before ``min_strobe`` samples
       equal to the new level; ``run_sets_level`` (``a_high_run_sets_level``,
       ``a_low_run_clears_level``): a full run of ``min_strobe`` equal samples leaves the level
       equal to them, so a run that differs from the level changes it on its last sample;
       ``rise_marks_change``, ``fall_marks_change``: a pulse exactly when the level changes
   * - brio_bus_fe (``bus_fe``), with its filters
     - ``min_strobe`` 2, 3, 4 without the emulator, 2 and 4 with one bank and the fetch unit
       inside: 5 proofs, 5 covers
     - ``oe_needs_rd_low_wr_high`` (without the emulator): ``p0_oe_o`` never high with
       ``wr_n_raw_i`` low or ``rd_n_raw_i`` high; with it ``oe_one_strobe_low``: WR high and
       exactly one of RD and PSEN low, ``no_drive_with_psen_low``,
       ``no_write_while_psen_low``, ``read_fetch_drive_exclusive``, ``p0_data_source``;
       ``read_done_one_cycle``, ``read_done_needs_rd_rise``,
       ``read_done_needs_accepted_read``, ``void_read_not_done``,
       ``read_done_write_exclusive``, ``fetch_addr_is_latched``; ``no_commit_without_wr_rise``, ``commit_needs_accepted_write``,
       ``commit_one_cycle``, ``void_write_dropped``: a write commits only on a qualified WR rise
       of an accepted write, for one cycle; one access at a time: ``accept_exclusive``,
       ``read_write_exclusive``, ``drive_is_read_state``, ``state_legal``,
       ``no_write_while_rd_low``, ``no_drive_with_wr_low``, ``read_starts_on_qualified_fall``;
       ``address_only_on_ale_fall``: the latched address changes only at a qualified ALE fall;
       ``snapshot_frozen_while_reading``: the read snapshot holds while driving
   * - brio_timer01_counter (``timer01_counter``)
     - 1 proof, 1 cover
     - ``tl_write_wins``, ``th_write_wins``: a host write beats the hardware update of its byte
       in the same cycle; ``reload``: mode 2 overflow loads TL from TH; ``wrap``;
       ``count_step``: mode 1 adds one per count; ``tl_stable``, ``th_stable``: a byte changes
       only on its own count or a host write; ``overflow_on_count``, ``split_only_mode3``
   * - brio_timer01 (``timer01``), with both counters and both flags
     - 1 proof, 1 cover
     - ``t0_write_at_overflow``: a TH0 write in the overflow tick's cycle lands and TF0 still
       sets; ``tf0_set``, ``tf1_set``: an overflow always sets TF, whatever the host writes;
       ``tf0_rise``, ``tf1_rise``, ``tf0_clear``, ``tf1_clear``; ``t0_count_on_tick``,
       ``t1_count_on_tick``: the counts change only on a machine-cycle tick or a host write;
       ``t1_mode3_holds``; ``t1_overflow_after_tick``, ``t1_overflow_pulse``,
       ``t1_overflow_not_mode3``; ``t1_free_while_split``, ``split_tf1_owner``;
       ``hit_offsets``, ``miss_reads_zero``
   * - brio_timer2 (``timer2``)
     - 1 proof, 1 cover
     - ``count_low_write_wins``, ``count_high_write_wins``: a host write beats count and reload
       of its byte; ``tf2_set_wins``, ``exf2_set_wins``: a hardware set beats a host clear;
       ``reload_lands``; ``count_changes_on_tick_or_write``: counts only on ticks;
       ``rcap_changes_on_capture_or_write``; ``baud_counts_states``, ``no_tf2_in_baud_mode``,
       ``overflow_pulses``, ``overflow_only_in_baud_mode``, ``overflow_single_cycle``;
       ``hit_own_offsets``, ``no_hit_reads_zero``
   * - brio_timer01_extint (``timer01_extint``)
     - 1 proof, 1 cover
     - ``flag_rise``, ``flag_set``: the flag rises only on a hardware set or a host write of 1,
       and a hardware set is never lost; ``level_tick``, ``edge_clear``, ``hw_set_on_tick``
   * - brio_irq (``irq``)
     - Timers 0/1, Timer 2 and serial port built, IE bit 6 absent; none of them built, an
       extension source built: 2 proofs, 2 covers
     - ``request_asserts``, ``request_releases``: ``irq_no`` is the registered request, with the
       equation written out again from the IE layout; ``irq_follows_sources``,
       ``irq_released``, ``irq_needs_ea``; ``absent_bits_zero``, ``absent_bits_read_zero``:
       absent enables are 0 and read 0 whatever the host writes; ``hit_own_offset``,
       ``no_hit_reads_zero``
   * - brio_reset_ctrl (``reset_ctrl``)
     - ``sync_stages`` 2 and 3: 2 proofs, 2 covers
     - against a reference count of consecutive oscillator edges with RST high, taken from the
       rule (two machine cycles): ``no_request_before_24``, ``detect_on_24th``: no request and
       no detection before 24 such edges; ``request_after_24``: a request right after the
       24th; ``count_follows_edges``; ``request_needs_24_periods``,
       ``request_drops_with_rst``, ``request_holds_while_rst_high``,
       ``core_in_reset_with_request``, ``release_after_request``; ``count_only_on_osc``,
       ``count_restarts``, ``count_in_range``
   * - brio_pmem_fetch (``pmem_fetch``), alone with a free fetch bus
     - windows (base, banks) (0, 1), (F, 1), (E, 2), (1, 4): 4 proofs, 2 covers
     - drive exactly in DRIVE and only with select; DRIVE only from READY with PSEN qualified
       low and RD and WR high; the fetch data register changes only at the end of WAIT3; the
       request only in the window with EN and every strobe high; one PSEN low interval an
       address load; and, against the harness's own reference of the chapter's state machine
       (WAIT1 to WAIT3, the byte taken at the end of WAIT3): the request and its address,
       select from L + 4, drive and the fetch data register, cycle by cycle
   * - brio_qport (``qport``)
     - with the drive modes, and without them: 2 proofs, 1 cover
     - never ``pin_o`` 0 with ``pin_pu_o`` 1; ``pin_pu_o`` only in quasi-bidirectional mode
       inside a window or in push-pull with latch 1; no quasi-bidirectional run of
       ``pin_pu_o`` reaches 256 cycles; ``pin_o`` follows the mode table; window start and end;
       without the modes ``pin_pu_o`` is 0 and ``pin_o`` the latch
   * - brio_portx (``portx``)
     - both features with P0-P3; a sparse port set; each feature alone: 4 proofs, 2 covers
     - PCIF set in every cycle after a mismatch, a hardware set beating a host clear; the
       register write rules through PSEL; the mode registers' next values land; the read hits
       and misses of the unit's offsets
   * - brio_rstsup (``rstsup``)
     - short times with the watchdog free and locked, the default times, a 3-cycle tick: 4
       proofs, 3 covers
     - against an assertion-only reference written from the Reset supervisor chapter: drive
       only after a reset event and from the cycle after it; held for the hold time and while
       the button is pressed; never released before the 25th counted oscillator edge; a kick
       only as 55h then AAh; the locked watchdog cannot be disabled; causes rise only with
       their event and fall only on a write of 1; WDWF's set rule; every register read
   * - brio_rst_sync (``rst_sync``), ``multiclock on``
     - 2 and 3 stages: 2 proofs, 2 covers
     - the output low whenever the input reset is low; high exactly from the ``sync_stages``-th
       consecutive clean edge
   * - brio_timebase (``timebase``)
     - 1 proof, 1 cover
     - ``phase_in_range``: phase 0..11; ``phase_steps_with_osc``, ``phase_holds_without_osc``,
       ``osc_follows_edge`` (``a_osc_follows_edge``, ``a_osc_only_after_edge``): one step per
       oscillator edge and none without; ``mc_at_s1p1``, ``mc_every_wrap``: ``mc`` exactly at
       the phase wrap; ``state_at_p1``, ``state_every_even_phase``; ``osc_edge_single``

Result: every task ends PASS: 36 proofs by k-induction (smtbmc, Yices) and 30 cover tasks with
every cover point reached (``FORMAL runs=66 passed=66``; the figures of the README's status
name the run). The supervisor's covers do not reach the watchdog's warning and timeout, at
least 1,024 and 2,048 cycles after a restart; their rules are proved, and the top-level
supervisor tests reach both.

Found on the way. The filter's earlier concurrent assertion, ``min_strobe`` consecutive
samples that differ from the level are followed by a change, is false: the first sample of a
return run differs from the level just changed, so the run can straddle a change (idle 1,
``min_strobe`` 2, samples 0, 0, 1: the level falls on the second 0 and no pulse follows the
pair 0, 1). The RTL is right; the assertion is now stated over equal samples
(``run_sets_level``). Verilator never reported the false form, although the unit bench drives
that very pattern, and a small test shows ``d ##1 d |=> rise || fall`` unreported on a trace
where it fails while the one-cycle ``d |=> ...`` fires: a concurrent assertion with a
multi-cycle antecedent (``##``, ``[*N]``) can miss failures in Verilator 5.052, so for those
properties the proof, not the simulation, is the evidence.

Each task's log and status are in ``build/formal/``. A change that breaks a property shows
there as FAIL, with a counterexample trace, or as UNKNOWN where the induction step fails.

Coverage
--------

``make coverage`` runs ``make test``, whose benches are all built with Verilator
``--coverage-line --coverage-user`` (``+define+TB_COVERAGE`` adds the functional coverage
module) and whose runs, the sigrok-cli check included, each write one data file into
``build/coverage``; it then merges them and checks the data::

   test lists --> run_tests.sh --> one .dat per run --> verilator_coverage -write merged.dat
                  (COVERAGE_DIR)                                    |
                                                                    v
   tests/coverage/exclusions.txt -----------------------> tests/coverage/report.py

``tests/coverage/report.py`` prints, for every file of ``rtl/brio_ports.f`` and in total, the
lines (every source line named by a line or branch point) and branches (Verilator's
if/else and ?: points) hit, summed over instances and configurations, then every uncovered
line and branch and the hits of each covergroup. It fails on a run of the lists that wrote
no data, an RTL file with no points (the package excepted), an unparsed line, an exclusion
that matches nothing, a file or the total under 90% of lines or of branches, and a
functional bin never hit. Only ``rtl/`` counts; bench, model and test code are left out.

Exclusions, each with its reason, are in ``tests/coverage/exclusions.txt``: the
```ifndef SYNTHESIS`` blocks (assertion-only history flops, counted by Verilator but not in
the netlist; their assertions run in every test) and single lines named with the text they
hold.

Functional coverage (``tests/top/tb_coverage.sv``) samples only the bench's pins, the bus
monitor's reference filters and the reference model, never the DUT. The bins are counted
bench events rather than ``cover property``: at every falling clk_i edge the module compares
the model's counters and registers with their values one cycle earlier (a count, an
overflow, a frame, a false start, an ignored SBUF write) and takes the commit the model
applied at the rising edge in between from its pending-write queues, so a collision bin is
hit only when the commit and the hardware update fall in the same cycle. Verilator takes plain
crosses but ignores ``binsof`` and ignore bins, so combinations that cannot occur are kept
out by splitting the groups, not by ignoring bins; ``get_coverage()`` returns 0, so the
script reads the bins from the data file.

==============================  ================================================================
covergroup                      bins
==============================  ================================================================
``cg_access``                   read, write x port pin, port latch, timer, serial, IE, unused,
                                off-page x 1.2, 6, 12 MHz: each qualified RD or WR fall with the
                                other strobe high and an address latched
``cg_bad_input``                one bin per row of *Bad input* (RD and WR glitches apart): short
                                ALE, low glitch in ALE, RD glitch, WR glitch, RD and WR low
                                together, off-page, no ALE since reset, unused offset, absent
                                unit's offset, read-only bit written, TH/TL write in the overflow
                                machine cycle, flag written 0 as it sets, mode 1 zero stop with
                                SM2, frame with RI set, false start, SBUF busy, xtal_i stopped,
                                short host RST, reset in an access, reset in a frame, pin low
                                with latch 1
``cg_timer0``, ``cg_timer1``    mode (0-3; Timer 1 0-2) x C/T x GATE x overflow, one sample per
                                count the model makes
``cg_split``                    Timer 0 in mode 3: Timer 1 mode 0-2 x C/T x overflow (Timer 1
                                running on its C/T source alone)
``cg_split_th0``                TH0 counts in mode 3, with and without TF1
``cg_timer2``                   auto-reload, capture, baud x overflow, T2EX event x C/T2
``cg_timer2_baud``              baud overflows with RCLK only, TCLK only, both
``cg_serial_variable``          modes 1 and 3 x SMOD x Timer 1, Timer 2 x loaded, lost with RI
                                set, SM2-filtered, false start
``cg_serial_stop0``             mode 1 zero stop bit loaded (SM2 = 0) x SMOD x source
``cg_serial_fixed``             mode 2 x SMOD x the four outcomes
``cg_serial_shift``             mode 0 loaded, lost with RI set
``cg_collision``                each rule of *Registers*, Same-cycle collisions, as the unit
                                chapters apply it, hit in the cycle the model applies the commit
                                in: count byte write at a Timer 0/1 count; TL2/TH2 write at a
                                count and at a reload; RCAP2 write at a reload and at a capture;
                                TF0/TF1, edge-mode IE0/IE1, TF2/EXF2 and TI/RI written 0 as they
                                set; a control bit changed at a tick; level-mode IE0/IE1 written
                                at a tick; SCON written as RB8 loads; SBUF written while busy;
                                TH/TL written at the overflow tick and later in its machine
                                cycle; RI cleared as a frame is lost
==============================  ================================================================

``+COV_TRACE`` prints each bad-input and collision hit with its time. The tests of
``tests/top/tests_cover.sv`` (list ``tests/cases/top_cover.txt``) fill what the other
programs leave open: ``cover_timers``, ``cover_timer2`` and ``cover_serial`` sweep the
crosses above; ``cover_collisions`` aims host writes at the exact clk_i edge of a tick, an
overflow or a flag set at 12 MHz, where a machine cycle is 96 clk_i cycles, taking the edge
of a serial flag from a first frame started at the same phase; ``cover_strobe_swap`` swaps
RD and WR in one pin change, both ways.

Checks outside CI
-----------------

CI runs ``make lint test elab formal coverage``. ``make mutants`` (*Mutants*), ``make synth``,
``make pnr`` and ``make gates`` (*Targets*) run outside it: each takes longer than CI's bound
allows beside the others, or needs the flow's large runs.

Port extension tests
--------------------

``tests_portx`` (``tests/cases/top_portx.txt``) tests the release-2 port features of the
*Ports* chapter against ``ref_portx``, the port extensions' part of the model, written from
that chapter: the A0h-AFh registers, each pin's mode and the mode table, the pull-up windows
counted from the model's own ``osc`` ticks, and the pin-change mismatch and flags from the
model's own copy of the synchronized pins (``sync_stages`` flops on the pins the block
sees). Every write to a port, to A0h-AFh or to IE takes effect in the model in the commit
cycle of *Bus front end* (``sync_stages`` + ``min_strobe`` + 2 clk_i edges after the WR
rise, one more where the edge guard moved the rise), so the model gives the window's W and E
and each flag's set cycle exactly. The model's ``irq_no`` equation takes the unit's source
under IE bit 6 beside the supervisor's.

Bench side:

- **Pin model.** ``tb_pins`` is ``NUM_PORTS`` (8) wide. ``tb_top`` maps the DUT's
  ``port_slots(CFG)``-sized arrays into it: a slot the DUT does not have reads ``pin_o`` FFh
  and ``pin_pu_o`` 00h, like a slot whose port is not built. A held-low pin resolves to 0
  whatever drives it high.
- **Every-cycle compare.** ``tb_top`` compares ``pin_o`` and ``pin_pu_o`` of all eight ports
  with the model's mode table. With the drive modes built they must be equal in every cycle,
  with no lag, as the model applies each write in its commit cycle; without them ``pin_o``
  is compared with the latches with the release-1 lag allowance and ``pin_pu_o`` with 00h.
  In every core reset cycle ``pin_pu_o`` must be 00h.
- **Contention monitor** (``tb_pins``), in every cycle and on every pin, with the mode the
  model holds: ``pin_o`` 0 with ``pin_pu_o`` 1, ``pin_pu_o`` 1 in input-only or open-drain
  mode, or in quasi-bidirectional mode outside the monitor's own window, fails at once. The
  window starts where the block's ``pin_o`` rises on a quasi pin (``pin_pu_o`` must rise in
  the same cycle on exactly those pins), lasts through the model's third tick plus one cycle
  and never past W + 255, and a pin whose pulse stops or whose mode leaves quasi does not get
  it back. The pulse against a held-low pin is counted (runs, cycles, longest run; a run
  over 255 fails). Push-pull high against a held-low pin prints ``BOARD_CONTENTION`` with
  port, bit and first cycle and fails unless the test declared it
  (``expect_board_contention``). Without the drive modes the monitor requires ``pin_pu_o`` =
  0 in every cycle, so every release-1 run checks it.

Configurations (``port_en`` and the ``portx`` bits; every other field as ``default``):

==================  ==============================================================
name                ``CFG``
==================  ==============================================================
``portx``           ``port_en`` 0Fh, ``modes`` and ``pcint``
``ports8``          ``port_en`` FFh, both
``ports_sparse``    ``port_en`` A1h (P0, P5, P7), both: slots 1 to 4 and 6 inside the
                    arrays are not built, the top slot is
``modes_only``      ``port_en`` 0Fh, ``modes`` only
``pcint_rstsup``    ``port_en`` 0Fh, ``pcint`` only, with the supervisor at the ``rstsup``
                    times: two sources under IE bit 6
==================  ==============================================================

=====================  ================================================  ========================
test                   checks                                            runs
=====================  ================================================  ========================
``portx_absent``       features not built: A0h-AFh read FFh before and   default (1; 1.2 MHz: 2),
                       after writes, IE bit 6 reads 0 without the        min, rstsup (1)
                       supervisor, 0-to-1 writes make no pulse, ports
                       not built read FFh at both offsets
``ports_rw``           P0..P7 through both offsets with random           default, min, portx,
                       pull-downs; ports not built read FFh and ignore   ports8, ports_sparse (1)
                       writes; every offset 00h-F7h against the model
``portx_regs``         reset values; PSEL bits 7..3 read 0; PM1, PM0     portx, ports8,
                       and PCMSK of each of the eight PSEL values;       ports_sparse,
                       PCPATn, PCIF (host set and clear), PCIE, IE bit   modes_only,
                       6; bad input: AEh, AFh, PCPATn and the indexed    pcint_rstsup (1)
                       registers of a port not built, PCIF and PCIE
                       bits of ports not built
``pu_window``          after each 0-to-1 write (both offsets, random     portx (1; 6 MHz: 2; 1.2
                       pins, a third of them held low; half of them      MHz: 3), ports8,
                       raw writes at a random phase of the oscillator    modes_only (1),
                       period) the pulse on exactly the pins of R, from  ports_sparse (6 MHz: 1)
                       W + 1 for E - W cycles as the model gives them,
                       within 2P .. 3P + 1; none after the same value
                       again, 1-to-1 or 1-to-0; pins read 0 where held
                       low (``PU_WINDOW``)
``pu_modes``           each mode on every pin of every port: the         portx, ports8,
                       window only in quasi mode, the strong high of     ports_sparse,
                       push-pull, none in open-drain or input-only;      modes_only (1)
                       pins and latch read with pins released and held
                       low; two declared ``BOARD_CONTENTION`` reports;
                       a byte of mixed modes
``pu_mode_change``     raw writes inside a pulse: pins leaving quasi     portx (1.2 MHz: 1, 2),
                       mode end it at the mode write (push-pull keeps    ports8 (1.2 MHz: 3)
                       the strong high until back in quasi), back in
                       quasi no pulse returns; a write of 0 ends it,
                       1 over 1 leaves it running, a second window
                       replaces the first
``pu_xtal_stop``       xtal_i stopped before the write, and after the    portx (1), ports8 (2),
                       first or second tick of a running window: every   modes_only (1)
                       window is 255 cycles (``PU_WINDOW_XTAL_STOP``);
                       host writes faster than the window; the mode
                       registers and a pin-change flag work; a window
                       after the restart
``portx_reset``        ``rst_ni`` and a host RST (its 24th period        portx (1.2 MHz: 1, 2),
                       inside the pulse) in the middle of a pulse:       ports_sparse (1.2 MHz:
                       ``pin_pu_o`` 0 at once, registers 00h after       1)
``pcint``              the flag without PCIE, EXT or EA; ``irq_no``      portx (1; 6 MHz: 2),
                       only with all three; a clear during the           ports8, ports_sparse,
                       mismatch does not stick and ``irq_no`` never      pcint_rstsup (1)
                       rises across it; the routine of *Host
                       use*; pin changes at random instants in a
                       cycle to ``irq_no`` low (``PCINT_LATENCY``,
                       ``sync_stages`` + 1 to + 2 periods); a glitch
                       between two clk_i edges sets nothing, one of
                       1.2 periods always sets the flag
``pcint_sources``      WDWF (set by a host write of 1) and PCIF under    pcint_rstsup (1, 2)
                       one EXT: ``irq_no`` low while either is set
``portx_random``       random port, A0h-AFh and IE writes, pull-downs    portx (1, 2; 6 MHz: 3;
                       and oscillator stops, every read and every cycle  1.2 MHz: 4), ports8 (5),
                       scored by the model                               ports_sparse (6),
                                                                         modes_only (7),
                                                                         pcint_rstsup (8)
=====================  ================================================  ========================

Release-1 tests of ``tests_bus`` also run on the new configurations: ``port_pins_latch`` and
``port_pin_low`` on ports8 and ports_sparse (their port loops visit all eight ports where
the configuration has P4 to P7), ``port_pin_low``, ``reset_mid_access`` and
``pin_change_in_read`` on portx, ``all_offsets`` on portx, ports8 and ports_sparse, and
``random_movx`` on portx (11), ports8 (12) and ports_sparse (6 MHz: 21). ``all_offsets``
does not wait for the supervisor's power-on hold, so it does not run on pcint_rstsup, as it
does not on rstsup.

The figures print as ``TARGET PU_WINDOW`` (shortest and longest window of the run, with the
limits 2P .. 3P + 1 of its rate), ``TARGET PU_WINDOW_XTAL_STOP`` and ``TARGET
PCINT_LATENCY`` (shortest and longest, in clk_i periods from the pin change).

Program-memory emulator tests
-----------------------------

``tests_pmem`` (``tests/cases/top_pmem.txt``) against the emulator's part of the reference
model, written from the *Program-memory emulator* chapter. Two configurations build it:

=============  ==============================================  ================================
name           ``CFG``                                         window
=============  ==============================================  ================================
``pmem``       ``default`` with ``pmem.banks`` 4, ``base`` 0   0000h-3FFFh, four banks
``pmem_slow``  ``default`` with ``pmem.banks`` 1, ``base`` 1,  1000h-1FFFh, one bank, drive
               ``sync_stages`` 2, ``min_strobe`` 4             up to 7 cycles after PSEN falls
=============  ==============================================  ================================

What the bench adds for the emulator:

- **Host BFM.** The bench's program memory stays off P0 for the window's addresses when the
  emulator is built (*Host-side assumptions*); elsewhere it answers as in release 1. At every
  PSEN fall the host samples P0 at its data-sheet instant, tPLIV (3 tCLCL - 150 ns) after the
  fall, and hands the byte to the fetch monitor. Tasks: ``fetch_from`` (a stream of fetches
  from a chosen address), ``movc_read`` (MOVC A,@A+DPTR: the code address with its own ALE at
  S1P2 of the second machine cycle, the byte read at tPLIV), ``raw_fetch`` and ``set_psen``
  for held-bus bad input; knobs keep free-running fetches in a loop of addresses
  (``pc_loop``) and put the first fetch after a host RST at a chosen address
  (``pc_after_rst``). PSEN low at a MOVX strobe outside held mode fails the run.
- **Fetch monitor** (``tb_fetch_monitor``). Its own copy of the bus group's synchronizer, the
  four strobe filters and the address load decides, per address load, whether the chapter
  raises a fetch request (EN from the model in the load cycle, the address in the window,
  PSEN, RD and WR qualified high). P0 driven under PSEN outside a requested fetch's
  qualified PSEN low, or with RD or WR low, fails. A served fetch's tPLIV sample must equal
  the model's ``code_byte``; a fetch outside the window or with EN = 0 must leave P0 to the
  bench's memory or the pull-ups. It measures the latency of every served fetch from the
  ``psen_ni`` fall at the pin to ``p0_oe_o`` high, fails one over ``sync_stages`` +
  ``min_strobe`` + 1 cycles (never over 8), checks the byte on ``p0_ad_o`` at that edge and
  its stability, fails a drive that outlasts the PSEN rise by more than 1 ps, and prints the
  worst per rate (``FETCH_LATENCY``, collected by ``tests/run_tests.sh`` as
  ``READ_LATENCY`` is). It also prints the smallest ALE-to-PSEN distance d = P - L of the
  requested fetches per rate, against the 4 cycles the byte needs (*Fetch latency budget*),
  and how many fetches had less. Where EN changes during a fetch, either outcome is
  accepted, and a fetch cut by a core reset is judged by ``tb_top``'s reset check alone;
  both are counted apart. ``+FETCH_TRACE`` prints every address load with its request,
  every PSEN edge and every fetch drive.
- **Written words only.** The SRAM starts from the simulator's random state, so a served
  fetch is scored only where the model holds the word as written since power-on
  (``code_known``); the tests fetch only words they have written (free-running fetches stay
  in a loop over the first loaded region) and fail on any served fetch from another word.
- **Bus monitor.** With the emulator built, a read is accepted only while PSEN's qualified
  level is high and becomes void when it falls, and a drive with RD and PSEN both low fails.
- **Fault injection.** ``set_stuck_at`` on the bank's SRAM model and the same fault declared
  to the model with ``declare_stuck_at``.

============================  ================================================  ========================
test                          checks                                            runs
============================  ================================================  ========================
``pmem_absent``               not built: 80h-8Fh read FFh and ignore writes;    default (1); min (1.2
                              fetches from 0000h: P0 never driven under PSEN    MHz: 1)
``pmem_load``                 reset values; the window's first and last bytes   pmem (1; 6 MHz: 2; 1.2
                              and every bank boundary loaded through the        MHz: 3); pmem_slow (1; 6
                              pointer and the data port and read back, the      MHz: 2; 1.2 MHz: 3)
                              pointer's post-increment; the pointer outside
                              the window (FFh, no increment, write ignored);
                              EN = 1: fetch streams and MOVC reads over each
                              region with MOVX to the page and off it between;
                              reload with EN = 1
``pmem_edges``                streams across the window's bottom and top and    pmem (1; 1.2 MHz: 2);
                              across every bank boundary, MOVC at the first     pmem_slow (1)
                              and last byte and one byte outside each edge,
                              with EN = 1 and EN = 0
``pmem_mix``                  random fetch streams, MOVC reads, port writes     pmem (1, 2; 6 MHz: 3;
                              and reads, off-page MOVX and reads of 80h-89h     1.2 MHz: 4); pmem_slow
                                                                                (1; 1.2 MHz: 2)
``pmem_write_protect``        WP = 1 with EN = 1 and EN = 0: data-port writes   pmem, pmem_slow (1)
                              leave the pointer and the SRAM; reads, fetches
                              and MOVC go on; WP = 0 writes again
``pmem_host_rst``             code loaded, WP and EN set, a port latch          pmem (1; 6 MHz: 2);
                              written: a board RST resets the core (latch FFh)  pmem_slow (1)
                              and leaves PMCTL, the pointer and the SRAM; the
                              first fetch after the RST is served at the
                              window's first byte; an RST while the host keeps
                              fetching from the window (drive off in every
                              reset cycle, served again after it)
``pmem_por``                  ``rst_ni`` with code loaded and EN = 1: PMCTL,    pmem, pmem_slow (1)
                              the pointer and PMTSTAT read 00h, window fetches
                              are not served, the SRAM keeps its bytes
``pmem_selftest``             figure: a start written on the held bus, BUSY     pmem, pmem_slow (1)
                              timed on the latched PMTSTAT at ``p0_ad_o``
                              against 15N + 2 cycles from the commit and
                              against the model's BUSY; DONE, no FAIL,
                              first-failure registers 00h, the array 00h
``pmem_selftest_fault``       a stuck-at-1 cell (last bank) and a stuck-at-0    pmem, pmem_slow (1)
                              cell (bank 0), each injected and declared: FAIL,
                              DONE, PMTFAL/PMTFAH at the cell's word and bank,
                              PMTFEL 1 (stuck at 1, M1's r0) or 2 (stuck at 0,
                              M2's r1), PMTFDAT the byte read; the cell after
                              the test
``pmem_bad_selftest_start``   start with EN = 1, with WP = 1 and while BUSY:    pmem, pmem_slow (1)
                              REFUSED; START = 0 does nothing; EN = 1 written
                              while BUSY stays 0; PMDATA reads FFh and ignores
                              writes while BUSY; REFUSED kept after the test
``pmem_bad_psen_rdwr``        held bus: PSEN then RD low, RD then PSEN low, WR  pmem, pmem_slow (1)
                              under PSEN at the page and in the window: no
                              drive, the write dropped; a plain fetch served
                              after
``pmem_bad_psen_short``       PSEN pulses of ``min_strobe`` - 1 samples: no     pmem, pmem_slow (1)
                              drive; a short high glitch inside a served PSEN
                              low keeps the fetch; PSEN already low at the
                              address load; two PSEN pulses after one ALE; an
                              ALE falling during a fetch
``pmem_bad_fetch_outside``    raw fetches one byte below and above the window   pmem, pmem_slow (1)
                              with EN = 1, at its first and last byte with EN
                              = 0: no drive
============================  ================================================  ========================

The self-test's BUSY figure prints as a ``TARGET pmem_selftest_busy`` line, the fetch latency
as ``FETCH_LATENCY`` lines per configuration and rate.
