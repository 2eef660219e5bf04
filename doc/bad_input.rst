Bad input
=========

What the block does with input that a correct host and board never produce, or produce
only at the edge of their specification, where it is handled, and the test that checks
it. Test names are those of *Verification*; unit-bench tests are marked (unit).

+----------------------+------------------------------+--------------------+------------------------+
| input                | behaviour                    | handled in         | checked by             |
+======================+==============================+====================+========================+
| ALE pulse shorter    | ignored; the previous        | brio_strobe_filter | ``filter_pulse_sweep`` |
| than ``min_strobe``  | address is kept              | (ALE)              | (unit),                |
| samples              |                              |                    | ``bad_ale_short``      |
+----------------------+------------------------------+--------------------+------------------------+
| low glitch shorter   | ignored; the address is      | brio_strobe_filter | ``filter_pulse_sweep`` |
| than ``min_strobe``  | latched at the pulse's real  | (ALE)              | (unit),                |
| samples inside an    | fall                         |                    | ``bad_ale_short``      |
| ALE pulse            |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| RD or WR glitch      | ignored: no access starts    | brio_strobe_filter | ``filter_pulse_sweep`` |
| shorter than         | and none ends; ``p0_oe_o``   | (RD, WR); OE gate  | (unit),                |
| ``min_strobe``       | is still gated off by the    |                    | ``bad_strobe_glitch``  |
| samples              | raw pins for the glitch's    |                    |                        |
|                      | duration                     |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| RD and WR low        | no access: the read is void  | brio_bus_fe        | ``bad_rd_wr_both``     |
| together (either     | and P0 released, the write   | (access            |                        |
| order, overlapping   | is dropped; P0 is never      | sequencing); OE    |                        |
| by ``min_strobe``    | driven while ``wr_ni`` is    | gate               |                        |
| samples or more)     | low                          |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| access outside the   | ignored: no write, P0 not    | brio_bus_fe (page  | ``off_page``           |
| page (latched A15..8 | driven                       | match)             |                        |
| not equal to         |                              |                    |                        |
| ``page``)            |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| RD or WR low with no | no access (address invalid)  | brio_bus_fe        | ``strobe_before_ale``, |
| qualified ALE since  |                              |                    | ``reset_mid_access``   |
| core reset           |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| read or write of an  | write ignored; read returns  | read combine (no   | ``all_offsets``        |
| unused offset, IP    | FFh                          | unit hits)         |                        |
| (38h) included       |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| read or write of a   | write ignored; read returns  | read combine;      | ``all_offsets`` on the |
| disabled unit's      | FFh; its IE bits read 0      | brio_irq           | reduced                |
| offset               |                              |                    | configurations;        |
|                      |                              |                    | ``t01_absent``,        |
|                      |                              |                    | ``uart_absent``        |
+----------------------+------------------------------+--------------------+------------------------+
| write of a read-only | ignored; the bit reads 0     | brio_uart,         | ``random_movx``        |
| bit (PCON bits 6..0, |                              | brio_irq           |                        |
| IE bit 6)            |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| TH or TL write in    | the write wins; TF still     | brio_timer01,      | ``t01_collision``,     |
| the overflow machine | sets                         | brio_timer2        | ``t2_collision``       |
| cycle, the tick's    |                              |                    | (unit),                |
| own cycle included   |                              |                    | ``th_write_overflow``  |
+----------------------+------------------------------+--------------------+------------------------+
| host write of 0 to a | the flag is set              | brio_timer01,      | ``t01_collision``,     |
| flag in the cycle    |                              | brio_timer2,       | ``t01_int_flags``,     |
| hardware sets it     |                              | brio_uart          | ``t2_collision``       |
|                      |                              |                    | (unit),                |
|                      |                              |                    | ``uart_ri_collision``, |
|                      |                              |                    | ``uart_ti_collision``, |
|                      |                              |                    | ``cover_collisions``   |
+----------------------+------------------------------+--------------------+------------------------+
| mode 1 frame with a  | RI stays clear; SBUF and RB8 | brio_uart          | ``uart_sm2_stop0``     |
| zero stop bit while  | unchanged                    |                    |                        |
| SM2 = 1              |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| frame completing     | frame lost; SBUF and RB8     | brio_uart          | ``uart_overrun``       |
| while RI = 1         | unchanged                    |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| start bit shorter    | false start: the receiver    | brio_uart          | ``uart_false_start``   |
| than half a bit      | returns to idle              |                    |                        |
| (majority of samples |                              |                    |                        |
| 7, 8, 9 is 1)        |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| SBUF write during a  | ignored; the frame completes | brio_uart          | ``uart_sbuf_busy``     |
| transmission         | unchanged; TI sets as usual  |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| xtal_i stops         | ticks stop: timers and       | brio_timebase,     | ``tb_xtal_stop``,      |
|                      | serial port freeze and       | brio_reset_ctrl    | ``rst_host_no_xtal``   |
|                      | resume on the next edge; the |                    | (unit), ``xtal_stop``, |
|                      | bus keeps answering; host    |                    | ``timers_xtal_stop``,  |
|                      | RST does nothing             |                    | ``uart_xtal_stop``     |
+----------------------+------------------------------+--------------------+------------------------+
| host RST pulse       | nothing                      | brio_reset_ctrl    | ``rst_host_short``     |
| shorter than 23      |                              |                    | (unit),                |
| oscillator periods   |                              |                    | ``host_rst_short``,    |
| less one clk_i       |                              |                    | ``host_rst_phase``     |
| period (Clocking and |                              |                    |                        |
| reset)               |                              |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| rst_ni or host RST   | outputs return to reset      | brio_reset_ctrl;   | ``reset_mid_access``,  |
| during an access or  | values at once (``p0_oe_o``  | core reset of      | ``uart_reset_frame``   |
| a frame              | low, ``pin_o`` released,     | every unit         |                        |
|                      | ``txd_o`` high, ``rxd_oe_o`` |                    |                        |
|                      | low, ``irq_no`` high); no    |                    |                        |
|                      | partial write; after release |                    |                        |
|                      | no access until the next     |                    |                        |
|                      | qualified ALE fall           |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+
| pin held low outside | not an error: the pin offset | brio_qport         | ``port_pin_low``       |
| while its latch is 1 | reads 0, the latch offset 1  |                    |                        |
+----------------------+------------------------------+--------------------+------------------------+

With the reset supervisor built (``CFG.rstsup.built`` = 1; *Reset supervisor*, Bad input).
Without it these inputs do not exist: ``pb_ni`` is unused and 90h-9Fh are unused offsets,
covered by the rows above (``rstsup_absent``). The supervisor's tests run in the ``rstsup``
and ``rstsup_locked`` configurations (*Verification*, Reset supervisor tests):

+----------------------+------------------------------+----------------------+----------------------+
| input                | behaviour                    | handled in           | checked by           |
+======================+==============================+======================+======================+
| button bounce        | nothing: the debounced state | brio_rstsup_debounce | ``rstsup_button``    |
| (``pb_ni``) shorter  | holds                        |                      |                      |
| than B samples,      |                              |                      |                      |
| either direction     |                              |                      |                      |
+----------------------+------------------------------+----------------------+----------------------+
| WDKICK byte that is  | the sequence disarms;        | brio_rstsup          | ``rstsup_wdt_kick``  |
| neither 55h nor,     | nothing else, no reset       |                      |                      |
| while armed, AAh     |                              |                      |                      |
+----------------------+------------------------------+----------------------+----------------------+
| SWRST write of a     | nothing                      | brio_rstsup          | ``rstsup_swrst``     |
| value other than A5h |                              |                      |                      |
+----------------------+------------------------------+----------------------+----------------------+
| RSCTL write of WDE = | ignored                      | brio_rstsup          | rstsup_wdt_locked,   |
| 0 with               |                              |                      | rstsup_wdt_settings  |
| ``wdt_locked``;      |                              |                      |                      |
| WDSEL write while    |                              |                      |                      |
| the watchdog runs    |                              |                      |                      |
+----------------------+------------------------------+----------------------+----------------------+
| xtal_i stopped       | the hold cannot end (no      | brio_rstsup,         | ``rstsup_osc``,      |
|                      | edges); one oscillator       | brio_rstsup_timer    | ``rstsup_por``       |
|                      | failure event O cycles after | (oscillator          |                      |
|                      | the last edge (OSCF, and     | monitor),            |                      |
|                      | with OSCRE a reset cause);   | brio_reset_ctrl      |                      |
|                      | the block's host RST         |                      |                      |
|                      | detector cannot time the     |                      |                      |
|                      | line, so the core is not     |                      |                      |
|                      | reset by the drive until the |                      |                      |
|                      | oscillator returns           |                      |                      |
+----------------------+------------------------------+----------------------+----------------------+

With the program-memory emulator built (``CFG.pmem.banks`` not 0; *Program-memory emulator*,
Bad input, which is the reference for these rows). Without it ``psen_ni`` is unused and
80h-8Fh are unused offsets, covered by the rows above. The emulator's tests (*Verification*,
Program-memory emulator tests) check these rows, except those that the README lists as not
driven at the top:

+--------------------------+------------------------------------------+------------------------------+
| input                    | behaviour                                | handled in                   |
+==========================+==========================================+==============================+
| PSEN low with RD or WR   | no drive: the fetch term needs RD and WR | brio_bus_fe (OE gate, access |
| low (either order)       | high, the read term PSEN high; the fetch | exclusion); brio_pmem_fetch  |
|                          | or read becomes void, a write is dropped |                              |
+--------------------------+------------------------------------------+------------------------------+
| PSEN pulse (low or high) | ignored: no fetch starts and none ends   | brio_strobe_filter (PSEN)    |
| shorter than             |                                          |                              |
| ``min_strobe`` samples   |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| fetch outside the        | no request, no drive; EN = 0 also ends a | brio_pmem_fetch              |
| window, or while         | fetch in progress                        |                              |
| PMCTL.EN = 0             |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| PSEN already low at the  | not served                               | brio_pmem_fetch              |
| address load             |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| PSEN less than 3 clk_i   | served late if PSEN is still low when    | brio_pmem_fetch              |
| periods after ALE        | the byte is ready, beyond the latency    |                              |
|                          | target                                   |                              |
+--------------------------+------------------------------------------+------------------------------+
| two PSEN pulses after    | the first is served, the second is not   | brio_pmem_fetch              |
| one ALE                  |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| ALE pulse shorter than   | ignored; the previous address and a      | brio_strobe_filter (ALE)     |
| ``min_strobe`` samples   | fetch in progress are kept               |                              |
+--------------------------+------------------------------------------+------------------------------+
| ALE falling during a     | the new address load ends the fetch      | brio_pmem_fetch              |
| fetch                    | (drive off) and starts the next          |                              |
+--------------------------+------------------------------------------+------------------------------+
| PMDATA write while WP =  | ignored: SRAM and pointer unchanged      | brio_pmem (loader)           |
| 1, BUSY, or the pointer  |                                          |                              |
| outside the window       |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| PMDATA read while BUSY   | FFh; pointer unchanged                   | brio_pmem (loader)           |
| or the pointer outside   |                                          |                              |
| the window               |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| self-test start while EN | ignored; REFUSED = 1                     | brio_pmem_march              |
| = 1, WP = 1 or BUSY      |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| EN = 1 written while     | EN stays 0; the other PMCTL bits take    | brio_pmem                    |
| BUSY                     | the write                                |                              |
+--------------------------+------------------------------------------+------------------------------+
| host RST during a fetch  | drive off at once; registers, SRAM and a | core reset of                |
| or the self-test         | running test unaffected (power-on        | brio_pmem_fetch              |
|                          | domain)                                  |                              |
+--------------------------+------------------------------------------+------------------------------+
| ``rst_ni`` during a      | the word being written may be corrupted; | power-on reset               |
| write or the self-test   | the test stops, BUSY = 0, DONE = 0       |                              |
+--------------------------+------------------------------------------+------------------------------+
| xtal_i stops             | nothing: the emulator uses no tick       | --                           |
+--------------------------+------------------------------------------+------------------------------+

With the port extensions built (``CFG.portx``; *Ports*, Bad input, which is the reference
for these rows). Without them A0h-AFh are unused offsets and ``pin_pu_o`` is 0, covered by
the rows above. The port extension tests (*Verification*, Port extension tests) check these
rows:

+--------------------------+------------------------------------------+------------------------------+
| input                    | behaviour                                | handled in                   |
+==========================+==========================================+==============================+
| write to PSEL bits 7..3  | ignored; they read 0                     | brio_portx                   |
+--------------------------+------------------------------------------+------------------------------+
| PSEL selecting a port    | PM1, PM0 and PCMSK read FFh, writes      | brio_portx                   |
| that is not built        | ignored                                  |                              |
+--------------------------+------------------------------------------+------------------------------+
| write to AEh, AFh, or to | ignored; reads FFh                       | read combine (no unit hits)  |
| PCPATn of a port that is |                                          |                              |
| not built                |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| write of 1 to a PCIF or  | ignored; the bit reads 0                 | brio_portx                   |
| PCIE bit of a port that  |                                          |                              |
| is not built             |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| pin held low outside     | expected: strong high against the        | brio_qport (window)          |
| while its                | outside low for the pull-up window only, |                              |
| quasi-bidirectional pin  | then the weak pull-up; the pin reads 0   |                              |
| is written 1             |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| push-pull pin with latch | the board's fault: the block keeps       | brio_qport                   |
| 1 held low outside       | driving high as told                     |                              |
+--------------------------+------------------------------------------+------------------------------+
| writes to one port       | each new window replaces the old; no     | brio_qport (window bound)    |
| faster than the window   | pulse longer than 255 clk_i cycles       |                              |
| (xtal_i stopped, or not  |                                          |                              |
| a host)                  |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+
| xtal_i stopped           | windows end at the 255-cycle bound; the  | brio_qport, brio_portx       |
|                          | pin-change interrupt and the mode        |                              |
|                          | registers keep working                   |                              |
+--------------------------+------------------------------------------+------------------------------+
| pin-change mismatch      | may be missed                            | brio_sync, brio_portx        |
| shorter than one clk_i   |                                          |                              |
| period                   |                                          |                              |
+--------------------------+------------------------------------------+------------------------------+

The eight-port expander and the identification registers (checked by the port extension
tests and the ``all_offsets`` runs of the release-2 configurations):

+--------------------------+------------------------------------------+------------------------------+
| input                    | behaviour                                | handled in                   |
+==========================+==========================================+==============================+
| write to F8h-FFh         | ignored: the registers are constants     | brio_ident                   |
+--------------------------+------------------------------------------+------------------------------+
| read of P4 to P7, or of  | FFh, as any unused offset; software      | read combine                 |
| F8h-FFh, where they are  | tells them apart by IDPORT where         |                              |
| not built                | brio_ident is built                      |                              |
+--------------------------+------------------------------------------+------------------------------+

Outside the specification and not detected:

- **xtal_i high or low for less than 2 clk_i periods**, or a glitch on xtal_i: a tick may
  be lost or added. No test; the clocking requirement states the limit.
- **RD or WR used as port bits by the host** while P2 shows the page: the block cannot tell
  this from a MOVX and may drive P0 (see *Bus front end*, host-side assumptions). No test.
- **Counter and gate inputs whose levels last less than a machine cycle**: a level may be
  missed (see *Timers*, input rates). A documented limit, not tested as bad input.
