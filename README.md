# brio-ports

brio-ports is the digital core of a companion chip for legacy MCS-51 boards. It sits on the
host's external data bus and adds the 8051/8052 peripheral set behind `MOVX`: four
quasi-bidirectional ports, Timers 0 and 1 with the INT0/INT1 flags, Timer 2, the serial
port (modes 0 to 3) and an interrupt combiner driving an open-drain request, `irq_no`. The
host finds the peripheral SFRs inside one 256-byte page at their documented addresses minus
80h. One clock, `clk_i` at 96 MHz, runs everything; the host oscillator `xtal_i` is sampled
as data and every timer and bit time is counted from its edges. The RTL is SystemVerilog,
targeted at IHP SG13G2.

The default configuration is **release 1.0** of that peripheral set, cycle for cycle. Beside
it, the configuration can build companion units that the default leaves out, each with its
registers in the extension space 80h-FFh:

- the **reset supervisor** (power-on hold, push-button, watchdog, software reset, oscillator
  monitor and reset cause, driving the host's RST line);
- the **program-memory emulator**: the host's code fetches (PSEN cycles, MOVC included)
  served from on-chip SRAM, one IHP SG13G2 4096 x 8 macro a 4 KiB bank, with a loader over
  MOVX, write-protect and a March C- self-test;
- the **port extensions**: per-pin drive modes (quasi-bidirectional, push-pull, input-only,
  open-drain) with the 8051's accelerated pull-up on a new output `pin_pu_o`, and a
  pin-change interrupt per port under IE bit 6;
- the **eight-port expander**: P4 to P7 at 40h-70h;
- the **identification registers** at F8h-FFh, built with any of the above.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Repository

| path | contents |
|---|---|
| `rtl/` | the RTL, one module per file; `rtl/brio_ports.f` is the file list, package first, top `brio_ports` last; `rtl/lint.vlt` holds the lint waivers |
| `doc/` | the specification |
| `tests/unit/` | unit benches: strobe filter, timebase, reset controller, Timer 0/1 and Timer 2 collision cycles, the program-memory emulator (`tb_pmem`, with `tb_sram_probe` bound into the SRAM bank models), and their shared SFR driver |
| `tests/top/`, `tests/model/` | the top-level bench `tb_top` (host bus-functional model with code fetches, eight-port pin model with the strong pull-up and its contention monitor, serial peer, board RST line and push-button, bus and fetch monitors, functional coverage, test programs) and the task-level reference model (`ref_model` with `ref_timers`, `ref_timer2`, `ref_uart`, `ref_rstsup`, `ref_pmem` and `ref_portx`) |
| `tests/cases/` | the test lists (one run per line) |
| `tests/elab/` | the elaboration script over the configuration sets and an integer-parameter wrapper of the top |
| `tests/formal/` | SymbiYosys tasks and harnesses of the unit proofs |
| `tests/coverage/` | the coverage report script and its exclusions, each with a reason |
| `tests/mutants/` | the table of deliberate test bugs, how their lines were drawn, the script that applies each to a copy, and two eqy equivalence checks |
| `tests/gates/` | the gate-level bench run from X in Icarus and the top-level runs on the netlists |
| `tests/run_tests.sh`, `tests/sigrok_uart.sh` | the parallel test runner; the sigrok-cli check of `txd_o` |
| `flow/` | OpenROAD flow settings and constraints for IHP SG13G2 (`config.mk` for the default top, `config_pmem.mk` with `macro_place.tcl` and `pdn_macro.tcl` for a one-bank emulator), the timing scripts and their report checkers |
| `.ci/run` | the CI entry point |

## Build and test

Tools: Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys 0.69 with
`read_slang`, SymbiYosys with Yices, Python 3, sigrok-cli with its protocol decoders (Debian
package `sigrok-cli`), ccache (Debian package `ccache`, optional outside CI) and the IHP
SG13G2 PDK (`PDK_ROOT`): `make elab` reads the SRAM macro's Liberty file from it as a black
box. `make synth` and `make pnr` also need the OpenROAD flow scripts (`FLOW_HOME`) with the
ihp-sg13g2 platform and OpenSTA; `make gates` needs Icarus Verilog 13; `make mutants` needs
eqy.

The test command, as CI runs it:

```
make lint test elab formal coverage
```

- `make lint`: Verilator `-Wall` on the default top and ten other configurations (the
  supervisor, the emulator with one and with four banks, eight ports and a sparse set with
  both port extensions, the port extensions with no port, and the two slowest legal strobe
  paths), slang with `-Wextra -Werror` on the same eleven, and Verible's format check of
  every SystemVerilog file.
- `make test`: builds the unit benches and one top-level bench per configuration named in
  the test lists, every bench with Verilator line, branch and covergroup coverage; runs every
  line of `tests/cases/unit.txt` and `tests/cases/top_*.txt` in parallel (each from a random
  initial state, assertions on, each writing its coverage data into `build/coverage`), then
  the sigrok-cli check. It prints one line per run, the measured targets and the count; it
  fails on any failing run that is not in `tests/cases/known_issues.txt` (there is none).
- `make elab`: Yosys reads the design through slang in 615 configurations, in sets each
  crossed in full: every combination of `has_t01`, `has_t2`, `has_uart`, the supervisor,
  `portx.modes`, `portx.pcint` and `pmem.banks` (0, 1, 2, 4) at the default ports; the
  release-2 units with the sparse port set A1h; every release-1 port set with every release-1
  unit combination; those sets and FFh, 90h, A1h, 10h, 80h with every port-extension
  combination, beside all and none of the release-1 units; every legal (`sync_stages`,
  `min_strobe`) pair with and without the emulator, the supervisor and the port modes; and
  the emulator's window at bases 1h, Ch and Fh. It fails on a latch, a combinational loop,
  an undriven or multiply driven net, or an emulator configuration without exactly
  `pmem.banks` macros; it also checks that `sync_stages` 1 and 4, `min_strobe` 1 and 5, the
  pair (`sync_stages`, `min_strobe`) = (3, 4), `pmem.banks` 3 and 8 and a window past FFFFh
  each stop both read_slang and Verilator with the design's message.
- `make formal`: 66 SymbiYosys tasks (36 k-induction proofs, 30 cover runs) of the strobe filter,
  bus front end with and without the emulator, the emulator's fetch unit, Timers 0/1 and 2,
  external-interrupt flags, interrupt combiner, reset controller, reset synchronizer,
  timebase, reset supervisor, ports with and without the drive modes and the port
  extensions; any result other than PASS fails.
- `make coverage`: runs `make test`, merges its data and checks it with
  `tests/coverage/report.py`: at least 90% of the lines and 90% of the branches of every
  file of `rtl/` and in total, and every functional bin hit.

Outside CI:

- `make mutants`: the deliberate test bugs of `tests/mutants/mutants.tsv`, each applied to a
  copy of the tree and run against its tests; fails on a survivor not proved equivalent.
- `make synth` (`FLOW_CFG=base`, the default top, or `FLOW_CFG=pmem`, a one-bank emulator with
  its macro): synthesis and pre-placement timing at both corners.
- `make pnr` (same `FLOW_CFG`): the stock OpenROAD flow to the routed layout, timed at both
  corners with extracted parasitics, reset-to-output arcs included; `flow/check_layout.sh`
  fails on a missing report or figure, a negative slack, the read-latency port paths (RD or
  PSEN to its first synchronizer flop, the drive flops to `p0_oe_o`) above one clk_i period
  together, a DRC or an antenna violation.
- `make gates` (after `make pnr`): the synthesized and routed netlists in Icarus from X with
  `tests/gates/tb_gates.sv`, and the runs of `tests/gates/netlist_tests.txt` on them in
  Verilator.
- `make test-pdk-sram`: the emulator's list `tests/cases/top_pmem.txt` on benches built with
  the PDK's own Verilog model of the SRAM macro (define `BRIO_SRAM_PDK_MODEL`) instead of the
  project's; the stuck-at run is left out and printed, as the PDK's model has no fault
  cells; fails where the model file is missing.

`.ci/run` installs sigrok-cli and ccache through apt when they are missing, checks that every
tool and the SRAM Liberty file under `PDK_ROOT` are present and runs the test command above;
it needs no HOME, and `PDK_ROOT` set as the rtl-flow machine image sets it.

A single run: `build/top_default/Vtb_top +TEST=<name> +OSC_KHZ=<kHz> +SEED=<n>
+verilator+rand+reset+2 +verilator+seed+<n>`, or `build/unit/<bench>/V<bench> +TEST=<name>
+SEED=<n> ...` for a unit bench. A bench built with coverage writes `coverage.dat` into the
current folder unless `+verilator+coverage+file+<file>` names another.

## Configuration

`brio_ports` takes one parameter, `CFG` of type `brio_pkg::brio_cfg_t`:

| field | default | meaning |
|---|---|---|
| `page` | FFh | A15..8 of the 256-byte window |
| `port_en` | 0Fh | one bit per port, P7..P0 (P4..P7: the eight-port expander) |
| `has_t01`, `has_t2`, `has_uart` | 1 | build Timers 0/1, Timer 2, the serial port |
| `sync_stages` | 2 | synchronizer depth, 2 or 3 |
| `min_strobe` | 2 | samples an ALE, RD, WR or PSEN level must hold, 2 to 4; 4 with `sync_stages` 2 only, as `sync_stages` + `min_strobe` + 1 must stay within 7 clk_i cycles (the read-latency budget keeps the eighth for the port paths) |
| `rstsup.built` | 0 | build the reset supervisor (registers 90h-94h) |
| `rstsup.tick_cycles`, `hold_ticks`, `debounce_ticks`, `osc_timeout_ticks` | 96, 50000, 10000, 10 | the supervisor's tick and times (1 us ticks: 50 ms hold, 10 ms debounce, 10 us oscillator timeout) |
| `rstsup.wdt_locked` | 0 | watchdog on from power-on and locked on |
| `portx.modes` | 0 | per-pin drive modes and `pin_pu_o` on every built port (A0h-AFh: PSEL, PM1, PM0) |
| `portx.pcint` | 0 | pin-change interrupt per port (PCPATn, PCIF, PCIE, PCMSK), under IE bit 6 |
| `pmem.banks` | 0 | program-memory emulator: 0 = not built, 1, 2 or 4 banks of 4 KiB (registers 80h-89h) |
| `pmem.base` | 0h | A15..12 of the window's first address; base + banks at most 16 |

The top's pin arrays `pin_i`, `pin_o` and `pin_pu_o` have `brio_pkg::port_slots(CFG)` slots
(the highest built port plus one; four by default). `psen_ni` is the host's PSEN, unused
without the emulator; `pin_pu_o` is 0 on every pin without the drive modes. A unit that is
not built reads FFh at its offsets, its outputs sit at their reset values and its IE bits
read 0; without the supervisor `rst_host_o` is 0 and `pb_ni` is unused. Values outside the
legal ranges stop elaboration.

## Status

Every unit of release 1 and every companion unit above is built and wired at the top, each
under its CFG fields; nothing is tied off. With the default fields the block is the release-1
block: the default suite runs unchanged, and `pin_pu_o` (four bytes of 0) and `psen_ni` are
the only new ports.

What was run for this state of the repository (`.ci/run` from a clean clone, with no HOME
and `PDK_ROOT` set, on commit ed02546, pinned to two cores of this 8-core machine with
`taskset -c 0,1`; after it, besides this README, one commit gives PMTFEL's ELEMENT width a
package constant in place of two module constants of the same value, after which `make
lint`, `make elab`, `tb_pmem`'s 13 runs and the 19 `pmem` runs of `tests/cases/top_pmem.txt`
were run again and passed):

- `make lint`: clean, Verilator and slang on all eleven configurations.
- `make elab`: 615 of 615 configurations elaborated in 44 s on 2 jobs, no latch, loop,
  undriven or multiply driven net, every emulator configuration with its `pmem.banks`
  macros; the 16 out-of-range checks (8 cases, each in both tools) refused.
- `make test`: 357 runs passed, 0 failed (59 unit-bench runs and 298 top-level runs over the
  16 bench configurations `default`, `min`, `uart_only`, `uart_t2`, `page42`, `page00`,
  `slow_sync`, `rstsup`, `rstsup_locked`, `pmem`, `pmem_slow`, `portx`, `ports8`,
  `ports_sparse` (P0, P5 and P7), `modes_only` and `pcint_rstsup`), and the sigrok-cli check
  passed in serial modes 1, 2 and 3. No run is on the known-issues list.
- `make formal`: 66 of 66 tasks PASS (62 s of task time).
- `make coverage`: lines 1204 of 1204 and branches 330 of 330 (100%) of `rtl/` after the
  exclusions of `tests/coverage/exclusions.txt`, each with its reason (the `ifndef SYNTHESIS`
  assertion blocks, unreachable `default` arms, the SRAM model's write-through arms that the
  wrapper never presents, and the bank wrapper, which is wiring only); 275 of 275 functional
  bins in 13 covergroups.
- `.ci/run` took 23 min 45 s of wall time and 46.7 CPU-minutes (44.0 user, 2.7 system) on the
  two cores, within the 60-minute bound for a 2-core machine (other work ran on the machine,
  so the wall time is an upper bound; the apt installs were skipped, sigrok-cli and ccache
  being present). An earlier run of the same checks on commit e378296 took 20 min 56 s. The
  model's fast code is built at `-Og`, which compiles in under half of `-Os`'s time and runs
  as fast.

Targets as `make test` measured them (the figures are the requirements' and the
specification's):

| target | measured |
|---|---|
| read latency at most 8 clk_i cycles (83 ns) | worst 5 cycles (52.1 ns) at 1.2, 6 and 12 MHz in `default` and in every other configuration with `sync_stages` 2 and `min_strobe` 2; 7 cycles (72.9 ns) at the slowest legal pairs, in `slow_sync` (`sync_stages` 3, `min_strobe` 3) and `pmem_slow` (2, 4), in zero-delay simulation; the eighth cycle is the port paths', at most 1.371 ns on the routed designs (`make pnr`, below) |
| Timer 0, mode 1, 65536 - 50000: an overflow every 600,000 oscillator periods over three overflows | intervals 600000, 600000, 600000 periods (`timer0_50000`) |
| serial mode 2: 64 (SMOD 0) and 32 (SMOD 1) oscillator periods a bit, each `txd_o` edge within one clk_i period (10.42 ns) of ideal | largest edge error 9.47 ns (SMOD 0) and 7.26 ns (SMOD 1) at 11.059 MHz (`uart_mode2_period`) |
| code byte on P0 within 8 clk_i cycles of `psen_ni` falling, on every served fetch at 1.2, 6 and 12 MHz (FETCH_LATENCY) | worst 5 cycles (52.1 ns) in `pmem` (4 banks, base 0); 7 cycles (72.9 ns) in `pmem_slow` (1 bank at base 1, `sync_stages` 2, `min_strobe` 4), in zero-delay simulation, the eighth cycle kept for the port paths; ALE to PSEN at least 7 cycles at 12 MHz where the fetch needs 4 |
| P0 released within a gate delay of `psen_ni` rising | 0.000 ns in simulation on every served fetch, the fetch monitor's worst per run (the path is the `set_max_delay` bound of `flow/constraints.sdc`) |
| self-test BUSY for 15N + 2 clk_i cycles | 61,442 / 122,882 / 245,762 cycles for 1, 2 and 4 banks (`tb_pmem pmem_selftest`); 245,762 in `pmem` and 61,442 in `pmem_slow` at the top, equal to the model |
| accelerated pull-up window 2P .. 3P + 1 clk_i cycles (PU_WINDOW) | 17-24 cycles at 12 MHz (16..25), 33-47 at 6 MHz (32..49), 162-240 at 1.2 MHz (160..241) in `portx` |
| pull-up window with `xtal_i` stopped: 255 cycles (PU_WINDOW_XTAL_STOP) | 255 cycles in `portx`, `ports8` and `modes_only` |
| pin change to `irq_no`: `sync_stages` + 1 to + 2 clk_i periods (PCINT_LATENCY) | 3.018 to 3.990 periods at 12 MHz and 3.024 to 3.951 at 6 MHz in `portx` |

Reset supervisor figures, `make test` (`tests/cases/top_rstsup.txt`, configuration `rstsup`:
`tick_cycles` 4, H = 800, B = 200, O = 256 clk_i cycles), each equal to the Reset supervisor
chapter's exact figure: `rst_host_o` low from cycle 800 after power-on; high 800 cycles after
a software reset; debounce threshold 200 samples; oscillator failure 256 cycles after the
last edge; watchdog timeouts 2^(10+WDSEL) x 4 cycles for WDSEL 0 to 7 (4,096 to 524,288),
the early warning at half of each; the locked watchdog 524,288 cycles from the core's
release. `rst_host_o` is compared with the reference model in every clk_i cycle.

Layouts, `make pnr NUM_CORES=3` (IHP SG13G2, clk_i at 96 MHz, delays on every port, 0.30 ns
setup and 0.10 ns hold clock uncertainty, 0.35 ns hold at the SRAM macro's clock pin,
propagated clock, parasitics extracted from the routed design): the default top on commit
d4c7dea and the one-bank emulator (`FLOW_CFG=pmem`, with the access register) on commit
05ce643, both timed again with `flow/sta_layout.tcl` of commit a1ce475 (reset-to-output arcs
and the port paths). The synthesized netlists of the runs below are identical to the two laid
out, so both layouts stand for this tree.

| figure, slow (1.08 V, 125 C) / fast (1.32 V, -40 C) | default | emulator, one bank |
|---|---|---|
| worst setup slack | +0.881 / +1.262 ns | +0.689 / +1.188 ns |
| worst hold slack | +0.195 / +0.022 ns | +0.550 / +0.100 ns (into the macro's A_REN) |
| total negative slack, setup and hold | 0 | 0 |
| `por_rst_n` recovery / removal slack | +7.453 / +0.569, +8.998 / +0.167 ns | +6.765 / +0.831, +8.742 / +0.255 ns |
| `core_rst_n` recovery / removal slack | +6.879 / +0.439, +8.756 / +0.116 ns | +6.849 / +0.923, +8.746 / +0.310 ns |
| `rd_ni`, `wr_ni` (, `psen_ni`) to `p0_oe_o`, 6.0 ns bound, slack | +0.88, +0.94 / +1.26, +1.29 ns | +0.72, +0.91, +0.69 / +1.20, +1.28, +1.19 ns |
| read-latency port paths, input + output, against 10.416 ns | 1.132 / 0.466 ns | 1.371 / 0.556 ns |
| cells, core | 2,100; 85,921 um2 at 44% | 3,812 (586 hold buffers) and the macro; 299,714 um2 at 71% |
| power at the flow's default activity, slow corner | 2.859 mW | 4.501 mW |

Both: every net routed, 0 router DRC violations, 0 antenna violations. The emulator layout
meets fast-corner hold into the macro with `HOLD_SLACK_MARGIN` 0.20 ns in
`flow/config_pmem.mk` (see Known issues).

`make synth` on commit a1ce475 and `make synth FLOW_CFG=pmem` on commit e378296 (both corners,
pre-placement; no RTL change between them reaches a netlist):

| figure | `FLOW_CFG=base` (default) | `FLOW_CFG=pmem` (one bank at 0000h) |
|---|---|---|
| cells | 1,925 | 3,075 and 1 SRAM macro |
| area | 34,925 um2 | 55,193 um2 of cells plus 146,413 um2 of macro |
| setup slack, slow / fast | +1.087 / +1.346 ns | +0.812 / +1.237 ns |
| hold slack, slow / fast | +0.223 / +0.048 ns | +0.223 / +0.048 ns outside the macro inputs (those, -0.881 / -0.610 ns before placement, are the flow's hold repair's) |
| two-cycle read path through A_DOUT, slow / fast | -- | +10.167 / +16.628 ns |
| setup into the macro's inputs, slow / fast | -- | +9.391 / +10.017 ns |

`make gates` on the netlists of the default layout of d4c7dea: Icarus Verilog 13 with the IHP
cell models from X (`tests/gates/tb_gates.sv`) passes at 12 and 1.2 MHz on both netlists,
every output known in every cycle after reset; the 11 top-level runs of
`tests/gates/netlist_tests.txt` pass on each netlist in Verilator (22 passed, 0 failed).

`make mutants`: 46 deliberate test bugs (one-line RTL faults, on lines drawn with shuf:
m01-m32 across the release-1 units at 67a4433, m33-m46 across the supervisor, the emulator,
the fetch path, the port extensions, the identification registers and the top's wiring at
cbeac1b; 34 in control logic), each applied to a copy of the tree: 44 killed and 2 proved
equivalent with eqy (m12, m32, both proved again), none waived. All 46 rows ran on commit
cd52cc6, the tree with the emulator's access register, in three batches of
`tests/mutants/run_mutants.sh` (2 h 19 min of CPU in all); 24 kills are the benches' checks and
20 the design's own assertions.

`make test-pdk-sram` on the emulator's access-register RTL (commit 8719554 with the updated
model and benches): the emulator's list on the PDK's model of the macro, 34 passed, 0
failed, the two stuck-at runs left out and printed.

## Known issues

Each line is a missed aim, a weakness or a gap, with its reason.

- Emulator layout: fast-corner hold into the macro (+0.100 ns) is met only with a 0.20 ns
  hold-repair margin (`HOLD_SLACK_MARGIN` in `flow/config_pmem.mk`): the routed paths into
  the macro kept 0.10 ns of the 0.20 ns that the repair met on global-route parasitics, and
  the margin, global to the flow, puts 586 hold buffers on short paths across the block. One
  placement, run twice; the margin has no proven general reserve. Two earlier layouts without
  it missed hold into the macro by 0.13 and 0.081 ns.
- Emulator bench limits: rows of the emulator's Bad input table not driven at the top: PSEN
  less than 4T after ALE (the host model never comes closer than 7 cycles at 12 MHz; d = 4
  to 6 runs in `tb_pmem` and the fetch proofs only), EN = 0 written during a fetch (the monitor's path for it was never
  hit), a short ALE during a fetch, a host RST during the self-test, `rst_ni` during a write
  or the self-test (`tb_pmem` covers the resets at the unit). Stuck-at faults are single
  cells in banks 0 and 3 only. A served fetch of a word never written since power-on is a
  test failure, as a two-state simulator cannot show the SRAM's unknown contents; the BFM's
  MOVC cycle simplifies the real instruction's address phase. A PSEN high long enough to
  qualify but shorter than `sync_stages` + `min_strobe` + 1 cycles lets P0 drive the previous
  byte at the next PSEN fall (outside every host's timing; not in the Bad input table).
- Port extension bench limits: host MOVX writes land at one oscillator phase, so the window's
  range is measured with raw bus writes; mode changes inside a pulse need raw writes or a
  stopped oscillator; `irq_no` is compared with the model with a lag of up to about ten
  cycles, so single-cycle races are caught only where a test aims at them (PCIF set against
  a clear is); the rule that a PCPAT or PCMSK write counts from the next cycle is not visible
  at the top. `all_offsets` does not run where the supervisor is built (it does not wait
  for the power-on hold). Functional coverage has no bins for A0h-AFh, P4-P7 or `pin_pu_o`.
- Mutants: 20 of the 44 kills come from the design's own assertions. With the assertions off
  (`+verilator+noassert`, by hand) 18 of those 20 still fail a bench check; m35 fails only
  `rstsup_wdwf_timeout`, which is not in its row's tests, and m41 (PSEN not voiding a MOVX
  read) passes its bench: no test holds PSEN qualified low inside a PMDATA read and raises
  it again before RD rises, to check that P0 stays released and the pointer unchanged.
- The Ports chapter's source documents (*Philips 80C51 family hardware description*,
  *Philips P89LPC924/925 User manual*) could be read only in their opening pages; the
  two-period strong pull-up and the four port modes were checked against the *Philips
  87LPC764 product data*, the *Philips XA User Guide* and the *Atmel T89C51AC2 user manual*;
  the PM1/PM0 encoding and the pin-change rules are the specification's own.
- Gate level: the top-level bench does not build in Icarus Verilog 13 (unpacked structs,
  assignment patterns with member names, `inside`, unpacked array parameters, the process
  class). "From X" is checked by the small `tests/gates/tb_gates.sv` only; the top-level tests
  run on the netlists in Verilator, which is two-state and cannot show X. A netlist build
  leaves out the monitors that read internal nets, so `timer2_baud`, `timer2_reset`,
  `timer2_absent`, `timer01_modes`, `timer0_mode3` and `t01_absent` are not run on netlists,
  and neither are the emulator's BUSY measurement and the supervisor tests. No gate-level run
  of an emulator or port-extension configuration was made: `make gates` has no model of the
  SRAM macro for the netlist.
- Layout of the default top: fast-corner hold slack is thin (+0.022 ns), on direct
  flop-to-flop shift paths; the clock uncertainty is an assumption, as the requirements give
  no jitter for the 96 MHz source; power is at the flow's default switching activity.
- Verilator 5.052 can miss failures of concurrent assertions whose trigger spans several
  cycles (`##`, `[*N]`); the formal proofs carry those properties.
- Formal: the supervisor's covers do not reach the watchdog's warning and timeout (1,024 and
  2,048 cycles at the least; their rules are proved and the top-level tests reach both); the
  supervisor proof assumes that the host RST detector pulses only with the core out of
  reset; the reset synchronizer is proved under sby's multiclock model, not for
  metastability. The drive-mode proofs of `brio_qport` take the mode registers' next-value
  contract from the harness; `brio_portx` proves it separately.
- Reference model: a port write is applied at the WR rise, not in its commit cycle;
  `ref_timers` and `ref_timer2` can count a write one cycle early when the bench's edge guard
  moves its WR rise past a clock edge, which their read windows hide; the model's Timer 2
  output flops have no reset. The emulator model takes a read's acceptance and done from the
  bus monitor's RD/WR filters, which do not see PSEN.
- The serial mode 2 target runs at 11.059 MHz, as the bench sets whole kHz; `tb_timebase`
  runs 11.0592 MHz.
- Coverage: writes are counted by class of offset, not per offset. A failing run writes no
  coverage data.
- `make lint` lints eleven configurations, not all 615 (`make elab` elaborates all of them).
- `make elab` crosses the unit fields in full at the default ports and with the 15 release-1
  port sets, but of the 240 port sets that use P4 to P7 it elaborates five (FFh, 90h, A1h,
  10h, 80h), with every port-extension combination, beside all and none of the release-1
  units: the 615 configurations keep the target within the CI time.
- `tb_timer01` and `tb_timer2` still share a 17-line compare-sweep header that each writes
  against its own model.
- The emulator's reset test `pmem_reset_between_edges` drops `rst_ni` at one instant of the
  cycle (4.6 ns after an edge) and checks that no macro address or data moves and no enable
  rises before the next edge; it does not check that the enables fall, and in its W + 1 and L
  runs it takes the write's grant from the timing that the W + 2 and L + 1 runs check. A
  zero-delay simulation shows the cause the access register removes, not the race at the
  edge itself.
- Build flake: one local build of `tb_pmem` after this tree's final CI run stopped on a gcc
  12 internal compiler error (a segfault in cc1plus, two bench builds side by side); the
  rebuild of the same sources and a build from scratch passed. Not reproduced; a CI run that
  met it would fail, as a build error is never a pass.
- The read-latency port paths are measured on each routed design (`make pnr`), not bounded
  by a constraint: no SDC bounds the sum of an input and an output path, so a new layout is
  what shows a configuration meets the eighth cycle.
- The fetch harness's reference properties (`tests/formal/fv_pmem_fetch.sv`) are proved but
  not run in Verilator; the fetch unit's own assertions, which are, and `tb_pmem`'s
  cycle-by-cycle comparison with `ref_pmem` cover the same timing in simulation.
