Registers
=========

Register map
------------

The map is the 8051/8052 SFR map of *MCS-51 Series Microcontroller: Structure and
Principles*, chapter 2, SFR table, shifted down by 80h:

::

   offset   = SFR address - 80h
   host address (MOVX @DPTR) = CFG.page : offset        e.g. FF08h for TCON at the default page
   host address (MOVX @Ri)   = P2 SFR of the host : Ri  (the host's P2 must equal CFG.page)

Bit names follow the textbook's SFR table. Where the table's scan differs from the usual
8052 names, the usual names are used: T2CON bit 5 is RCLK (printed "BCLK"), bit 0 is CP/RL2,
and the reload/capture bytes are RCAP2L/RCAP2H (printed "RLDL"/"RLDH"). Reset values follow
the textbook's reset-state table, with two settled differences: the textbook leaves SBUF
indeterminate and PCON's unused bits undefined; here both SBUF buffers reset to 00h and PCON
resets to 00h.

SFR space, 00h-7Fh:

======  ========  =======  ========================================  =====  =========================
offset  register  unit     bits 7 .. 0                               reset  access
======  ========  =======  ========================================  =====  =========================
00h     P0 pins   qport 0  P0.7 .. P0.0                              pins   PIN
04h     P0 latch  qport 0  P0.7 .. P0.0                              FFh    RW
08h     TCON      timer01  TF1 TR1 TF0 TR0 IE1 IT1 IE0 IT0           00h    TFx HS, IEx IF, rest RW
09h     TMOD      timer01  GATE C/T M1 M0 | GATE C/T M1 M0           00h    RW
                           (Timer 1)        (Timer 0)
0Ah     TL0       timer01  count                                     00h    HU
0Bh     TL1       timer01  count                                     00h    HU
0Ch     TH0       timer01  count                                     00h    HU
0Dh     TH1       timer01  count (mode 2 reload value)               00h    HU
10h     P1 pins   qport 1  P1.7 .. P1.0                              pins   PIN
14h     P1 latch  qport 1  P1.7 .. P1.0                              FFh    RW
17h     PCON      uart     SMOD - - - - - - -                        00h    SMOD RW, rest R0
18h     SCON      uart     SM0 SM1 SM2 REN TB8 RB8 TI RI             00h    TI RI HS, RB8 HL, rest RW
19h     SBUF      uart     transmit (write) / receive (read)         00h    BUF
20h     P2 pins   qport 2  P2.7 .. P2.0                              pins   PIN
24h     P2 latch  qport 2  P2.7 .. P2.0                              FFh    RW
28h     IE        irq      EA EXT ET2 ES ET1 EX1 ET0 EX0             00h    RW; EXT R0 without an
                                                                            extension source
30h     P3 pins   qport 3  P3.7 .. P3.0                              pins   PIN
34h     P3 latch  qport 3  P3.7 .. P3.0                              FFh    RW
40h     P4 pins   qport 4  P4.7 .. P4.0                              pins   PIN
44h     P4 latch  qport 4  P4.7 .. P4.0                              FFh    RW
48h     T2CON     timer2   TF2 EXF2 RCLK TCLK EXEN2 TR2 C/T2 CP/RL2  00h    TF2 EXF2 HS, rest RW
4Ah     RCAP2L    timer2   reload/capture, low byte                  00h    HU
4Bh     RCAP2H    timer2   reload/capture, high byte                 00h    HU
4Ch     TL2       timer2   count                                     00h    HU
4Dh     TH2       timer2   count                                     00h    HU
50h     P5 pins   qport 5  P5.7 .. P5.0                              pins   PIN
54h     P5 latch  qport 5  P5.7 .. P5.0                              FFh    RW
60h     P6 pins   qport 6  P6.7 .. P6.0                              pins   PIN
64h     P6 latch  qport 6  P6.7 .. P6.0                              FFh    RW
70h     P7 pins   qport 7  P7.7 .. P7.0                              pins   PIN
74h     P7 latch  qport 7  P7.7 .. P7.0                              FFh    RW
======  ========  =======  ========================================  =====  =========================

P0 to P3 exist where ``port_en[3:0]`` builds them, as in release 1. P4 to P7, the eight-port
expander, exist where ``port_en[7:4]`` builds them (*Ports*, Eight-port expander); their
groups lie clear of Timer 2 (48h, 4Ah-4Dh). Their RTL is the release-1 port unit; the
reference model covers them, and the top tests run on eight-port configurations
(*Verification*, Port extension tests).

Extension space
---------------

Offsets 80h-FFh, where no 8051 SFR lies, are the extension space: brio's own registers, one
16-byte range an extension unit, decoded on A7..4 (``EXT_RANGE_MASK``). An extension unit
that is not built has no flops and reads FFh at its offsets like any unused offset; so do
the offsets of a range that its unit leaves unused.

=========  =====================  ================================  =========  ==================
range      unit                   built when                        registers  status
=========  =====================  ================================  =========  ==================
80h-8Fh    pmem (program-memory   ``pmem.banks`` not 0              80h-89h    built
           emulator)
90h-9Fh    rstsup (reset          ``rstsup.built``                  90h-94h    built
           supervisor)
A0h-AFh    portx (port            ``portx.modes`` or                A0h-ADh    built
           extensions)            ``portx.pcint``
B0h-BFh    serial address filter  --                                --         filed for later
C0h-CFh    bus trace monitor      --                                --         filed for later
D0h-F7h    --                     --                                --         unused
F8h-FFh    ident                  any unit above built, or any of   F8h-FFh    built
           (identification)       ``port_en[7:4]``
                                  (``ident_built(cfg)``)
=========  =====================  ================================  =========  ==================

The registers of the extension space:

======  ========  ======  ========================================  =====  =========================
offset  register  unit    bits 7 .. 0                               reset  access
======  ========  ======  ========================================  =====  =========================
80h     PMCTL     pmem    - - - - - - WP EN                         00h    RW; EN write of 1 ignored
                                                                           while BUSY
81h     PMPTRL    pmem    pointer A7..0                             00h    RW, HU (post-increment)
82h     PMPTRH    pmem    pointer A15..8                            00h    RW, HU (carry)
83h     PMDATA    pmem    data port: byte at the pointer            --     data port: a served
                                                                           read or write advances
                                                                           the pointer
84h     PMTCTL    pmem    - - - - - - - START                       00h    W1 starts; reads 00h
85h     PMTSTAT   pmem    - - - - REFUSED FAIL DONE BUSY            00h    R
86h     PMTFAL    pmem    first failing word address A7..0          00h    R
87h     PMTFAH    pmem    - - BANK[1:0] word address A11..8         00h    R
88h     PMTFEL    pmem    - - - - - ELEMENT[2:0]                    00h    R
89h     PMTFDAT   pmem    byte read at the first failure            00h    R
90h     RSCTL     rstsup  - - OSCRE WDWIE WDSEL[2:0] WDE            0Eh    *Reset supervisor*; reset
                                                                           0Fh with ``wdt_locked``
91h     WDKICK    rstsup  - - - - - - - ARMED                       00h    *Reset supervisor*
92h     RSFLAG    rstsup  OSCRUN - - - - - OSCF WDWF                00h    *Reset supervisor*
93h     RSCAUSE   rstsup  - - EXT OSC SW WDT PB POR                 01h    *Reset supervisor*
94h     SWRST     rstsup  key                                       00h    *Reset supervisor*
A0h+n   PCPATn    portx   pin-change pattern of port n (n = 0..7)   00h    RW
A8h     PCIF      portx   PCIF.7 .. PCIF.0 (one flag a port)        00h    HS
A9h     PCIE      portx   PCIE.7 .. PCIE.0 (one enable a port)      00h    RW
AAh     PSEL      portx   - - - - - PSEL[2:0]                       00h    RW, bits 7-3 R0
ABh     PM1       portx   mode bit 1 of pins 7 .. 0 of port PSEL    00h    RW
ACh     PM0       portx   mode bit 0 of pins 7 .. 0 of port PSEL    00h    RW
ADh     PCMSK     portx   pin-change mask of port PSEL              00h    RW
F8h     IDBLK     ident   block ID                                  42h    R
F9h     IDREL     ident   release number                            02h    R
FAh     IDCORE    ident   0 HAS_UART HAS_T2 HAS_T01 PORT_EN[3:0]    CFG    R
FBh     IDEXT     ident   0 0 0 0 PCINT PMODES PMEM RSTSUP          CFG    R
FCh     IDPMEM    ident   BASE[3:0] BANKS[3:0]                      CFG    R
FDh     IDBUS     ident   MIN_STROBE[3:0] SYNC_STAGES[3:0]          CFG    R
FEh     IDPORT    ident   0 0 0 0 PORT_EN[7:4]                      CFG    R
FFh     --        ident   reserved                                  00h    R
======  ========  ======  ========================================  =====  =========================

- **pmem**: every register in the power-on domain; the bit meanings, the loader and the
  self-test are in *Program-memory emulator*, Registers.
- **rstsup**: every register in the power-on domain; access and the write rules (keys,
  lock, write-1-to-clear) are in *Reset supervisor*, Registers.
- **portx**: every register in the core domain. PCPATn exists where ``portx.pcint`` and
  ``port_en[n]`` are 1; PCIF, PCIE and PCMSK with ``portx.pcint``; PSEL with either
  ``portx`` bit; PM1 and PM0 with ``portx.modes``. PM1, PM0 and PCMSK answer for the port
  that PSEL selects and read FFh, ignoring writes, when that port is not built; PCIF and
  PCIE bits of ports that are not built read 0 and ignore writes. *Ports*, Extension
  registers, A0h-AFh.
- **ident**: constants, no flops, writes ignored. IDEXT bit 0 RSTSUP = ``rstsup.built``, bit
  1 PMEM = ``pmem.banks`` not 0, bit 2 PMODES = ``portx.modes``, bit 3 PCINT =
  ``portx.pcint``; IDCORE and IDPORT hold ``port_en``, bit n of each nibble being port n of
  its half. FFh reads 00h while ident is built. *Program-memory emulator*, Identification
  registers.

Units are named without their ``brio_`` prefix. "pins": a pin offset reads the
synchronized pins; after reset, with the latch at FFh and nothing pulling, it reads FFh.
Both SBUF buffers reset to 00h.

.. table:: Access types

   ====  ===============================================================================
   type  meaning
   ====  ===============================================================================
   RW    read and written by the host only
   R     read-only; writes ignored
   R0    reads 0; writes ignored
   PIN   read returns the synchronized pins; a write goes to the port latch, as a write
         to the latch offset does
   HU    hardware updates the byte (count, reload, capture); a host write in the same
         clk_i cycle wins for that byte
   HS    flag: hardware sets it; a host write of 0 clears it, a write of 1 sets it; a
         hardware set wins over a write of 0 in the same cycle
   IF    IE0/IE1: HS in edge mode (ITx = 1); in level mode (ITx = 0) recomputed at every
         ``mc`` tick, a host write standing until the next tick
   HL    RB8: loaded by hardware with a received frame; a hardware load wins over a host
         write in the same cycle (it belongs to the frame that sets RI)
   BUF   SBUF: a write goes to the transmitter (ignored while a transmission is in
         progress); a read returns the receive buffer
   ====  ===============================================================================

IE bits of units that are not built read 0 and ignore writes: EX0, ET0, EX1, ET1 without
Timers 0/1; ES without the serial port; ET2 without Timer 2; bit 6, EXT, without an
extension interrupt source (the supervisor, or ``portx.pcint``: ``ext_irq_built(cfg)``).

What each field does is in the unit chapters: *Ports*, *Timers*, *Serial port*,
*Interrupt output*, *Reset supervisor*, *Program-memory emulator*.

Unimplemented offsets
---------------------

PCON's bits 6..0 are the 8051's GF1, GF0, PD and IDL and three unused bits; none is
implemented.

Every offset not in the map reads FFh and ignores writes. In the default configuration
these are 01h-03h, 05h-07h, 0Eh-0Fh, 11h-13h, 15h-16h, 1Ah-1Fh, 21h-23h, 25h-27h, 29h-2Fh,
31h-33h, 35h-47h, 49h, 4Eh-7Fh and the whole extension space, 80h-FFh. This includes IP
(38h): there are no priorities without a CPU. The offsets of a unit that is not built
behave the same way (see *Overview*, Configuration): P4 to P7 take 40h/44h, 50h/54h,
60h/64h and 70h/74h only when built, and in the extension space only the registers of the
built units answer, never 8Ah-8Fh, 95h-9Fh, AEh-AFh or B0h-F7h.

Reading has no side effects anywhere in the map but one: a read of PMDATA (83h) advances
the emulator's pointer when it completes (*Program-memory emulator*, Loader; the SFR
request's ``read_done`` below). A 16-bit count is read in two MOVX accesses, so a running
timer can carry between them; software uses the usual sequence (read the high byte, the low
byte, the high byte again, and repeat if the high byte changed).

Byte-wide access
----------------

MOVX reads and writes whole bytes; the host has no bit instructions on this map. To change
one bit (TR0, say) it reads the register, modifies it and writes it back in a later bus
cycle, and the write carries every flag of the byte as it was read. A flag that hardware
sets between the read and the write is therefore cleared again: the same-cycle rule below
protects only the write's own cycle. Software keeps that window short, or changes control
bits while the flags of the same register cannot set. For ports the latch offset is the one
to read (see *Ports*).

SFR interface
-------------

Between the bus front end and every register unit, two structs passed as type parameters
(``sfr_req_t`` = ``brio_pkg::brio_sfr_req_t``, ``sfr_rsp_t`` = ``brio_pkg::brio_sfr_rsp_t``):

==============  ========  =====  ============================================================
field           struct    width  meaning
==============  ========  =====  ============================================================
``offset``      request   8      latched A7..0, valid in every cycle; changes only at a
                                 qualified ALE fall (and at core reset). Not qualified by the
                                 page: off-page offsets are answered too, and the front end
                                 ignores the answer.
``write``       request   1      high for exactly one clk_i cycle per committed write
``write_data``  request   8      the data captured at write acceptance; meaningful while
                                 ``write`` is high
``read_done``   request   1      high for exactly one clk_i cycle, the cycle after the one in
                                 which the qualified RD rises, for a read that was accepted
                                 and did not become void; carries the same latched offset,
                                 with the timing of ``write``. Only the emulator's data port
                                 uses it (post-increment after the host has taken the byte);
                                 every other unit ignores it. Driven 0 until the emulator's
                                 bus front end change is built
``hit``         response  1      the unit implements ``offset``
``read_data``   response  8      the register at ``offset``; 00h when ``hit`` is low
==============  ========  =====  ============================================================

Rules:

- Each unit decodes its own offsets and answers in the same cycle, combinationally from
  its registers; no unit may take more than one cycle or hold off the request.
- A unit takes a write in the cycle ``write`` is high and shows the new value from the next
  cycle.
- The offset sets of the units are disjoint: at most one unit hits any offset.
- The read combine in the top ORs the ``read_data`` of every built unit and returns FFh
  where no unit hits: ``read = (any hit) ? OR(read_data) : FFh``. The bus front end's
  read-data register samples this value every cycle until read acceptance.

::

               sfr_req_t (offset, write, write_data, read_done)
   brio_bus_fe --------------+--------------+--------------+-------------+------------+
                             v              v              v             v            v
                        brio_qport     brio_timer01   brio_timer2    brio_uart    brio_irq
                        (one a built
                        port, P0..P7)
                             |              |              |             |            |
                             +------- sfr_rsp_t (hit, read_data) --------+------------+
                             |                     |
                             |  extension units, when built: brio_pmem, brio_rstsup,
                             |  brio_portx, brio_ident (same request, same response)
                             +---------------------+
                                                   v
                              OR of read_data; FFh when no hit ---> read-data register

Same-cycle collisions
---------------------

The host's write commits in one clk_i cycle and may land in the same cycle as a hardware
update. The rules, which the unit chapters apply register by register (*Timers*, Timing
conventions):

+----------------------------------------------+----------------------------------------------+
| collision in one clk_i cycle                 | result                                       |
+==============================================+==============================================+
| host write to a data byte (TL0, TH0, TL1,    | the write wins for that byte; every other    |
| TH1, TL2, TH2, RCAP2L, RCAP2H) and a         | byte and flag takes the hardware update,     |
| hardware update of that byte (count, reload, | computed from the values before the write    |
| capture)                                     |                                              |
+----------------------------------------------+----------------------------------------------+
| host write of 0 to a flag (TF0, TF1, IE0,    | the flag is set: no event is lost            |
| IE1, TF2, EXF2, TI, RI; WDWF, OSCF and       |                                              |
| PCIF.n in the extension space) and a         |                                              |
| hardware set of it                           |                                              |
+----------------------------------------------+----------------------------------------------+
| host write to a control bit (TRx, TMOD, ITx, | the tick acts on the old value; the new      |
| T2CON controls, SCON mode bits) and a tick   | value applies from the next cycle            |
+----------------------------------------------+----------------------------------------------+
| level-mode IE0/IE1 written, then an ``mc``   | the tick's value replaces the written one    |
| tick                                         |                                              |
+----------------------------------------------+----------------------------------------------+
| host write to RB8 and a received frame       | the frame's value                            |
| loading it                                   |                                              |
+----------------------------------------------+----------------------------------------------+
| SBUF write while a transmission is in        | ignored; the frame in progress completes     |
| progress                                     | unchanged and TI sets as usual               |
+----------------------------------------------+----------------------------------------------+

Overflow machine cycle. The overflow machine cycle is the one that starts with the
overflowing ``mc`` tick, from the tick's own clk_i cycle to the next ``mc`` tick. A TH or TL
write that commits anywhere in it leaves the written value and TF set. Software uses this to
reload a free-running timer without losing a count.

A host write of 1 to any flag sets it, as on the 8051.
