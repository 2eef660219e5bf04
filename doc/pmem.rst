Program-memory emulator
=======================

Status: built (RTL, reference model, unit bench ``tb_pmem`` and the top-level tests of
*Verification*, Program-memory emulator tests).

The program-memory emulator, ``brio_pmem``, serves the host's code fetches from on-chip
SRAM. It watches ALE and PSEN, and when a fetch addresses its window it drives the code byte
on P0, as an external EPROM on the host's bus would. The host loads the SRAM through
registers at 80h-8Fh over MOVX, can write-protect it, and can run a March C- self-test of
it. ``CFG.pmem.banks`` builds it; the default, 0, leaves it out, and the block is then the
release-1 block cycle for cycle: ``psen_ni`` is unused, 80h-8Fh read FFh, and the bus front
end is unchanged.

The chapter also defines the identification registers at F8h-FFh, which every extension
unit shares.

Board connection
----------------

::

                +------------------------------ brio-ports -------------------------------+
   ale_i ------>|                                                                         |
   p0_ad_i ---->|  brio_sync     brio_bus_fe                      brio_pmem               |
   p2_a_i ----->|  (bus group,   ALE, RD, WR, PSEN filters        registers 80h-8Fh       |
   rd_ni ------>|   one depth)   address latch --- fetch bus ---> fetch state machine     |
   wr_ni ------>|                access sequencer                 port arbiter            |
   psen_ni ---->|                read-data register               March C- engine         |
                |                p0_ad_o mux <--- fetch response  brio_sram_1p x banks    |
                |                P0 enable gate                   (one IHP macro each)    |
                |                   ^         |                                           |
                +-------------------|---------|-------------------------------------------+
        rd_ni, wr_ni, psen_ni ------+         +---> p0_oe_o, p0_ad_o ---> P0 pad
        (raw pins, for the gate only)

``psen_ni`` is the host's PSEN pin (active low). It is a top-level input in every
configuration, unused when the emulator is not built, like ``pb_ni`` without the supervisor.
The board must not put another program memory on P0 for the window's addresses (see
Host-side assumptions).

Configuration
-------------

``CFG.pmem`` is a sub-struct of ``brio_pkg::brio_cfg_t``, as ``rtl/brio_pkg.sv`` defines
it:

::

   // Program-memory emulator (Program-memory emulator chapter). The window is banks x 4 KiB
   // of code space from A15..12 = base; each bank is one 4096 x 8 SRAM macro.
   typedef struct packed {
     logic [3:0]  base;   // A15..12 of the window's lowest address, a 4 KiB boundary
     int unsigned banks;  // 4 KiB banks: 0 = not built, 1, 2 or 4
   } brio_pmem_cfg_t;

   localparam brio_pmem_cfg_t PMEM_CFG_DEFAULT = '{base: 4'h0, banks: 0};

   // brio_cfg_t gains, after rstsup:
   //   brio_pmem_cfg_t pmem;  // program-memory emulator, not built by default

=============  =======  ==========================  =========================================
field          default  legal                       meaning
=============  =======  ==========================  =========================================
``base``       0h       0h .. Fh, with base +       the window starts at code address
                        banks <= 16                 base x 1000h
``banks``      0        0, 1, 2, 4                  window size in 4 KiB banks; 0 builds
                                                    nothing
=============  =======  ==========================  =========================================

Values outside these ranges stop elaboration. The window is the code addresses whose
A15..12 lies in base .. base + banks - 1. A code address in the window selects bank
A15..12 - base and word A11..0 of that bank. The window need not be aligned to its size
(base = 1, banks = 4 is 1000h-4FFFh); the compare is against constants.

=====  ======  =====================  ============================  =========================
banks  size    window at base = 0     SRAM macros                   macro area
=====  ======  =====================  ============================  =========================
0      --      not built              --                            --
1      4 KiB   0000h-0FFFh            1                             0.146 mm2
2      8 KiB   0000h-1FFFh            2                             0.293 mm2
4      16 KiB  0000h-3FFFh            4                             0.586 mm2
=====  ======  =====================  ============================  =========================

The macro is 236.8 um by 618.3 um (its LEF), taller than the whole release-1 core (about
300 um): a configuration with the emulator needs its own floorplan.

Cycle convention
----------------

As in the Reset supervisor chapter, every rule is stated from an *event cycle* t, the
clk_i cycle in which the unit sees the event; what the event changes reads its new value
from cycle t + 1. "Cycle c" is the clk_i cycle that begins at edge c. An SRAM access
*presented in cycle c* is the port arbiter's choice in cycle c; the access register takes
it at the end of c, so its inputs are *on the macro pins* during cycle c + 1 and the macro
takes it at the edge that ends cycle c + 1, its *access edge* (Port arbiter, Access
register).

Named events (s = ``sync_stages``, m = ``min_strobe``, T = clk_i period):

=====  ==============================================================================
event  cycle
=====  ==============================================================================
L      address load: the qualified ALE fall pulse is high; the bus front end's address
       latch loads at the end of L. With E_A the first edge that samples ALE low, L
       begins at edge E_A + s + m - 1.
P      qualified PSEN fall: PSEN's qualified level is low from P on. With E_P the first
       edge that samples PSEN low, P begins at edge E_P + s + m - 1.
R      qualified PSEN rise.
W      commit of a host write (the SFR request's ``write`` is high).
D      read done: the SFR request's new ``read_done`` is high (below).
S      commit of the write that starts the self-test.
=====  ==============================================================================

ALE and PSEN pass through the same synchronizer chain and through filters of the same
``min_strobe``, so the number of cycles from L to P equals the number of edges from E_A to
E_P: d = P - L. This count is what the SRAM read must fit in.

Bus front end with the emulator
-------------------------------

With the emulator built, the bus front end changes in six ways; built without it, nothing
changes.

1. ``psen_ni`` joins the bus group's ``brio_sync`` (reset value 1), so PSEN is sampled at
   the same edges as ALE, RD, WR and the AD/A lines.
2. A fourth ``brio_strobe_filter`` (idle level 1) qualifies PSEN with ``min_strobe``: a
   PSEN pulse shorter than ``min_strobe`` samples is ignored in either direction.
3. RD, WR and PSEN exclude each other: a read or write is accepted only while the other two
   qualified levels are high, and any accepted access (read, write or fetch) becomes void
   when either other qualified level goes low. A void write is dropped; a void read or
   fetch stops driving.
4. The P0 enable gate gains the fetch term, and the read term gains raw PSEN high (o =
   inverted input)::

      drive (read) -----------+
      rd_ni (raw) -------o----+ AND --+
      wr_ni (raw) ------------+       |
      psen_ni (raw) ----------+       +-- OR --> p0_oe_o
                                      |
      fetch drive (pmem) -----+       |
      psen_ni (raw) -----o----+ AND --+
      rd_ni, wr_ni (raw) -----+

   ``p0_oe_o`` = (read drive AND NOT ``rd_ni`` AND ``wr_ni`` AND ``psen_ni``) OR (fetch
   drive AND NOT ``psen_ni`` AND ``rd_ni`` AND ``wr_ni``). It is still the block's only
   combinational input-to-output path, now from three pins. P0 is released within a gate
   delay of PSEN rising, of RD or WR falling during a fetch, and of PSEN falling during a
   read. The top-level invariant becomes: ``p0_oe_o`` high only with ``wr_ni`` high and
   exactly one of ``rd_ni`` and ``psen_ni`` low.
5. ``p0_ad_o`` = fetch data register while the emulator's fetch select flop is 1, else the
   read-data register. Both sources and the select are flops.
6. The SFR request gains ``read_done``: high for exactly one clk_i cycle, the cycle after
   the one in which the qualified RD rises, for a read that was accepted and did not become
   void. It has the timing of ``write`` and carries the same latched offset. The data
   port's post-increment on reads needs it; no release-1 unit uses it.

The front end hands the emulator a *fetch bus* struct and takes back a *fetch response*
(type parameters, in ``brio_pkg``). The fetch bus is driven in every configuration; without
the emulator its PSEN fields read ``psen_n_q`` = 1 and ``psen_rise`` = 0 and the top leaves
it unused.

===================  =====  ========================================================
fetch bus field      width  meaning
===================  =====  ========================================================
``addr_load``        1      high in cycle L
``load_addr``        16     the A15..0 word the latch loads at the end of L (the
                            history-line word, valid with ``addr_load``)
``ale_q``            1      ALE's qualified level
``psen_n_q``         1      PSEN's qualified level
``psen_rise``        1      high in cycle R
``rd_n_q``           1      RD's qualified level
``wr_n_q``           1      WR's qualified level
===================  =====  ========================================================

=====================  =====  ======================================================
fetch response field   width  meaning
=====================  =====  ======================================================
``drive``              1      the fetch drive flop
``select``             1      the fetch select flop: ``p0_ad_o`` shows ``data``
``data``               8      the fetch data register
=====================  =====  ======================================================

Fetch path
----------

A *fetch request* is raised in cycle L when all of these hold in L:

- PMCTL.EN = 1 (EN is 0 while the self-test runs);
- ``load_addr`` lies in the window;
- PSEN's, RD's and WR's qualified levels are high.

The request presents a read of bank ``load_addr[15:12]`` - base, word ``load_addr[11:0]``
in cycle L itself: the arbiter never delays a fetch (Port arbiter). The read is on the
macro pins in L + 1, and its data is taken into the fetch data register at the end of
L + 3 (SRAM bank: two-cycle read).

Every qualified ALE fall loads an address, including the data-address ALE of a MOVX. A
MOVX data address that happens to lie in the window therefore causes a fetch read too; it
is harmless, as the host's RD or WR (not PSEN) follows and ends the fetch before any drive.

Fetch state machine (core domain)::

                  address load with request (from any state)
            +--------------------------------------------+
            |                                            v
        +------+                       +-------+     +-------+     +-------+
        | IDLE |                       | WAIT1 | --> | WAIT2 | --> | WAIT3 |
        +------+                       +-------+     +-------+     +-------+
            ^                                                          |
            |  address load without request; qualified RD or           | fetch data
            |  WR low; PSEN rise (``psen_rise``); EN = 0; core reset   | register loads
            |  (from any state)                                        v
            |                  +-------+   PSEN qualified low      +-------+
            +----------------- | DRIVE | <------------------------ | READY |
                               +-------+                           +-------+

- The conditions are read in the cycle's priority order: core reset, then an address load
  (with or without request), then the leaving conditions, then the forward steps.
- WAIT1 is cycle L + 1 (the read on the macro pins), WAIT2 is L + 2 (its idle cycle) and
  WAIT3 is L + 3; the fetch data register loads the bank's output at the end of WAIT3,
  also when WAIT3 is left in that cycle (a byte taken for a cut fetch is never driven).
  READY holds from L + 4 until PSEN's qualified level is low.
- READY with PSEN qualified low (RD and WR qualified high) goes to DRIVE at the end of that
  cycle. Normally that is the end of P: the drive flop sets at edge E_P + s + m.
- The fetch drive flop is 1 exactly in DRIVE; the fetch select flop is 1 in READY and
  DRIVE, so ``p0_ad_o`` shows the code byte at least one cycle before ``p0_oe_o`` rises.
- A PSEN already qualified low at L makes no request: the fetch is not served.
- One address load serves at most one PSEN low interval: DRIVE ends at the qualified PSEN
  rise, and only a new address load leaves IDLE.
- Reset values (core reset): IDLE, drive 0, select 0, fetch data register FFh.

MOVC reads are PSEN cycles with their own ALE, and are served the same way. The emulator
answers code space only: a MOVX to a window address is a data-space access, and the SRAM is
reached from data space only through the data port.

A code fetch at 12 MHz, default configuration (s = 2, m = 2), ``tLLPL`` at its data-sheet
minimum of 58 ns; one column is one clk_i cycle (10.42 ns), the column under edge n being
the cycle that begins at edge n::

   clk_i edge      0    5    10   15   20   25   30   35
                   |....|....|....|....|....|....|....|..
   ALE (pin)       \_______________________________/~~~~~
   PSEN (pin)      ~~~~~~\_______________________/~~~~~~~
   ALE qualified   ~~~~\_______________________________/~
   PSEN qualified  ~~~~~~~~~~\_______________________/~~~
   fetch state     IIIII123RRRDDDDDDDDDDDDDDDDDDDDDDDDIII
   SRAM pins       .....F-...............................
   p0_ad_o         rrrrrrrr<====== code byte ========>rrr
   p0_oe_o         ___________/~~~~~~~~~~~~~~~~~~\_______
   instants         a  L   k Pd    v             x   R

Fetch state: I = IDLE, 1 = WAIT1, 2 = WAIT2, 3 = WAIT3, R = READY, D = DRIVE. SRAM pins:
F = the fetch read on the macro pins (presented by the arbiter in L, the cycle before),
- = the idle cycle after it. ``p0_ad_o``: r = the read-data register.

====  ======================================================================================
mark  instant
====  ======================================================================================
a     first edge sampling ALE low (E_A = 1): the address word enters the history line
L     address load (cycle 4): fetch request; the read is presented, on the pins in cycle 5
      and taken at edge 6
k     edge 8: the fetch data register holds the code byte; READY, select 1
P     qualified PSEN fall (cycle 10, d = 6)
d     edge 11: drive flop set, ``p0_oe_o`` rises, 4.9 clk_i periods after PSEN fell
v     latest time the host may sample: tPLIV = 100 ns after PSEN falls
x     raw PSEN rises: ``p0_oe_o`` falls within the gate delay
R     qualified PSEN rise (cycle 34): DRIVE ends, select 0, ``p0_ad_o`` back to r
====  ======================================================================================

Fetch latency budget
--------------------

Target: the code byte on P0 with ``p0_oe_o`` high within 8 clk_i cycles (83 ns) of
``psen_ni`` falling, at 1.2, 6 and 12 MHz, in every legal configuration; P0 released within
a gate delay of ``psen_ni`` rising.

==============  ==================  ===========================  ======================================
step            clk_i cycles        what                         edge (E0 = first edge sampling PSEN
                                                                 low)
==============  ==================  ===========================  ======================================
sampling phase  up to 1             pin fall to the first edge   E0
                                    that samples it
synchronizer    ``sync_stages``     E0 to the edge that takes    E0 + s
                                    the first low sample
qualification   ``min_strobe`` - 1  the remaining equal samples  E0 + s + m - 1: qualified PSEN falls
                                                                 (cycle P begins)
drive flop      1                   DRIVE; the byte is already   E0 + s + m: ``p0_oe_o`` rises
                                    in the fetch data register
**worst case**  **s + m + 1**
==============  ==================  ===========================  ======================================

The steps and the worst case, 7 whole cycles at the slowest legal pairs (``sync_stages``,
``min_strobe``) = (2, 4) and (3, 3) plus one period for the port paths, are those of the
read latency budget (Bus front end chapter), and the same elaboration check covers both.
The budget holds provided the byte is in the fetch data register by cycle P:

================================  ====================  =======================================
step                              edge                  cycles from L
================================  ====================  =======================================
address load; fetch read          E_A + s + m - 1       cycle L
presented
access register loads             E_A + s + m           end of L
access edge (macro takes the      E_A + s + m + 1       end of L + 1
read)
idle edge (no access, SRAM bank)  E_A + s + m + 2       end of L + 2
capture into the fetch data       E_A + s + m + 3       end of L + 3: 2T = 20.83 ns after the
register                                                access edge, against the macro's
                                                        clock-to-output of 8.70-9.11 ns at the
                                                        slow corner
byte ready (READY)                                      from L + 4
qualified PSEN fall               E_P + s + m - 1       P = L + d
**needed**                                              **d >= 4**
================================  ====================  =======================================

With E_A at most one period after ALE falls and E_P after PSEN falls, d > tLLPL / T - 1,
so d >= 4 holds for any ``tLLPL`` of at least 4T = 41.67 ns, whatever s and m:

===============  ======================  =============  ================  =================
host oscillator  tLLPL (tCLCL - 25)      d at least     needed            margin
===============  ======================  =============  ================  =================
12 MHz           58.3 ns                 5              4                 1 cycle, 16 ns
6 MHz            141.7 ns                13             4                 9 cycles, 100 ns
1.2 MHz          808.3 ns                77             4                 73 cycles, 766 ns
===============  ======================  =============  ================  =================

A PSEN that qualifies before the byte is ready (d < 4, outside every data sheet) is still
served if it is still low at L + 4: DRIVE follows READY then, late but with the right byte
(Bad input).

Host AC figures for program memory
----------------------------------

The host's external program memory read, 12-clock MCS-51 bus. Formulas and 12 MHz values
are those of the *DS5001FP data sheet*, section "AC Characteristics: Expanded Bus Mode
Timing Specifications" (its parameters 2 to 13; for clocks up to 12 MHz its "at 12MHz"
formulas apply), the same source as the data-memory figures of the Bus front end chapter.
The symbols are the MCS-51 names of the *Philips P87C51RA2/RB2/RC2/RD2 product data*,
section "AC electrical characteristics".

======  ======================================  ===============  ==============  ==========
symbol  parameter                               DS5001FP symbol  formula         at 12 MHz
======  ======================================  ===============  ==============  ==========
tLHLL   ALE pulse width                         tALPW            2 tCLCL - 40    >= 127 ns
tAVLL   address valid to ALE low                tAVALL           tCLCL - 40      >= 43 ns
tLLAX   address hold after ALE low              tAVAAV           tCLCL - 35      >= 48 ns
tLLIV   ALE low to valid instruction in         tALLVI           4 tCLCL - 150   <= 183 ns
tLLPL   ALE low to PSEN low                     tALLPSL          tCLCL - 25      >= 58 ns
tPLPH   PSEN pulse width                        tPSPW            3 tCLCL - 35    >= 215 ns
tPLIV   PSEN low to valid instruction in        tPSLVI           3 tCLCL - 150   <= 100 ns
tPXIX   input instruction hold after PSEN       tPSIV            0               >= 0 ns
tPXIZ   input instruction float after PSEN      tPSIX            tCLCL - 20      <= 63 ns
tAVIV   address to valid instruction in         tAVVI            5 tCLCL - 150   <= 267 ns
tPLAZ   PSEN low to address float               tPSLAZ           0               <= 0 ns
======  ======================================  ===============  ==============  ==========

Margin at 12 MHz
----------------

All figures in ns; T = 10.42 ns. Configurations (``sync_stages``, ``min_strobe``): the
default (2, 2) and the slowest legal pairs (2, 4) and (3, 3), each figure the worse of the
two. Margins exclude pad and board delays and the block's port paths (the drive-start rows
count whole clk_i cycles; the port paths add at most one period, Bus front end chapter,
Read latency budget). The
address capture at the ALE fall is the Bus front end's, with its margins (43 / 37 ns).

+--------------------+------------------+--------------+----------------------+----------+----------+
| instant            | block (2, 2)     | block (2, 4),| host figure          | margin   | margin   |
|                    |                  | (3, 3)       |                      | (2, 2)   | slowest  |
+====================+==================+==============+======================+==========+==========+
| byte ready before  | needs ALE to     | same         | tLLPL >= 58          | 16       | 16       |
| the drive          | PSEN >= 4T = 42  |              |                      |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+
| PSEN accepted      | if low > 31      | > 52         | tPLPH >= 215         | 183      | 162      |
+--------------------+------------------+--------------+----------------------+----------+----------+
| PSEN rise accepted | if high > 31     | > 52         | PSEN high spans the  | 154      | 133      |
| between fetches    |                  |              | ALE pulse: >= tLHLL  |          |          |
|                    |                  |              | + tLLPL = 185        |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+
| drive start (code  | 42..52 after     | 63..73       | needed tPLIV <= 100  | 47       | 27       |
| byte valid,        | PSEN falls       |              | after PSEN falls     |          |          |
| ``p0_oe_o`` high)  |                  |              |                      |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+
| drive start from   | <= 154 after the | <= 175       | needed tAVIV <= 267  | 112      | 92       |
| the address, PSEN  | address (43 + 58 |              |                      |          |          |
| at its earliest    | + 52)            |              |                      |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+
| drive start from   | <= 111 after ALE | <= 131       | needed tLLIV <= 183  | 72       | 52       |
| ALE, PSEN at its   | falls            |              |                      |          |          |
| earliest           |                  |              |                      |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+
| turnaround at PSEN | drive >= 42      | >= 62        | AD floated by PSEN   | 41       | 62       |
| fall               | after PSEN falls |              | low: tPLAZ <= 0      |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+
| code hold at PSEN  | held until       | same         | tPXIX >= 0           | gate     | gate     |
| rise               | ``p0_oe_o``      |              |                      | delay    | delay    |
|                    | falls            |              |                      |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+
| release at PSEN    | < 10             | same         | float tPXIZ <= 63    | 52       | 52       |
| rise               | (constrained     |              |                      |          |          |
|                    | path)            |              |                      |          |          |
+--------------------+------------------+--------------+----------------------+----------+----------+

A PSEN later than its earliest moves the drive by the same amount, and the host's
sampling instant is bounded by tPLIV from PSEN as well; the tPLIV row covers every PSEN
position. The tightest figures are the 16 ns of the byte-ready row, a whole cycle of
``tLLPL`` that the access register's stage takes, and the 27 ns against tPLIV at the
slowest legal pairs, of which the block's port paths may take up to one period (10.4 ns):
at 12 MHz the board's pad, buffer and trace delays on PSEN and P0 together must stay below
the rest; the default configuration leaves 47 ns before its port paths.

At lower host rates every host figure grows with tCLCL and the block's figures stay the
same:

===============  ========  ===============  =======  ===============  =======  ============  ======
host oscillator  tCLCL     tPLIV            margin   tAVIV            margin   tPXIZ         margin
                           (3 tCLCL - 150)           (5 tCLCL - 150)           (tCLCL - 20)
===============  ========  ===============  =======  ===============  =======  ============  ======
12 MHz           83.3 ns   100 ns           27 ns    267 ns           92 ns    63 ns         52 ns
6 MHz            166.7 ns  350 ns           277 ns   683 ns           342 ns   147 ns        136 ns
1.2 MHz          833.3 ns  2350 ns          2277 ns  4017 ns          2342 ns  813 ns        802 ns
===============  ========  ===============  =======  ===============  =======  ============  ======

Margins for the slowest legal pairs (2, 4) and (3, 3), in whole clk_i cycles as above;
tAVIV with PSEN at its earliest.

SRAM bank: brio_sram_1p
-----------------------

Each bank is one IHP SG13G2 single-port SRAM macro, RM_IHPSG13_1P_4096x8_c3_bm_bist (4096
words of 8 bits, one-cycle access), behind the wrapper ``brio_sram_1p``. The figures below
are from the PDK's macro documentation, the *RM_IHPSG13_1P_4096x8_c3_bm_bist datasheet*
(IHP open PDK, SRAM macros), sections "Macro Interface Signal List", "Operation Tables",
"Timing Diagrams", "Characterization Corners" and "Timing Characteristics", and, for setup
and hold, from the macro's timing libraries (slow_1p08V_125C, typ_1p20V_25C and
fast_1p32V_m55C).

Macro pins:

================  =====  ===  ===================================================
pin               width  dir  meaning
================  =====  ===  ===================================================
A_CLK             1      in   clock, rising edge
A_MEN             1      in   memory enable: 0 is no operation
A_WEN             1      in   write enable
A_REN             1      in   read enable (with A_WEN: write-through)
A_ADDR            12     in   word address
A_DIN             8      in   write data
A_BM              8      in   write bit mask: bit i written where A_BM[i] = 1
A_DOUT            8      out  read data, no high-impedance state
A_DLY             1      in   internal timing adjustment, a level
A_BIST_EN         1      in   1 selects the A_BIST_* port instead of the A_* port
A_BIST_CLK        1      in   BIST clock
A_BIST_MEN        1      in   BIST memory enable
A_BIST_WEN        1      in   BIST write enable
A_BIST_REN        1      in   BIST read enable
A_BIST_ADDR       12     in   BIST address
A_BIST_DIN        8      in   BIST write data
A_BIST_BM         8      in   BIST bit mask
VDD!, VDDARRAY!,  --     --   support-logic supply, array supply, ground (LEF pins; joined
VSS!                          to the grid from Metal4, the macro using metals up to M4)
================  =====  ===  ===================================================

Wrapper port and tie-offs:

=================  ==========================  ============================================
macro pin          driven with                 why
=================  ==========================  ============================================
A_CLK              ``clk_i``                   the block's one clock; no gating
A_MEN              ``req_i``                   an access in this cycle
A_WEN              ``req_i`` AND ``we_i``      write
A_REN              ``req_i`` AND NOT ``we_i``  read; write-through is never used
A_ADDR             ``addr_i``                  word address
A_DIN              ``wdata_i``                 write data
A_BM               FFh                         every write writes the whole byte
A_DLY              1                           the datasheet's signal list: "recommended
                                               setting: Tie to 1"
A_BIST_EN          0                           the functional port only; the operation
                                               table makes every A_BIST_* input no
                                               operation while A_BIST_EN = 0
A_BIST_CLK         0                           never toggles: no second clock pin to
                                               balance or constrain
A_BIST_MEN, _WEN,  0                           no BIST operation; fixed levels, no
_REN, _ADDR,                                   floating inputs
_DIN, _BM
A_DOUT             ``rdata_o``                 read data (two-cycle read, below)
=================  ==========================  ============================================

The self-test uses the functional port, not the BIST port: switching A_BIST_EN needs a
cycle without access on either side (the datasheet's note to its operation tables) and
would add the second clock, while testing through A_* exercises the path that fetches use.

Timing (datasheet corners wc_1d08V_125C, tc_1d20V_25C, bc_1d32V_m55C). The flow's slow
corner (standard cells at 1.08 V, 125 C) pairs with wc; its fast corner (1.32 V, -40 C)
with bc, characterized at -55 C:

+----------------------------------+----------------+---------------+---------------+
| figure                           | slow (wc,      | typical (tc,  | fast (bc,     |
|                                  | 1.08 V, 125 C) | 1.20 V, 25 C) | 1.32 V, -55 C)|
+==================================+================+===============+===============+
| clock to A_DOUT, datasheet       | 8.86 / 8.75 ns | 5.32 / 5.25   | 3.28 / 3.24   |
| (rise / fall)                    |                | ns            | ns            |
+----------------------------------+----------------+---------------+---------------+
| clock to A_DOUT over the         | 8.70 .. 9.11   | 5.21 .. 5.48  | 3.22 .. 3.38  |
| library's slew and load table    | ns             | ns            | ns            |
+----------------------------------+----------------+---------------+---------------+
| setup, worst of the table:       | 0.97 ns        | 0.69 ns       | 0.51 ns       |
| A_MEN, A_WEN                     |                |               |               |
+----------------------------------+----------------+---------------+---------------+
| setup, worst: A_REN / A_ADDR /   | 0.65 / -0.07 / | 0.49 / 0.06 / | 0.38 / 0.12 / |
| A_DIN                            | -0.02 ns       | 0.10 ns       | 0.14 ns       |
+----------------------------------+----------------+---------------+---------------+
| hold, worst: A_ADDR / A_MEN,     | 1.38 / 0.94 /  | 0.93 / 0.68 / | 0.64 / 0.49 / |
| A_WEN, A_REN / A_DIN             | 0.87 ns        | 0.55 ns       | 0.35 ns       |
+----------------------------------+----------------+---------------+---------------+
| A_CLK minimum pulse width        | 0.4 ns         |               |               |
+----------------------------------+----------------+---------------+---------------+

**Two-cycle read.** At the slow corner A_DOUT settles up to 9.11 ns after the access edge,
87 % of the 10.42 ns period, which would leave about 1.3 ns for the bank multiplexer, the
capture flop's setup and the clock skew. So a read's data is taken at the second edge
after its access edge, and the constraints give the paths through A_DOUT two cycles:

- A read on the macro pins in cycle p is taken at the end of p, its access edge; its data
  is captured at the end of p + 2, by a register whose enable is active only then.
- Cycle p + 1 puts no access on any bank's pins (the *idle cycle* after a read). The
  datasheet's timing diagrams show A_DOUT holding its value through a no-operation cycle
  and changing only after the next read or write-through; what a plain write does to
  A_DOUT is not documented, so no write is on the pins in the idle cycle either.
- A write needs no idle cycle after it; a read or a write may be on the pins in p + 2.
- As the arbiter presents each access one cycle before its pin cycle (p = c + 1), the same
  rules hold for the cycles in which accesses are presented, and the capture of a read
  presented in c is at the end of c + 3.
- ``constraints.sdc`` gains ``set_multicycle_path -setup 2`` and ``-hold 1`` through the
  macros' A_DOUT pins, with this reason. The hold figures of up to 1.38 ns at the A_*
  inputs are for the flow's hold repair.

Wrapper ports:

=============  ===  =====  ==============================================================
port           dir  width  meaning
=============  ===  =====  ==============================================================
``clk_i``      in   1      clock
``req_i``      in   1      an access is on the macro pins in this cycle
``we_i``       in   1      1 = write, 0 = read (with ``req_i``)
``addr_i``     in   12     word address
``wdata_i``    in   8      write data
``rdata_o``    out  8      A_DOUT: the data of the last read, to be captured at the
                           second edge after its access edge
=============  ===  =====  ==============================================================

The wrapper has no reset and no flop of its own: the macro has no reset pin. With
``SYNTHESIS`` defined (the flow and ``make elab``) it instantiates the macro; otherwise it
instantiates ``brio_sram_1p_model``, the project's model with the macro's exact pin list
(names and widths as above, power pins excepted). The model:

- holds a 4096 x 8 array and an output register, neither reset: both start from the
  simulator's random initial state, so no test can rely on SRAM contents after power-on;
- at a rising A_CLK with A_BIST_EN = 0 and A_MEN = 1: A_WEN = 1 writes A_DIN under A_BM;
  A_REN = 1 reads;
- after a read, shows the complement of the byte on A_DOUT for the cycle after the access
  edge and the byte itself from the next edge on, until the next read; a design that
  captured one cycle early takes a wrong value in every bit;
- leaves A_DOUT unchanged on a write;
- asserts, in every simulation: A_DLY = 1; A_BIST_EN = 0 and every A_BIST_* input 0; never
  A_WEN and A_REN together with A_MEN; A_MEN = 0 in the cycle after a read; A_ADDR, A_WEN,
  A_REN and A_DIN known (not X) whenever A_MEN = 1 (checked in four-state simulators).
- offers the bench two tasks, ``set_stuck_at(word, bit, value)`` and ``clear_faults()``,
  that make one cell read a fixed value and ignore writes, so that the self-test can be
  seen to fail at a known address; the macro has no such pins, and the synthesized design
  never reads the model.

The PDK ships its own Verilog model of the macro. With the define ``BRIO_SRAM_PDK_MODEL``
the wrapper instantiates the macro in simulation too, so a bench can run on that model. It
agrees with the two-cycle capture, but it shows the byte from the access edge on (it cannot
expose a capture one cycle early, which the project's model does), its A_DOUT is unknown
until the first read, and it checks neither A_DLY, the idle cycle nor the A_BIST_EN rule.

``make elab`` reads the macro as a black box from its Liberty file under ``$PDK_ROOT``, so it
needs the PDK as ``make synth`` does, and fails without it. A gate-level run of the netlist
binds the macro's name to the model with a bench-side module of that name.

Port arbiter
------------

All banks together form one port: at most one access is presented in any cycle. The
requesters, in priority order:

=============  ================================  ============================================
requester      request                           presented in cycle c when
=============  ================================  ============================================
fetch read     cycle L, as above                 always, in L itself
self-test      its schedule, while BUSY          always (EN = 0 while BUSY, so no fetch;
                                                 its schedule holds its own idle cycles)
host write     a data-port write waiting         BUSY = 0; no fetch in c; no read presented
                                                 in c - 1; no self-test start committing
                                                 in c
prefetch read  the data port's buffer needs the  BUSY = 0; no fetch in c; no read presented
               byte at the pointer               in c - 1; no self-test start committing
                                                 in c; no host write waiting; and either
                                                 EN is 0 in c and stays 0 in c + 1 (no EN = 1
                                                 write committing in c), or ALE's qualified
                                                 level is low in c
=============  ================================  ============================================

Why a fetch never waits: a fetch in L needs cycle L free of other requesters (it is: it
wins) and L must not be the idle cycle of a read presented in L - 1. A fetch in L - 1 is
impossible (qualified ALE falls are at least 2m cycles apart), no self-test runs with
EN = 1, and a prefetch in L - 1 needed either EN = 0 in L, which rules out a fetch in L,
or ALE's qualified level low in L - 1, while a qualified fall in L needs it high in L - 1.
The last condition of the prefetch row is exactly what keeps a fetch out of a prefetch's
idle cycle; writes need no such condition because they have no idle cycle.

Bounds, each also an assertion in ``brio_pmem``:

- a fetch read is presented in every cycle L with a request, never in a read's idle cycle;
- while BUSY only the self-test presents accesses, and never a fetch is requested;
- a host write is presented at most 3 cycles after its commit W (W + 1 normally; W + 2
  or W + 3 behind a read and its idle cycle), and is on the macro pins one cycle later;
- with EN = 0 a prefetch is presented in the first cycle with BUSY = 0, no read in the
  previous cycle and no write waiting; with EN = 1 it waits further while ALE's qualified level is
  high, at most the host's ALE high time plus qualification (every MOVX read of the data
  port comes after an ALE fall, which opens the way);
- at most one host write waits at any time, and no new one commits while one waits.

The host's bus cycles never overlap, so in practice no two requesters meet. The arbiter is
built and asserted for the cases that the timing excludes, not left to them.

Access register
~~~~~~~~~~~~~~~

The arbiter's choice is combinational, from flops that ``rst_ni`` clears asynchronously:
the requesters' pending bits, the pointer, the fetch and self-test state. Were the macro
pins driven from it directly, ``rst_ni`` asserting between two clk_i edges would clear those
flops one by one, each over its own untimed path, and the pins would pass through mixtures
of the requesters before the next edge: A_MEN and A_WEN of bank 0 high for an instant with
another bank's request still up, or an address mixed from a write's word and zeros. A word
of another bank or another address would be written, bank 0's reset vector among them.

So every macro input comes from one *access register* in the power-on domain, loaded at the
end of each cycle with the arbiter's choice and driving the pins during the next:

=============  ==================================  =========================================
field          loads                               reset
=============  ==================================  =========================================
request        every cycle: an access presented    ``rst_ni``, asynchronous: 0
               in this cycle
write          with each presented access          none
bank           with each presented access          none
word address   with each presented access          none
write data     with each presented access          none
=============  ==================================  =========================================

Bank b's A_MEN is the request flop AND (bank = b); A_WEN and A_REN are A_MEN AND write or
AND NOT write (SRAM bank, wrapper tie-offs). The fields without reset are the house rule's
one exception, for this reason: a reset must not move a macro's address or data between
edges. Their contents matter only while the request flop is 1, which reset clears, so
nothing relies on their initial value; they change only at clk_i edges, and only with a
presented access. When ``rst_ni`` asserts between two edges, then:

- no bank's A_ADDR or A_DIN changes before the next edge;
- no bank's A_MEN, A_WEN or A_REN rises: the reset can only lower them;
- the only access the reset can cut is the one on the pins in that cycle, the request flop
  falling inside the macro's setup or hold window at its access edge; for a write that is
  the word being written (Reset domains).

The stage costs one cycle on every access, which the fetch budget absorbs (d >= 4 above);
the arbiter's rules, stated for the presenting cycle, are unchanged.

Loader
------

The host loads code through a 16-bit pointer and a data port at page:80h-8Fh over MOVX.

- **Pointer** (PMPTRH:PMPTRL). A host code address, A15..0, the same address a fetch would
  use; a write to either byte changes that byte only. Every data-port access that reaches
  the SRAM post-increments it, PMPTRL carrying into PMPTRH; FFFFh wraps to 0000h.
- **Data port** (PMDATA). A write puts the byte at the pointer; a read returns the byte at
  the pointer; either then increments the pointer. A data-port access is *served* when the
  pointer lies in the window and BUSY = 0, and for a write also WP = 0, as the registers
  hold them in the commit cycle W (write) or at read acceptance (read). An access that is
  not served changes nothing: no SRAM write, no increment; such a read returns FFh.
- **Write-protect** (PMCTL.WP = 1). Data-port writes are ignored; reads and fetches go on.
- **Read buffer.** MOVX reads are answered combinationally from registers (Registers
  chapter, SFR interface), so PMDATA reads a buffer register that holds the byte at the
  pointer. The buffer is refilled by a *prefetch* read after every change of the pointer
  and after the self-test ends; the pending prefetch resets to 1, so the buffer fills once
  after power-on. A prefetch with the pointer outside the window is dropped. The buffer
  is the byte at the pointer whenever no prefetch is pending or in flight.
- The post-increment of a read happens at read done (cycle D), after the host has taken
  the byte; a void read (RD and WR low together) is not done and does not increment.
- A PMDATA read's served state is sampled up to the cycle of the qualified RD fall (the
  fetch bus's ``rd_n_q``), the last cycle in which the bus front end's read-data register
  follows the answer: the byte the host takes and the increment agree.

Loader timing with EN = 0 (no fetch can intervene); with EN = 1 a fetch and its idle cycle
can delay the SRAM access by up to 2 cycles and a prefetch further (Port arbiter):

====================================  ====================================================
event in cycle t                      effect
====================================  ====================================================
PMPTRL or PMPTRH write commits        pointer byte from t + 1; prefetch presented in t + 1,
                                      captured at the end of t + 4; PMDATA reads the byte
                                      at the new pointer from t + 5
PMDATA write commits, served          SRAM write at the old pointer presented in t + 1;
                                      pointer + 1 from t + 1; prefetch presented in t + 2;
                                      PMDATA reads the byte at the new pointer from t + 6
PMDATA write commits, not served      nothing
read done for PMDATA, served          pointer + 1 from t + 1; prefetch presented in t + 1;
                                      PMDATA reads the next byte from t + 5
self-test ends (BUSY reads 0 from t)  prefetch presented in t; PMDATA from t + 4
====================================  ====================================================

These latencies are far inside the host's bus timing: the next MOVX cannot latch its
address before tWHLH + tLHLL + (s + m) T, about 20 cycles after RD or WR rises at 12 MHz,
and its RD is accepted tLLWL + (s + m) T after that. So every MOVX read of PMDATA returns
the byte at the pointer as left by all earlier accesses, and every fetch reads the byte
that the last earlier data-port write put there.

A loading sequence: PMCTL = 00h (EN = 0, WP = 0); PMPTRH:PMPTRL = window start; write the
image to PMDATA byte by byte; optionally reset the pointer and read it back; PMCTL = 03h
(WP = 1, EN = 1); reset the host (by the board, or by the supervisor's SWRST), which then
fetches from the window if its reset vector lies in it.

Memory self-test
----------------

March C- over the whole window: N = 4096 x banks words, word address a = 0 .. N - 1, bank
a / 4096 and word a mod 4096. Data backgrounds are the solid 00h (0) and FFh (1).

=======  =========  ===========  ============================  ==============
element  order      operations   cycles a word                 cycles
=======  =========  ===========  ============================  ==============
M0       up         w0           1                             N
M1       up         r0, w1       3: read, idle, write          3N
M2       up         r1, w0       3                             3N
M3       down       r0, w1       3                             3N
M4       down       r1, w0       3                             3N
M5       up         r0           2: read, idle                 2N
=======  =========  ===========  ============================  ==============

Up is a = 0 .. N - 1, down is a = N - 1 .. 0; M0 and M5 may run in either order in March
C- and run up here. The elements follow each other without gaps: 15N cycles in all.

- **Start.** A write with bit 0 (START) = 1 to PMTCTL, committing in cycle S, starts the
  test if in S PMCTL.EN = 0, PMCTL.WP = 0 and BUSY = 0. Then from S + 1: BUSY = 1, DONE = 0,
  FAIL = 0, REFUSED = 0 and the first-failure registers 00h.
- **Refusal.** Otherwise the start is refused: REFUSED = 1 from S + 1, nothing else
  changes. A write with START = 0 does nothing.
- **Schedule.** M0 writes word a in cycle S + 1 + a. M1 reads word a (up) in cycle
  S + N + 1 + 3i for the i-th word of the element and writes it two cycles later; M2, M3
  and M4 follow from S + 4N + 1, S + 7N + 1 and S + 10N + 1; M5 reads its i-th word in
  S + 13N + 1 + 2i. The last read is presented in S + 15N - 1.
- **Compare.** A read presented in cycle c (on the pins in c + 1) is compared in cycle
  c + 3 with the element's expected byte (00h for r0, FFh for r1). The first mismatch of
  the test sets FAIL and loads PMTFAL, PMTFAH (word and bank), PMTFEL (element 1..5) and
  PMTFDAT (the byte read), all reading the new values from c + 4. Later mismatches change
  nothing. The test always runs to its end: its duration does not depend on its result.
- **End.** The last compare is in S + 15N + 2. From S + 15N + 3: BUSY = 0, DONE = 1, and
  FAIL stays as found. The array then holds 00h in every word that works. BUSY is high
  for 15N + 2 cycles: the 15N cycles of the schedule, S + 1 to S + 15N, and two more,
  S + 15N + 1 (the last read's idle cycle on the pins) and S + 15N + 2 (its compare).
- **While BUSY**: EN reads 0 and a write of EN = 1 is ignored (the rest of the PMCTL write
  takes effect); the data port is not served; pointer writes take effect and their
  prefetch waits for the end; a new start is refused.

==========  ========  ====================  ===================  ==================
banks       N words   BUSY high (15N + 2    time at 96 MHz       accesses (10N)
                      clk_i cycles)
==========  ========  ====================  ===================  ==================
1           4096      61,442                640.0 us             40,960
2           8192      122,882               1.280 ms             81,920
4           16384     245,762               2.560 ms             163,840
==========  ========  ====================  ===================  ==================

March C- detects every stuck-at, transition and address-decoder fault and the unlinked
idempotent, inversion and state coupling faults between cells of different words. With the
solid backgrounds alone it does not detect every coupling fault between bits of one byte;
that is the test's documented limit. The host RST does not stop a running test (power-on
domain); ``rst_ni`` does, and leaves the SRAM partly overwritten.

Reset domains
-------------

===============================================  ===========  ================================
state                                            domain       reset by
===============================================  ===========  ================================
PMCTL, pointer, buffer, pending write and        power-on     ``rst_ni`` only; a host RST
prefetch, self-test engine and results, the                   leaves them, so a host can load
port arbiter, access register's request flop                  code, enable and reset into it
fetch state machine, fetch drive and select      core         ``rst_ni`` or a host RST: a
flops, fetch data register, PSEN filter (in the               fetch is cut at once and
bus front end)                                                ``p0_oe_o`` falls
access register's write, bank, word and data     none         no reset; they change only at
fields                                                        clk_i edges (Access register)
SRAM contents                                    none         no reset; undefined after
                                                              power-on
===============================================  ===========  ================================

The SRAM keeps its contents across ``rst_ni`` and a host RST while powered, except the word
being written if ``rst_ni`` asserts in the cycle of a write (the cycle the write is on the
macro pins) or within the macro's hold time after its access edge: the asynchronous reset
of the access register's request flop can drop A_MEN inside the macro's setup or hold
window. No other word can change, as the macro's
address and data change only at clk_i edges (Access register). A host RST leaves the
access register alone: a fetch read already on the pins completes, and its byte is not
taken. After power-on software must load or test before it enables fetches.

After a host RST the core leaves reset within 2 ``sync_stages`` + 2 cycles of RST falling
(83 ns at ``sync_stages`` = 3; Clocking and reset chapter), before the host's first fetch
(Host-side assumptions), so the first fetch after the reset is served.

Registers
---------

Offsets 80h-8Fh, all in the power-on domain; 8Ah-8Fh read FFh and ignore writes. Unused
bits read 0 and ignore writes.

======  ========  ==========================================  =====  =========================
offset  register  bits 7 .. 0                                 reset  access
======  ========  ==========================================  =====  =========================
80h     PMCTL     - - - - - - WP EN                           00h    RW; EN write of 1 ignored
                                                                     while BUSY
81h     PMPTRL    pointer A7..0                               00h    RW, HU (post-increment)
82h     PMPTRH    pointer A15..8                              00h    RW, HU (carry)
83h     PMDATA    byte at the pointer                         --     data port (Loader)
84h     PMTCTL    - - - - - - - START                         00h    W1 starts; reads 00h
85h     PMTSTAT   - - - - REFUSED FAIL DONE BUSY              00h    R
86h     PMTFAL    first failing word address A7..0            00h    R
87h     PMTFAH    - - BANK[1:0] word address A11..8           00h    R
88h     PMTFEL    - - - - - ELEMENT[2:0]                      00h    R
89h     PMTFDAT   byte read at the first failure              00h    R
======  ========  ==========================================  =====  =========================

- **EN** (PMCTL bit 0): fetches in the window are served. It acts on fetch requests from
  the cycle after its write commits.
- **WP** (PMCTL bit 1): data-port writes are ignored.
- **PMDATA** reads FFh while BUSY or with the pointer outside the window. After the
  power-on reset the buffer holds 00h; the reset-pending prefetch is presented in cycle 1,
  the second cycle out of reset, and is on the pins in cycle 2, so that no bank sees an
  access while ``rst_ni`` holds or at its release edge; from cycle 5 PMDATA reads the byte
  at 0000h, undefined until loaded, when 0000h is in the window.
- **BUSY**: the self-test runs. **DONE**: a test has run to its end since the last start
  (or since reset: 0). **FAIL**: the running or last test found a mismatch; it sets in the
  test, the cycle after the first failing compare. **REFUSED**: the last START write was
  refused; an accepted start clears it.
- **BANK, word address, ELEMENT, PMTFDAT**: the first failing read of the last test in test
  order; ELEMENT is 1 .. 5 (M1 .. M5). All read 00h after an accepted start and while no
  failure has been found.
- Access types as in the Registers chapter; a write to a read-only register is ignored.

Identification registers
------------------------

``brio_ident``, offsets F8h-FFh, read-only, no flops: constants from ``CFG``. It is built
when any extension unit is built (the supervisor, the emulator or the port extensions) and
when any of P4 to P7 is built (``ident_built(cfg)``): without it, software could not tell a
built P4 to P7 from an absent one, as both read FFh after reset. With none of these built,
F8h-FFh read FFh as in release 1, which itself tells software that no extension is there.
Writes are ignored.

======  ========  ============================================  =========================
offset  register  bits 7 .. 0                                   value
======  ========  ============================================  =========================
F8h     IDBLK     block ID                                      42h ("B")
F9h     IDREL     release number                                02h
FAh     IDCORE    0 HAS_UART HAS_T2 HAS_T01 PORT_EN[3:0]        from CFG; 7Fh with the
                                                                default core fields
FBh     IDEXT     0 0 0 0 PCINT PMODES PMEM RSTSUP              1 = built: ``portx.pcint``,
                                                                ``portx.modes``, the
                                                                emulator, the supervisor
FCh     IDPMEM    BASE[3:0] BANKS[3:0]                          ``pmem.base``,
                                                                ``pmem.banks`` (0, 1, 2, 4)
FDh     IDBUS     MIN_STROBE[3:0] SYNC_STAGES[3:0]              ``min_strobe``,
                                                                ``sync_stages``
FEh     IDPORT    0 0 0 0 PORT_EN[7:4]                          from CFG; 00h with the
                                                                default ``port_en``
FFh     --        reserved                                      00h
======  ========  ============================================  =========================

PORT_EN bit n is port n: IDCORE holds P0 to P3, IDPORT P4 to P7 (*Ports*, Eight-port
expander). The reserved byte, FFh, reads 00h and the unused bits of IDEXT and IDPORT read 0,
so a field added later reads 0 where it is absent.

Bad input
---------

+---------------------------+------------------------------------------+----------------------+
| input                     | behaviour                                | handled in           |
+===========================+==========================================+======================+
| PSEN low with RD or WR    | no drive: the fetch term needs RD and WR | OE gate; access      |
| low (either order)        | high, the read term needs PSEN high; the | exclusion; fetch     |
|                           | fetch or read becomes void; a write is   | state machine        |
|                           | dropped                                  |                      |
+---------------------------+------------------------------------------+----------------------+
| PSEN pulse (low or high)  | ignored: no fetch starts and none ends   | PSEN filter          |
| shorter than              |                                          |                      |
| ``min_strobe`` samples    |                                          |                      |
+---------------------------+------------------------------------------+----------------------+
| fetch outside the window  | no request, no drive                     | fetch request        |
+---------------------------+------------------------------------------+----------------------+
| fetch while EN = 0        | no request, no drive; EN = 0 also ends a | fetch request and    |
|                           | fetch in progress                        | state machine        |
+---------------------------+------------------------------------------+----------------------+
| PSEN already low at the   | not served                               | fetch request        |
| address load              |                                          |                      |
+---------------------------+------------------------------------------+----------------------+
| PSEN less than 4T after   | served late if PSEN is still low at L +  | fetch state machine  |
| ALE (d < 4)               | 4: the drive follows the byte, beyond    |                      |
|                           | the latency target                       |                      |
+---------------------------+------------------------------------------+----------------------+
| two PSEN pulses after one | the first is served, the second is not   | fetch state machine  |
| ALE                       |                                          |                      |
+---------------------------+------------------------------------------+----------------------+
| ALE pulse shorter than    | ignored; the previous address and a      | ALE filter           |
| ``min_strobe`` samples    | fetch in progress are kept               |                      |
+---------------------------+------------------------------------------+----------------------+
| ALE falling during a      | the new address load ends the fetch      | fetch state machine  |
| fetch                     | (drive off) and starts the next          |                      |
+---------------------------+------------------------------------------+----------------------+
| host write to PMDATA      | ignored: SRAM and pointer unchanged      | loader               |
| while WP = 1, BUSY, or    |                                          |                      |
| the pointer outside the   |                                          |                      |
| window                    |                                          |                      |
+---------------------------+------------------------------------------+----------------------+
| host read of PMDATA while | FFh; pointer unchanged                   | loader               |
| BUSY or the pointer       |                                          |                      |
| outside the window        |                                          |                      |
+---------------------------+------------------------------------------+----------------------+
| self-test start while     | ignored; REFUSED = 1                     | self-test            |
| EN = 1, WP = 1 or BUSY    |                                          |                      |
+---------------------------+------------------------------------------+----------------------+
| EN = 1 written while BUSY | EN stays 0; the other PMCTL bits take    | PMCTL                |
|                           | the write                                |                      |
+---------------------------+------------------------------------------+----------------------+
| host RST during a fetch   | drive off at once; registers, SRAM and a | core reset           |
| or the self-test          | running test unaffected                  |                      |
+---------------------------+------------------------------------------+----------------------+
| ``rst_ni`` during a write | the word being written may be corrupted, | power-on reset;      |
| or the self-test          | no other word; the test stops, BUSY = 0, | access register      |
|                           | DONE = 0                                 |                      |
+---------------------------+------------------------------------------+----------------------+
| xtal_i stops              | nothing: the emulator uses no tick       | --                   |
+---------------------------+------------------------------------------+----------------------+

Implementation
--------------

================================  =========================================================
module                            job
================================  =========================================================
``brio_pmem``                     registers 80h-8Fh, loader, read buffer, port arbiter,
                                  access register, bank decode and multiplexer and the
                                  read capture enables; its assertions
``brio_pmem_fetch``               fetch request, state machine, drive and select flops,
                                  fetch data register (core domain)
``brio_pmem_march``               March C- address and element sequencer, compare, first-
                                  failure registers
``brio_sram_1p``                  one bank: the macro, or ``brio_sram_1p_model``
``brio_sram_1p_model``            simulation model of the macro's pins and read timing
``brio_ident``                    F8h-FFh constants
================================  =========================================================

- ``brio_pmem`` takes two resets, ``por_rst_n`` for its registers and ``core_rst_n`` for
  ``brio_pmem_fetch``, as ``brio_rstsup`` takes the power-on reset and sees the core's.
- One *read bank* register, loaded with every read's bank at its access edge, selects the
  A_DOUT that the capture two edges later takes; reads are at least two cycles apart, so it
  holds.
- ``brio_pkg`` gains ``brio_pmem_cfg_t`` in ``brio_cfg_t``, ``read_done`` in
  ``brio_sfr_req_t``, the fetch bus and fetch response structs, the offsets 80h-89h and
  F8h-FFh, the bit positions above, the block ID 42h and release 02h, the legal ``banks``
  values, a function ``ident_built(cfg)`` and the window as one bit per 4 KiB block of code
  space, ``pmem_window_blocks(cfg)``, which the loader and the fetch unit share.
- The top instantiates ``brio_pmem`` and ``brio_ident`` under ``CFG`` with their response
  slots in the read combine, widens the bus synchronizer by ``psen_ni`` when the emulator
  is built, and wires the fetch bus and response between ``brio_bus_fe`` and ``brio_pmem``.
  Not built: ``psen_ni`` is unused, the slots answer 00h with no hit.
- ``constraints.sdc`` gains ``psen_ni`` in the host-bus input delays, ``psen_ni`` in the
  ``p0_oe_o`` bound (``set_max_delay 6.0 -from {rd_ni wr_ni psen_ni}``), and the two-cycle
  paths through A_DOUT. ``flow/config.mk`` for an emulator configuration gains the macro's
  LEF, Liberty (slow, typical, fast) and GDS from the PDK, macro placement and the macro
  power grid (the stock flow's ADDITIONAL_LEFS, ADDITIONAL_SLOW_LIBS, ADDITIONAL_TYP_LIBS,
  ADDITIONAL_FAST_LIBS and ADDITIONAL_GDS).
- The top's assertion on ``p0_oe_o`` takes the new invariant (Bus front end with the
  emulator, item 4).
- Assertions in ``brio_pmem`` beside the arbiter bounds: at most one access presented per
  cycle; no access in the cycle after a read (also in the model); the pointer changes only
  at a pointer write or a served data-port access; BUSY only while EN = 0; BUSY high for
  exactly 15N + 2 cycles from an accepted start; the macro pins are the access register's
  (the pins of cycle c + 1 are the access presented in c). In ``brio_pmem_fetch``: the fetch drive
  flop only in DRIVE and only with select; DRIVE entered only from READY with PSEN
  qualified low and RD and WR qualified high; the fetch data register changes only at the
  end of WAIT3. In ``brio_bus_fe``: ``p0_oe_o`` only with WR high and exactly one of RD and
  PSEN low; read drive and fetch drive never together; ``read_done`` one cycle, only after
  the qualified RD rise of an accepted read, never with a write commit.

Targets, measured by the emulator's tests (Verification chapter): the fetch latency from the ``psen_ni`` fall at the pin to
``p0_oe_o`` high with the code byte on ``p0_ad_o``, on every fetch at 1.2, 6 and 12 MHz in
the default and the slowest legal configuration, worst case printed and failed above 8
cycles; the self-test's BUSY duration against 15N + 2 for 1, 2 and 4 banks.

Host-side assumptions
---------------------

- The host fetches the window's addresses externally: EA held low, or the window above the
  host's internal program memory.
- No other memory answers PSEN for the window's addresses; another EPROM on P0 must be
  decoded out of the window, or the two would drive P0 together.
- The host's first ALE after its RST falls comes more than 83 ns later; the host samples
  RST once a machine cycle (1 us at 12 MHz) before it starts fetching.
- The host's PSEN, ALE, RD and WR follow the data-sheet figures above; outside them the
  Bad input table applies.
