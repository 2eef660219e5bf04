Overview
========

What the block is
-----------------

brio-ports gives a legacy MCS-51 board the peripheral set of an 8051/8052 behind MOVX.
The host reaches it with ``MOVX A,@DPTR``, ``MOVX @DPTR,A``, ``MOVX A,@Ri`` and
``MOVX @Ri,A`` inside one 256-byte page of external data memory (A15..8 equal to
``CFG.page``). Inside the page the host finds the peripheral SFRs at their documented
addresses minus 80h, with the documented bit layouts and reset values (see *Registers*).

The block is not a CPU. It never sees the host's interrupt vectoring, so every flag that
an 8051 clears by hardware when it vectors (TF0, TF1, edge-mode IE0 and IE1) is cleared
here only by a host write of 0. Interrupts reach the host through ``irq_no``, an
open-drain request wired to the host's INT0 or INT1 pin.

Beside the 8051/8052 set, CFG can build release 2's companion units inside the block, each
left out by default, so that the default configuration is the release-1 block cycle for
cycle:

+-----------------------------------+--------------------+--------------------------------------+
| unit                              | built when         | status                               |
+===================================+====================+======================================+
| reset supervisor                  | ``rstsup.built``   | built: RTL, model and tests          |
| (*Reset supervisor*)              |                    |                                      |
+-----------------------------------+--------------------+--------------------------------------+
| program-memory emulator           | ``pmem.banks``     | built: RTL, model, unit and top      |
| (*Program-memory emulator*)       | not 0              | tests                                |
+-----------------------------------+--------------------+--------------------------------------+
| port extensions: drive modes,     | ``portx.modes``,   | built: RTL, model and top tests      |
| accelerated pull-up, pin-change   | ``portx.pcint``    |                                      |
| interrupt (*Ports*, Release 2     |                    |                                      |
| port features)                    |                    |                                      |
+-----------------------------------+--------------------+--------------------------------------+
| eight-port expander, P4 to P7     | ``port_en[7:4]``   | built: the release-1 port unit; in   |
| (*Ports*, Eight-port expander)    |                    | the model and the top tests          |
|                                   |                    |                                      |
+-----------------------------------+--------------------+--------------------------------------+
| identification registers          | any of the above   | built: RTL, model and top tests      |
| (*Program-memory emulator*,       | (``ident_built``)  |                                      |
| Identification registers)         |                    |                                      |
+-----------------------------------+--------------------+--------------------------------------+

Nothing in the release-1 chapters depends on the release-2 units.

One clock, ``clk_i`` at 96 MHz (10.42 ns), runs everything. Every other input is
asynchronous and sampled on ``clk_i``; the host oscillator ``xtal_i`` is sampled as data
and never used as a clock. The peripherals advance on single-cycle clock enables counted
from the sampled ``xtal_i`` edges, so they keep exact 8051 timing at any host rate from
1.2 to 12 MHz.

Scales at the supported host rates:

===============  =================  =================  ==========================
host oscillator  oscillator period  state (2 periods)  machine cycle (12 periods)
===============  =================  =================  ==========================
12 MHz           8 clk_i            16 clk_i           96 clk_i
6 MHz            16 clk_i           32 clk_i           192 clk_i
1.2 MHz          80 clk_i           160 clk_i          960 clk_i
===============  =================  =================  ==========================

Units
-----

Host bus and register path::

   ale_i, rd_ni, wr_ni --> brio_sync --> brio_strobe_filter x3 --+
   p0_ad_i, p2_a_i -----> brio_sync -----------------------------+--> brio_bus_fe --> p0_ad_o
   rd_ni, wr_ni (raw) ------------------------------------------------> OE gate ----> p0_oe_o
                                                                    |          ^
                                                       SFR request  |          | read data
                                                                    v          | (snapshot)
          +-------------------+-----------------+----------------+-+-----------+-----+------------+
          |                   |                 |                |                   |            |
          v                   v                 v                v                   v            v
    brio_qport x4       brio_timer01       brio_timer2       brio_uart           brio_irq    brio_rstsup
          |                   |                 |                |                   |     (when built)
          +-------------------+--------+--------+----------------+-------------------+------------+
                                       | SFR responses (read_data, hit)
                                       v
                  read combine (brio_ports): OR of read_data, FFh where no unit hits

Resets, time base and the signals between units::

   rst_ni ---------------------------> brio_reset_ctrl ---+--> power-on reset (synchronizers,
   rst_host_i --> brio_sync ---------> (host RST detector, |    xtal edge detector, host RST
                                        2 x brio_rst_sync) |    detector)
                                              ^            +--> core reset (every other register)
                                              | osc edge
   xtal_i ------> brio_sync ----------> brio_timebase --tick--+--> brio_timer01  (mc)
                                                              +--> brio_timer2   (mc, state)
                                                              +--> brio_uart     (osc, state,
                                                                                  mc, phase)

   brio_timer01 --- Timer 1 overflow pulse ----------------------> brio_uart
   brio_timer2  --- Timer 2 overflow pulse, RCLK, TCLK ----------> brio_uart
   brio_timer01 --- TF0, TF1, IE0, IE1 --+
   brio_timer2  --- TF2, EXF2 -----------+-----------------------> brio_irq --> irq_no
   brio_uart    --- RI, TI --------------+

   pin_i ---------------------> brio_sync --> brio_qport x4 ------> pin_o
   t0_i, t1_i, gate0_i, gate1_i -> brio_sync --> brio_timer01
   t2_i, t2ex_i ---------------> brio_sync --> brio_timer2
   rxd_i ---------------------> brio_sync --> brio_uart ----------> txd_o, rxd_o, rxd_oe_o

Reset supervisor, when built (power-on domain)::

   pb_ni ------> brio_sync ------------+
   brio_timebase --- osc edge ---------+
   brio_reset_ctrl - host RST seen ----+--> brio_rstsup ---------------> rst_host_o
   core reset -------------------------+         |
                                                 +--- WDWF AND WDWIE --> brio_irq (IE bit 6)

Release-2 units, when built::

   psen_ni --> brio_sync (bus group) --> brio_bus_fe --- fetch bus -------> brio_pmem
                                         (PSEN filter,                      (80h-8Fh; registers
   p0_oe_o, p0_ad_o <------------------- fetch term of  <-- fetch response -- power-on domain,
                                         the OE gate)       (drive, select,   fetch path core)
                                                             data)             |
                                                                               +-- brio_sram_1p
                                                                                   x banks

   pin_i[n] --> brio_sync --+----------------------------> brio_qport n --> pin_o[n]
                            |                                   ^      \--> pin_pu_o[n]
                            |                PM1, PM0 of port n |
                            +--> brio_portx (A0h-AFh) ----------+
                                      |
                                      +--- OR of PCIF.n AND PCIE.n --> brio_irq (IE bit 6)

   CFG --> brio_ident (F8h-FFh: constants, no flops)

Every synchronizer is a ``brio_sync`` instance in the top; the units receive
synchronized signals only.

==================  ======================  =============================================
unit                registers (offset)      job
==================  ======================  =============================================
brio_sync           --                      the only synchronizer: ``sync_stages`` flops
                                            per bit, reset value per instance
brio_rst_sync       --                      reset synchronizer: asynchronous assertion,
                                            synchronous release
brio_reset_ctrl     --                      power-on and core resets; host RST detector
                                            (24 oscillator periods)
brio_timebase       --                      xtal_i edge detection; osc, state and mc
                                            ticks; phase S1P1..S6P2
brio_strobe_filter  --                      ``min_strobe`` qualification of one strobe;
                                            one each for ALE, RD, WR, in brio_bus_fe
brio_bus_fe         --                      address latch, page match, access sequencing,
                                            read snapshot, P0 drive
brio_qport (x N)    Pn pins n0h, latch n4h  one quasi-bidirectional port, one instance a
                                            built port; P4..P7 at 40h..70h with
                                            ``port_en[7:4]``; drive modes and the
                                            pull-up window with ``portx.modes``
brio_timer01        TCON 08h, TMOD 09h,     Timers 0 and 1, modes 0-3, GATE, counter
                    TL0 0Ah, TL1 0Bh,       inputs, INT0/INT1 flags; one
                    TH0 0Ch, TH1 0Dh        brio_timer01_counter and one
                                            brio_timer01_extint per timer
brio_timer2         T2CON 48h, RCAP2L 4Ah,  Timer 2: auto-reload, capture, baud-rate
                    RCAP2H 4Bh, TL2 4Ch,    generator
                    TH2 4Dh
brio_uart           PCON 17h, SCON 18h,     serial port, modes 0-3, SM2, TB8/RB8, SMOD;
                    SBUF 19h                brio_uart_baud (sample ticks), brio_uart_tx,
                                            brio_uart_rx
brio_irq            IE 28h                  interrupt combiner, ``irq_no``
brio_rstsup         RSCTL 90h, WDKICK 91h,  reset supervisor, built only with
                    RSFLAG 92h, RSCAUSE     ``CFG.rstsup.built``: host reset drive,
                    93h, SWRST 94h          push-button debounce, watchdog, software
                                            reset, oscillator monitor, reset cause; its
                                            timers are brio_rstsup_divider,
                                            brio_rstsup_timer (hold, oscillator
                                            monitor), brio_rstsup_debounce and
                                            brio_rstsup_wdt
brio_pmem           PMCTL 80h .. PMTFDAT    program-memory emulator, built with
                    89h                     ``pmem.banks`` not 0: loader, port arbiter,
                                            March C- self-test, fetch path; one
                                            brio_sram_1p a 4 KiB bank
brio_portx          PCPATn A0h+n, PCIF      port extensions, built with ``portx.modes``
                    A8h, PCIE A9h, PSEL     or ``portx.pcint``: PM1 and PM0 of every
                    AAh, PM1 ABh, PM0 ACh,  port, the pin-change interrupt
                    PCMSK ADh
brio_ident          IDBLK F8h .. IDPORT     identification constants from CFG, built
                    FEh, FFh reserved       with ``ident_built(cfg)``
brio_ports          --                      the top: configuration-driven generate,
                                            synchronizers, wiring, read combine
==================  ======================  =============================================

What passes between the units:

================  ==============================  ============================================
signal            from -> to                      meaning
================  ==============================  ============================================
SFR request       brio_bus_fe -> register units   latched offset (valid every cycle),
                                                  one-cycle write strobe, write data (see
                                                  *Registers*, SFR interface)
SFR response      register units -> read combine  ``hit`` for the current offset and
                                                  ``read_data`` (00h when not hit)
read data         read combine -> brio_bus_fe     OR of the responses, FFh where no unit hits;
                                                  frozen at read acceptance
tick              brio_timebase -> units          ``osc``, ``state``, ``mc`` one-cycle enables
                                                  and ``phase`` 0..11 (see *Clocking and
                                                  reset*)
Timer 1 overflow  brio_timer01 -> brio_uart       one-cycle pulse per Timer 1 overflow, in
                                                  every mode where Timer 1 counts
Timer 2 overflow  brio_timer2 -> brio_uart        one-cycle pulse per Timer 2 overflow in
                                                  baud-rate mode
RCLK, TCLK        brio_timer2 -> brio_uart        T2CON bits selecting Timer 2 as receive /
                                                  transmit baud source
interrupt flags   timers, UART -> brio_irq        TF0, TF1, IE0, IE1, TF2, EXF2, RI, TI as
                                                  held in their registers
extension irq     brio_rstsup, brio_portx ->      OR of WDWF AND WDWIE (supervisor) and of
                  brio_irq                        PCIF.n AND PCIE.n (pin change), under IE
                                                  bit 6; 0 from a unit that is not built
osc edge          brio_timebase -> brio_rstsup    one pulse per synchronized xtal_i rise
host RST seen     brio_reset_ctrl -> brio_rstsup  the host RST detector's pulse on the 24th
                                                  oscillator period of RST high
fetch bus         brio_bus_fe -> brio_pmem        ``brio_fetch_bus_t``: the address load and
                                                  its A15..0, the qualified ALE, PSEN, RD and
                                                  WR levels, the PSEN rise
fetch response    brio_pmem -> brio_bus_fe        ``brio_fetch_rsp_t``: fetch drive, select and
                                                  data, for the P0 enable gate and ``p0_ad_o``
port modes        brio_portx -> brio_qport        ``brio_port_mode_t`` (PM1, PM0 of the port)
                                                  and its value from the next cycle; 0
                                                  (quasi-bidirectional) without ``portx``
port pins         brio_sync -> brio_portx         the synchronized pins of every port, FFh
                                                  where a port is not built
================  ==============================  ============================================

Register space
--------------

The page's 256 offsets split in two (*Registers*):

=========  =================================================================================
offsets    contents
=========  =================================================================================
00h-7Fh    the 8051/8052 SFR map minus 80h: P0..P3 at 00h..30h (latch at + 4), the timers,
           the serial port, IE; P4..P7 of the expander at 40h..70h
80h-8Fh    program-memory emulator (80h-89h)
90h-9Fh    reset supervisor (90h-94h)
A0h-AFh    port extensions (A0h-ADh): patterns, flags, enables, port select, modes, masks
B0h-BFh    serial address filter, filed for later
C0h-CFh    bus trace monitor, filed for later
D0h-F7h    unused
F8h-FFh    identification, read-only: block ID, release and the CFG fields as built
=========  =================================================================================

80h-FFh is the *extension space*, where no 8051 SFR lies: one 16-byte range an extension
unit. Every offset that no built unit implements reads FFh and ignores writes, so software
that finds FFh at F8h knows that no extension unit and no P4 to P7 are there.

Top-level ports
---------------

==============  ===  =====  ===========================================================  ========
name            dir  width  meaning                                                      reset
==============  ===  =====  ===========================================================  ========
``clk_i``       in   1      the only clock, 96 MHz                                       --
``rst_ni``      in   1      power-on reset, active low, asynchronous assertion           --
``ale_i``       in   1      host ALE                                                     --
``p0_ad_i``     in   8      host P0 at the pad: AD7..0, address then data                --
``p2_a_i``      in   8      host P2: A15..8                                              --
``rd_ni``       in   1      host RD (P3.7), active low                                   --
``wr_ni``       in   1      host WR (P3.6), active low                                   --
``psen_ni``     in   1      host PSEN, active low (program-memory emulator); unused      --
                            when the emulator is not built
``rst_host_i``  in   1      host RST pin, active high                                    --
``rst_host_o``  out  1      1 drives the host RST line high (reset supervisor); 0        1 built,
                            leaves it to the board. Tied 0 when the supervisor is        0 not
                            not built                                                    built
``pb_ni``       in   1      reset push-button, active low (reset supervisor); unused     --
                            when the supervisor is not built
``xtal_i``      in   1      host oscillator, 1.2 to 12 MHz, sampled as data              --
``pin_i``       in   S x 8  port pin levels; ``pin_i[n]`` is port n                      --
``t0_i``        in   1      Timer 0 counter input (T0)                                   --
``t1_i``        in   1      Timer 1 counter input (T1)                                   --
``t2_i``        in   1      Timer 2 counter input (T2)                                   --
``t2ex_i``      in   1      Timer 2 reload/capture input (T2EX)                          --
``gate0_i``     in   1      INT0: Timer 0 GATE input and the IE0 source                  --
``gate1_i``     in   1      INT1: Timer 1 GATE input and the IE1 source                  --
``rxd_i``       in   1      serial input (RXD); mode 0 data input                        --
``p0_ad_o``     out  8      read data for P0                                             FFh
``p0_oe_o``     out  1      P0 output enable: high only while a selected read (or, with  0
                            the emulator, a served fetch) is driven
``pin_o``       out  S x 8  port latches; per bit 0 pulls the pin low, 1 releases it     FFh each
                            to the weak pull-up (with ``portx.modes``, the mode table
                            of *Ports*)
``pin_pu_o``    out  S x 8  per bit 1 drives the pin strongly high, 0 leaves it to the   00h each
                            weak pull-up: the accelerated pull-up and push-pull high
                            (*Ports*, Pin drive and modes); 0 on every bit without
                            ``portx.modes``
``txd_o``       out  1      serial output (TXD); mode 0 shift clock                      1
``rxd_o``       out  1      mode 0 data output                                           1
``rxd_oe_o``    out  1      mode 0 data output enable (high while mode 0 transmits)      0
``irq_no``      out  1      interrupt request, active low, for an open-drain pad         1
==============  ===  =====  ===========================================================  ========

S is ``port_slots(CFG)``: the index of the highest set bit of ``port_en`` plus 1, and 1
when no port is built. The pin arrays are ``[S-1:0][7:0]``, index n being port n: 4 x 8 in
the default configuration, as in release 1, and up to 8 x 8 with the expander. A slot whose
port is not built drives ``pin_o`` FFh and ``pin_pu_o`` 00h and does not use its
``pin_i``. A configuration whose highest port is below P3 gets narrower arrays than release
1 gave it (*Ports*, Top-level ports and port slots).

``p0_oe_o`` and ``p0_ad_o`` drive the P0 pad's tri-state buffer; ``pin_o`` and
``irq_no`` drive open-drain pads with pull-ups, ``pin_pu_o`` the pad's strong p-channel
pull-up. ``rst_host_o`` drives the host's RST pin
through a pad or an external buffer, ORed on the board with its own reset sources (*Reset
supervisor*, Board connection). Pads are outside the block.

Configuration
-------------

The block has one parameter, ``CFG`` of type ``brio_pkg::brio_cfg_t``.

===============  =====  =======  =====  ==============================================
field            width  default  legal  meaning
===============  =====  =======  =====  ==============================================
``page``         8      FFh      any    the A15..8 value that selects the window
``port_en``      8      0Fh      any    bit n builds port n; bits 7..4 are P4..P7, the
                                        eight-port expander (release 1: 4 bits, 1111b;
                                        a 4-bit literal still assigns 0Fh)
``has_t01``      1      1        0, 1   Timers 0 and 1 with the INT0/INT1 flags (TCON,
                                        TMOD, TL0..TH1)
``has_t2``       1      1        0, 1   Timer 2 (T2CON, RCAP2L/H, TL2/TH2)
``has_uart``     1      1        0, 1   serial port (PCON, SCON, SBUF)
``sync_stages``  int    2        2..3   depth of every synchronizer
``min_strobe``   int    2        2..4   equal samples a strobe level must hold to be
                                        accepted
``rstsup``       --     --       --     the reset supervisor's fields (below), of type
                                        ``brio_pkg::brio_rstsup_cfg_t``
``portx``        --     --       --     the port extensions' fields (below), of type
                                        ``brio_pkg::brio_portx_cfg_t``
``pmem``         --     --       --     the program-memory emulator's fields (below),
                                        of type ``brio_pkg::brio_pmem_cfg_t``
===============  =====  =======  =====  ==============================================

Every release-2 field defaults to "not built" (``RSTSUP_CFG_DEFAULT``,
``PORTX_CFG_DEFAULT``, ``PMEM_CFG_DEFAULT`` in ``BRIO_CFG_DEFAULT``), and ``port_en``
defaults to the release-1 four ports.

``CFG.rstsup`` (*Reset supervisor*, Time base, gives each field's meaning; ``built`` = 0, the
default, leaves the supervisor out and the other fields unused):

=========================  =====  =======  ==========  =========================================
field                      width  default  legal       meaning
=========================  =====  =======  ==========  =========================================
``built``                  1      0        0, 1        build the reset supervisor
``tick_cycles``            int    96       2..256      clk_i cycles a supervisor tick; 96 is
                                                       1 us
``hold_ticks``             int    50000    1..65535    host reset hold; 50 ms at the defaults
``debounce_ticks``         int    10000    1..65535    push-button debounce; 10 ms at the
                                                       defaults
``osc_timeout_ticks``      int    10       1..65535    oscillator timeout, at least 192 clk_i
                                                       cycles with ``tick_cycles``; 10 us at
                                                       the defaults
``wdt_locked``             1      0        0, 1        watchdog on from power-on and locked on
=========================  =====  =======  ==========  =========================================

``CFG.portx`` (*Ports*, Configuration): the two bits are independent, apply to every built
port alike, and combine with any ``port_en``:

=========================  =====  =======  ==========  =========================================
field                      width  default  legal       meaning
=========================  =====  =======  ==========  =========================================
``modes``                  1      0        0, 1        per-pin drive modes (PM1, PM0) and the
                                                       ``pin_pu_o`` drive
``pcint``                  1      0        0, 1        pin-change interrupt per port, an
                                                       extension source under IE bit 6
=========================  =====  =======  ==========  =========================================

``CFG.pmem`` (*Program-memory emulator*, Configuration):

=========================  =====  =======  ==========  =========================================
field                      width  default  legal       meaning
=========================  =====  =======  ==========  =========================================
``base``                   4      0h       0h..Fh      the window starts at code address
                                                       base x 1000h; base + banks <= 16
``banks``                  int    0        0, 1, 2, 4  window size in 4 KiB banks, one SRAM
                                                       macro each; 0 builds nothing
=========================  =====  =======  ==========  =========================================

The bus front end, the read combine and brio_irq are always built. An elaboration-time
check stops the build when ``sync_stages`` or ``min_strobe`` is outside its legal range
(see *Bus front end*, read latency budget, for why ``min_strobe`` stops at 4), with the
supervisor built when one of its fields is outside its range, and with the emulator built
when ``base`` or ``banks`` is.

A unit that is not built is not instantiated. Its effect on what the host sees (writes to
its offsets are ignored):

+--------------+---------------------+------------------------+--------------------+--------------------------+
| not built    | offsets reading FFh | outputs held at reset  | IE bits reading 0  | inputs unused            |
+==============+=====================+========================+====================+==========================+
| port n       | n0h, n4h            | ``pin_o[n]`` = FFh,    | --                 | ``pin_i[n]``             |
| (P0..P7)     |                     | ``pin_pu_o[n]`` = 00h  |                    |                          |
|              |                     | where slot n exists    |                    |                          |
+--------------+---------------------+------------------------+--------------------+--------------------------+
| Timers 0/1   | 08h..0Dh            | --                     | EX0, ET0, EX1, ET1 | ``t0_i``, ``t1_i``,      |
|              |                     |                        |                    | ``gate0_i``, ``gate1_i`` |
+--------------+---------------------+------------------------+--------------------+--------------------------+
| Timer 2      | 48h, 4Ah..4Dh       | --                     | ET2                | ``t2_i``, ``t2ex_i``     |
+--------------+---------------------+------------------------+--------------------+--------------------------+
| serial port  | 17h..19h            | ``txd_o`` = 1,         | ES                 | ``rxd_i``                |
|              |                     | ``rxd_o`` = 1,         |                    |                          |
|              |                     | ``rxd_oe_o`` = 0       |                    |                          |
+--------------+---------------------+------------------------+--------------------+--------------------------+
| reset        | 90h..9Fh            | ``rst_host_o`` = 0     | EXT (bit 6), with  | ``pb_ni``                |
| supervisor   |                     |                        | no other extension |                          |
|              |                     |                        | source built       |                          |
+--------------+---------------------+------------------------+--------------------+--------------------------+
| program-     | 80h..8Fh            | no fetch drive: the P0 | --                 | ``psen_ni``              |
| memory       |                     | enable and ``p0_ad_o`` |                    |                          |
| emulator     |                     | are release 1's        |                    |                          |
+--------------+---------------------+------------------------+--------------------+--------------------------+
| port         | A0h..AFh            | ``pin_pu_o`` = 00h     | EXT (bit 6), with  | --                       |
| extensions   |                     | (``modes`` = 0);       | no other extension |                          |
|              |                     | every pin              | source built       |                          |
|              |                     | quasi-bidirectional    | (``pcint`` = 0)    |                          |
+--------------+---------------------+------------------------+--------------------+--------------------------+
| identifi-    | F8h..FFh            | --                     | --                 | --                       |
| cation       |                     |                        |                    |                          |
+--------------+---------------------+------------------------+--------------------+--------------------------+

Serial modes 1 and 3 need a timer as baud source. Without Timer 2, RCLK and TCLK do not
exist and both directions use Timer 1. Without Timer 1, a direction whose RCLK (receive)
or TCLK (transmit) is 0 has no baud source; with neither timer built, modes 1 and 3 do not
run at all: nothing is transmitted or received and TI and RI never set. Modes 0 and 2
need no timer.

``make elab`` elaborates 615 configurations in crossed sets, from every combination of the
units at the default ports down to a single port with no timers and no serial port; the sets
sample ``port_en`` and cross the (``sync_stages``, ``min_strobe``) pairs only at the default
ports. ``make lint`` lints eleven configurations in Verilator and slang (both lists:
*Verification*, Configurations). With no flag sources built, ``irq_no`` stays high.
