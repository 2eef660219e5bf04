Bus front end
=============

brio_bus_fe turns the host's multiplexed bus into register accesses. It latches the
address on every qualified ALE fall, decides whether a RD or WR low interval is an access
to the page, drives read data on P0 within 8 clk_i cycles, and commits writes as one-cycle
requests on the SFR interface.

::

   ale_i ---> brio_sync ---> strobe filter (ALE) --- qualified fall ---+
   p0_ad_i,                                                           v
   p2_a_i ---> brio_sync ---> history line (min_strobe deep) ---> address latch
                                                                      |  A15..8 == page ?
   rd_ni ---> brio_sync ---> strobe filter (RD) ---+                  v
   wr_ni ---> brio_sync ---> strobe filter (WR) ---+---> access sequencer ---> SFR request
                                                   |        |     ^              (offset,
                                                   |        |     | read combine  write,
                                                   |        v     |               data)
                                                   |   read-data register --> p0_ad_o
                                                   |   drive flop --+
   rd_ni, wr_ni (raw) -----------------------------+----------------+--> AND --> p0_oe_o

Strobe qualification
--------------------

Each of ALE, RD and WR has its own brio_strobe_filter. The filter holds a *qualified
level*, a flop, and changes it only after ``min_strobe`` consecutive synchronized samples
that are equal to each other and differ from it. The rule is the same in both directions,
so a glitch can neither start nor end a strobe. Reset levels: ALE 0, RD 1, WR 1.

The qualified level changes at the clk_i edge that takes the ``min_strobe``-th sample. In
pin time, with T the clk_i period:

===================================  =============================
pin pulse (either polarity)          result
===================================  =============================
shorter than (``min_strobe`` - 1) T  always ignored
longer than (``min_strobe`` + 1) T   always accepted
in between                           depends on the sampling phase
===================================  =============================

The host's shortest strobe at 12 MHz is ALE at tLHLL >= 127 ns (12 T), far above the
acceptance bound of 52 ns at ``min_strobe`` = 4.

Address latch
-------------

On each qualified fall of ALE the block latches A7..0 and A15..8. The qualified fall comes
with ALE's ``min_strobe``-th low synchronized sample, ``sync_stages`` + ``min_strobe`` - 1
to ``sync_stages`` + ``min_strobe`` clk_i periods after the pin fell, which at 12 MHz can
be later than the host's address hold after ALE (tLLAX, 48 ns, under 5 clk_i periods). So
the front end keeps a history line of the last ``min_strobe`` synchronized AD/A words and
latches the word that was sampled together with ALE's first low synchronized sample, the
one aligned with the start of the qualified low run. In pin time that is the word present
at the first clk_i edge that sampled ALE low: 0 to 1 clk_i period after ALE fell, while
the address is still held.

- **Every qualified ALE latches**, code fetches included; the block does not know which
  ALE pulse belongs to which bus cycle. The MOVX address survives because the host skips
  the ALE pulse that would follow it (*MCS-51 Series Microcontroller: Structure and
  Principles*, chapter 2, ALE/PROG pin description; *8051 Microcontroller Notes*, pin
  section): during a MOVX the host emits no ALE between the data address and the end of
  RD or WR.
- An ALE pulse shorter than ``min_strobe`` samples is ignored and the previous address is
  kept. A short low glitch inside an ALE pulse is ignored in the same way.
- From core reset until the first qualified ALE fall the latched address is *invalid*
  and no access is accepted; it resets to 0000h, so until then the read-data register
  follows offset 00h. This keeps a strobe that was already low when reset released
  from becoming an access to a stale address.

Access sequencing
-----------------

An access is one qualified RD or WR low interval, from its qualified fall to its
qualified rise. It is **accepted** at the clk_i edge where the qualified fall is first
seen, if all of these hold:

- the latched address is valid and its A15..8 equals ``CFG.page``;
- the other strobe's qualified level is high.

An accepted access becomes **void** if the other strobe's qualified level goes low in
any cycle before the access's own qualified rise. RD and WR low together therefore make no
access, and P0 stays released (the raw-pin gate below releases it even before the
qualified levels catch up). A glitch on the other strobe shorter than ``min_strobe``
samples does not void an access. With the program-memory emulator built, PSEN counts as
a third strobe: an access needs both other strobes high and becomes void when either goes
low (*Program-memory emulator*, Bus front end with the emulator).

A strobe that is low across a core reset release is not an access (address invalid), and
a new qualified fall is needed for the next one.

Reads
-----

- **Read-data register.** While no read is in progress, the read-data register loads the
  read combine's answer for the latched offset in every cycle (FFh for an unimplemented
  offset; the page plays no part in this). At read acceptance it loads for the last time and then
  holds until the qualified RD rises: a running timer or an arriving serial frame cannot
  change the byte under the host's sampling edge. ``p0_ad_o`` is this register. It loads
  again at the end of the cycle after the rise's cycle (the first with the qualified RD
  high), so ``p0_ad_o`` follows from the second cycle after the rise; after a void read
  likewise, counted from the first cycle with the other strobe's qualified level low.
  Reset value FFh.
- **Drive flop.** Sets at read acceptance; clears at the qualified RD rise, when the read
  becomes void, and at core reset.
- **Output enable.** ``p0_oe_o`` = drive flop AND NOT raw ``rd_ni`` AND raw ``wr_ni``.
  P0 is released within a gate delay of RD rising or WR falling, whatever the
  synchronizer and filter latency. This is the block's only combinational input-to-output
  path; the timing constraints bound it to less than one clk_i period at the slow corner.
- **No side effects.** A read changes no state: reading SBUF does not clear RI, reading
  TCON clears no flag. The one exception is the program-memory emulator's data port
  PMDATA, whose pointer advances at the read's end (the SFR request's ``read_done``,
  *Program-memory emulator*, Loader).

The byte read is the register value at the acceptance edge, about ``sync_stages`` +
``min_strobe`` cycles after RD fell; a pin offset returns the synchronized pins at that
edge.

Writes
------

- At write acceptance the synchronized ``p0_ad_i`` word is captured. In pin time it is the
  word present ``min_strobe`` to ``min_strobe`` + 1 clk_i periods after WR fell; the host's
  data has been valid since tQVWX before WR fell and stays valid until tWHQX after WR
  rises (margin table below).
- The write commits when the qualified WR rises: the SFR request carries ``write`` = 1,
  the latched offset and the captured data for exactly one clk_i cycle, the cycle after
  the one in which the qualified WR rises. The owning unit updates its register at the
  end of that cycle.
- A void write (qualified RD low at any cycle of the WR interval) is dropped. A write cut
  by a core reset is never committed.
- A write to an offset that no built unit implements does nothing.

The latched offset is stable through the commit: the next ALE pulse starts at least
tWHLH after WR rises and qualifies at least tLHLL later still (margin table).

MOVX cycles at 12 MHz
---------------------

Host waveforms after the external data memory read and write cycle figures of the MCS-51
data sheets, edges idealized; one character is about 21 ns (2 clk_i periods). ``xtal_i``
rises at the start of each phase. The skipped ALE is the pulse the host omits in the
second machine cycle of a MOVX.

MOVX read (``MOVX A,@DPTR``; with ``@Ri`` P2 carries the P2 SFR instead of DPH)::

                 machine cycle 1         | machine cycle 2
   state         S4      S5      S6      S1      S2      S3      S4      S5
   phase         P1  P2  P1  P2  P1  P2  P1  P2  P1  P2  P1  P2  P1  P2  P1
   xtal_i        /~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_
   ALE           ____/~~~~~~~\_______________________________________/~~~~~~~
                                             ^ skipped
   RD            ~~~~~~~~~~~~~~~~~~~~~~~~\_______________________/~~~~~~~~~~~
   WR            ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   P0 (AD7..0)   =code===<A7..A0>------------<==== read data ===>----<PCL...
   P2 (A15..8)   PCH=====<============== DPH or P2 SFR =============><PCH...
   p0_oe_o       ____________________________/~~~~~~~~~~~~~~~~~~~\___________
   instants                  a   L           A       v           R   q

Read instants (s = ``sync_stages``, m = ``min_strobe``, T = clk_i period):

====  ==========================================================================================
mark  instant
====  ==========================================================================================
a     address word captured: the first clk_i edge that samples ALE low (0 to 1 T after ALE
      falls)
L     qualified ALE fall; latched offset presented to the units by (s + m + 1) T after ALE
      falls
A     read acceptance: read-data register freezes, drive flop sets, ``p0_oe_o`` rises (at most 8
      T = 83 ns after RD falls)
v     latest time the host may need the data: tRLDV = 252 ns after RD falls
R     raw RD rises: ``p0_oe_o`` falls within the gate delay
q     qualified RD rise: drive flop clears, the read-data register follows again
====  ==========================================================================================

MOVX write (``MOVX @DPTR,A``)::

                 machine cycle 1         | machine cycle 2
   state         S4      S5      S6      S1      S2      S3      S4      S5
   phase         P1  P2  P1  P2  P1  P2  P1  P2  P1  P2  P1  P2  P1  P2  P1
   xtal_i        /~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_
   ALE           ____/~~~~~~~\_______________________________________/~~~~~~~
                                             ^ skipped
   RD            ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   WR            ~~~~~~~~~~~~~~~~~~~~~~~~\_______________________/~~~~~~~~~~~
   P0 (AD7..0)   =code===<A7..A0>----<========== write data ========><PCL...
   P2 (A15..8)   PCH=====<============== DPH or P2 SFR =============><PCH...
   p0_oe_o       ____________________________________________________________
   instants                  a   L         w Q                       C

Write instants:

====  ======================================================================================
mark  instant
====  ======================================================================================
a, L  as for the read
w     pin instant of the write data captured at acceptance (m to m + 1 T after WR falls)
Q     write acceptance (qualified WR fall seen)
C     commit: one-cycle write request after the qualified WR rise (at most 83 ns after WR
      rises); ``p0_oe_o`` stays low throughout
====  ======================================================================================

Host AC figures
---------------

The host's external data memory timing, 12-clock MCS-51 bus, tCLCL = oscillator period
(83.3 ns at 12 MHz). Formulas and 12 MHz values are those of the *DS5001FP data sheet*,
section "AC Characteristics: Expanded Bus Mode Timing Specifications", an
MCS-51-compatible part with the standard 12-clock bus; the symbols are the MCS-51 names
used in the *Philips P87C51RA2/RB2/RC2/RD2 product data*, section "AC electrical
characteristics" (whose tables are for its faster clock modes and are not used for the
figures). Only the figures the block depends on are listed.

======  =============================  ===============  ========================  =============
symbol  parameter                      DS5001FP symbol  formula                   at 12 MHz
======  =============================  ===============  ========================  =============
tLHLL   ALE pulse width                tALPW            2 tCLCL - 40              >= 127 ns
tAVLL   address valid to ALE low       tAVALL           tCLCL - 40                >= 43 ns
tLLAX   address hold after ALE low     tAVAAV           tCLCL - 35                >= 48 ns
tLLWL   ALE low to RD or WR low        tALLRDL          3 tCLCL -/+ 50            200 .. 300 ns
tAVWL   address valid to RD or WR low  tAVRDL           4 tCLCL - 130             >= 203 ns
tRLRH   RD pulse width                 tRDPW            6 tCLCL - 100             >= 400 ns
tWLWH   WR pulse width                 tWRPW            6 tCLCL - 100             >= 400 ns
tRLDV   RD low to valid data in        tRDLDV           5 tCLCL - 165             <= 252 ns
tRHDX   data hold after RD high        tRDHDV           0                         >= 0 ns
tRHDZ   data float after RD high       tRDHDZ           2 tCLCL - 70              <= 97 ns
tRLAZ   RD low to address float        tRDLAZ           0                         <= 0 ns
tQVWX   data valid to WR low           tDVWRL           tCLCL - 60                >= 23 ns
tQVWH   data valid to WR high          tDVWRH           7 tCLCL - 150             >= 433 ns
tWHQX   data hold after WR high        tWRHDV           tCLCL - 50                >= 33 ns
tWHLH   RD or WR high to ALE high      tRDHALH          tCLCL - 40 .. tCLCL + 50  43 .. 133 ns
======  =============================  ===============  ========================  =============

A15..8 on P2 is valid at least as long as A7..0 around the ALE fall and, with
``@DPTR``, holds DPH through the whole access; it has at least the margin of A7..0.

Margin at 12 MHz
----------------

All figures in ns; T = 10.42 ns (clk_i). Configurations (``sync_stages``, ``min_strobe``):
the default (2, 2) and the two slowest legal ones, (2, 4) and (3, 3), whose column gives the
worse of the two at each instant: an instant that depends on m alone is worst at (2, 4),
marked so; one that depends on s + m is the same for both. Margins exclude pad and board
delays, a few nanoseconds against margins of tens.

+--------------------+------------------+----------------+----------------------+----------+----------+
| instant            | block (2, 2)     | slowest legal  | host figure          | margin   | margin   |
|                    |                  | (2, 4), (3, 3) |                      | (2, 2)   | slowest  |
|                    |                  |                |                      |          | legal    |
+====================+==================+================+======================+==========+==========+
| address capture    | 0..10 after ALE  | same           | valid tAVLL >= 43    | 43 / 37  | 43 / 37  |
| (setup / hold)     | falls            |                | before, held tLLAX   |          |          |
|                    |                  |                | >= 48 after          |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+
| offset latched,    | <= 52 after ALE  | <= 73          | tLLWL >= 200         | 147      | 127      |
| before RD/WR low   | falls            |                |                      |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+
| RD/WR accepted     | if low > 31      | > 52 (2, 4)    | tRLRH, tWLWH >= 400  | 368      | 347      |
+--------------------+------------------+----------------+----------------------+----------+----------+
| ALE accepted       | if high > 31     | > 52 (2, 4)    | tLHLL >= 127         | 95       | 74       |
+--------------------+------------------+----------------+----------------------+----------+----------+
| write data capture | 21..31 after WR  | 42..52 (2, 4)  | valid tQVWX >= 23    | 44 / 402 | 65 / 381 |
| (setup / hold)     | falls            |                | before WR falls,     |          |          |
|                    |                  |                | held tWHQX >= 33     |          |          |
|                    |                  |                | after WR rises (>=   |          |          |
|                    |                  |                | 433 after it fell)   |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+
| drive start        | 42..52 after RD  | 63..73         | needed tRLDV <= 252  | 199      | 179      |
| (``p0_oe_o`` high, | falls            |                | after RD falls       |          |          |
| data valid)        |                  |                |                      |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+
| turnaround at RD   | drive >= 42      | >= 63          | AD floated by RD     | 41       | 62       |
| fall               | after RD falls   |                | low: tRLAZ <= 0      |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+
| data hold at RD    | held until       | same           | tRHDX >= 0           | gate     | gate     |
| rise               | ``p0_oe_o``      |                |                      | delay    | delay    |
|                    | falls            |                |                      |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+
| release at RD rise | < 10             | same           | float tRHDZ <= 97    | 86       | 86       |
|                    | (constrained     |                |                      |          |          |
|                    | path)            |                |                      |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+
| write commit vs    | commit <= 63,    | <= 83, >= 233  | tWHLH >= 43, tLHLL   | 149      | 149      |
| next address       | next latch >=    |                | >= 127               |          |          |
|                    | 212 after WR     |                |                      |          |          |
|                    | rises            |                |                      |          |          |
+--------------------+------------------+----------------+----------------------+----------+----------+

How the block figures arise, with s = ``sync_stages`` and m = ``min_strobe``: the address
is taken at the first edge that samples ALE low (0 to 1 T); the offset is latched by (s +
m + 1) T; a strobe is certainly accepted when it lasts more than (m + 1) T; write data is
the pin word m to m + 1 T after WR falls; the drive starts (s + m) to (s + m + 1) T after
RD falls; the commit's register update ends by (s + m + 2) T after WR rises, and the next
address cannot be latched before tWHLH + tLHLL + (s + m) T. Every instant has margin in
both directions at 12 MHz; at lower host rates every host figure grows with tCLCL while
the block's figures, counted in clk_i cycles, stay the same.

Read latency budget
-------------------

Requirement: at most 8 clk_i cycles (83 ns) from ``rd_ni`` falling at the pin to P0
holding the data with ``p0_oe_o`` high, for every legal configuration.

==============  ==================  ===========================  ======================================
step            clk_i cycles        what                         edge (E0 = first edge sampling RD low)
==============  ==================  ===========================  ======================================
sampling phase  up to 1             pin fall to the first edge   E0
                                    that samples it
synchronizer    ``sync_stages``     E0 to the edge that takes    E0 + s
                                    the first low sample
qualification   ``min_strobe`` - 1  the remaining equal samples  E0 + s + m - 1:
                                                                 qualified RD falls
drive flop      1                   acceptance; data already in  E0 + s + m:
                                    the read-data register       ``p0_oe_o`` rises
**worst case**  **s + m + 1**
==============  ==================  ===========================  ======================================

.. table:: Worst read latency in clk_i cycles by configuration (m = ``min_strobe``)

   ===============  =========  =========  ===============  ===============
   ``sync_stages``  m = 2      m = 3      m = 4            m = 5 (illegal)
   ===============  =========  =========  ===============  ===============
   2                5 (52 ns)  6 (63 ns)  7 (73 ns)        8 (83 ns)
   3                6 (63 ns)  7 (73 ns)  8 (illegal)      9 (94 ns)
   ===============  =========  =========  ===============  ===============

The count is of whole clk_i periods between flop edges. At the block's ports two paths add
to it: ``rd_ni`` (or ``psen_ni``) from its port to the first synchronizer flop, and the
drive flop's clock-to-output through the ``p0_oe_o`` gate to its port, each with its clock
latency. A count of 8 would leave them nothing, so the budget keeps one clk_i period for
the two together:

====================================================  ============
part                                                  clk_i cycles
====================================================  ============
whole-cycle count, s + m + 1                          at most 7
port paths: input path to the first synchronizer      1
flop and drive flop to the ``p0_oe_o`` port
**target**                                            **8**
====================================================  ============

An elaboration-time check rejects ``sync_stages`` outside 2..3, ``min_strobe`` outside
2..4, and every pair with s + m + 1 above 7, which leaves (3, 4) out: 4 is legal with
``sync_stages`` = 2 only, and 1 would give no glitch rejection at all. The slowest legal
pairs are (2, 4) and (3, 3), both 7 cycles. The layout run checks on the routed design that
the two port paths together stay within one period at both corners (Verification chapter,
``make pnr``), so every configuration that builds meets the target at its ports.

The latency path contains no tick and no xtal_i-derived state, so the worst case is the
same at every host rate; only the host's requirement changes:

.. table:: Read latency against the host's need, slowest legal configuration (the target's 8 clk_i cycles, port paths included)

   ===============  ========  =====================  ================  =======
   host oscillator  tCLCL     tRLDV (5 tCLCL - 165)  block worst case  margin
   ===============  ========  =====================  ================  =======
   12 MHz           83.3 ns   252 ns                 83 ns (8 clk_i)   168 ns
   6 MHz            166.7 ns  668 ns                 83 ns (8 clk_i)   585 ns
   1.2 MHz          833.3 ns  4002 ns                83 ns (8 clk_i)   3918 ns
   ===============  ========  =====================  ================  =======

The requirement's comparison holds as well: 83 ns is under one state (two oscillator
periods, 167 ns) at 12 MHz.

Host-side assumptions
---------------------

- RD and WR are pulsed only by MOVX; the host does not use P3.6 and P3.7 as port bits.
  A program that toggles them as port bits while P2 equals ``page`` would make the block
  drive P0 against the host's code-fetch traffic.
- P0's bus pull-ups (or the host's own drive) set the idle level; the block leaves P0 at
  high impedance whenever ``p0_oe_o`` is low.
