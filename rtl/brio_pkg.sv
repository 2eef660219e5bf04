// brio_pkg: shared definitions of brio-ports: the configuration struct, the SFR register
// interface, the timebase tick struct, register offsets and bit positions.
package brio_pkg;

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  // Reset supervisor (Reset supervisor chapter). Times count supervisor ticks of tick_cycles
  // clk_i cycles each, so one short divider feeds narrow counters.
  typedef struct packed {
    logic        built;              // build the supervisor; 0 keeps the release-1 block
    int unsigned tick_cycles;        // clk_i cycles a tick: 96 is 1 us at 96 MHz
    int unsigned hold_ticks;         // host reset hold after any supervisor reset cause
    int unsigned debounce_ticks;     // push-button level must hold this long to count
    int unsigned osc_timeout_ticks;  // no xtal_i edge for this long: oscillator failed
    logic        wdt_locked;         // watchdog enabled from power-on and locked on
  } brio_rstsup_cfg_t;

  localparam brio_rstsup_cfg_t RSTSUP_CFG_DEFAULT = '{
      built: 1'b0,
      tick_cycles: 96,
      hold_ticks: 50_000,
      debounce_ticks: 10_000,
      osc_timeout_ticks: 10,
      wdt_locked: 1'b0
  };

  // Port extensions (Ports chapter, release 2 port features): both apply to every built port.
  typedef struct packed {
    logic modes;  // per-pin drive modes (PM1, PM0) and the pin_pu_o strong high
    logic pcint;  // pin-change interrupt per port, an extension source under IE bit 6
  } brio_portx_cfg_t;

  localparam brio_portx_cfg_t PORTX_CFG_DEFAULT = '{modes: 1'b0, pcint: 1'b0};

  // Program-memory emulator (Program-memory emulator chapter). The window is banks x 4 KiB
  // of code space from A15..12 = base; each bank is one 4096 x 8 SRAM macro.
  typedef struct packed {
    logic [3:0]  base;   // A15..12 of the window's lowest address, a 4 KiB boundary
    int unsigned banks;  // 4 KiB banks: 0 = not built, 1, 2 or 4
  } brio_pmem_cfg_t;

  localparam brio_pmem_cfg_t PMEM_CFG_DEFAULT = '{base: 4'h0, banks: 0};

  typedef struct packed {
    logic [7:0]       page;         // A15..8 value that selects the 256-byte window
    logic [7:0]       port_en;      // one bit per port P7..P0; P4..P7 are the expander's
    logic             has_t01;      // Timers 0 and 1 with the INT0/INT1 flags
    logic             has_t2;       // Timer 2
    logic             has_uart;     // serial port with PCON.SMOD
    int unsigned      sync_stages;  // synchronizer depth, 2 or 3
    int unsigned      min_strobe;   // samples a strobe level must hold to be accepted
    brio_rstsup_cfg_t rstsup;       // reset supervisor, not built by default
    brio_portx_cfg_t  portx;        // port modes and pin-change interrupt, not built by default
    brio_pmem_cfg_t   pmem;         // program-memory emulator, not built by default
  } brio_cfg_t;

  localparam brio_cfg_t BRIO_CFG_DEFAULT = '{
      page: 8'hFF,
      port_en: 8'h0F,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };

  // Legal ranges; the read-latency budget (bus front end chapter) fixes min_strobe's top and
  // refuses the pairs whose whole-cycle count leaves no period for the block's port paths.
  localparam int unsigned SYNC_STAGES_MIN = 2;
  localparam int unsigned SYNC_STAGES_MAX = 3;
  localparam int unsigned MIN_STROBE_MIN = 2;
  localparam int unsigned MIN_STROBE_MAX = 4;
  localparam int unsigned NUM_PORTS = 8;  // the most ports a configuration can build
  localparam int unsigned READ_LATENCY_MAX = 8;
  // The input path to the first synchronizer flop and the drive flop's path to p0_oe_o, which
  // the whole-cycle count leaves out, share this many clk_i periods of the target.
  localparam int unsigned PORT_PATH_CYCLES = 1;

  // Supervisor limits (Reset supervisor chapter): counter widths follow from them.
  localparam int unsigned RSTSUP_TICK_CYCLES_MIN = 2;
  localparam int unsigned RSTSUP_TICK_CYCLES_MAX = 256;
  localparam int unsigned RSTSUP_TIME_TICKS_MAX = 65_535;
  // The oscillator timeout must outlast two periods of the slowest host oscillator
  // (1.2 MHz, 80 clk_i cycles) plus the synchronizer, so a running oscillator never trips it.
  localparam int unsigned RSTSUP_OSC_TIMEOUT_CYCLES_MIN = 192;

  // Port extension limits (Ports chapter, accelerated pull-up): the pull-up window ends at
  // the third osc tick after the write commit, and after this many clk_i cycles at most.
  localparam int unsigned PU_WINDOW_TICKS = 3;
  localparam int unsigned PU_MAX_CYCLES = 255;

  // Program-memory emulator limits (Program-memory emulator chapter, Configuration).
  localparam int unsigned PMEM_BANK_WORDS = 4096;
  localparam int unsigned PMEM_BANK_ADDR_WIDTH = 12;
  localparam int unsigned PMEM_BANKS_MAX = 4;
  localparam int unsigned PMEM_WINDOWS = 16;  // 4 KiB windows in the 64 KiB code space

  /* verilator lint_off UNUSEDSIGNAL */  // the functions below read a few fields of a config
  // True where any extension interrupt source is built: IE bit 6 exists only then.
  function automatic logic ext_irq_built(input brio_cfg_t cfg);
    return cfg.rstsup.built || cfg.portx.pcint;
  endfunction

  function automatic logic pmem_built(input brio_cfg_t cfg);
    return cfg.pmem.banks != 0;
  endfunction

  // The emulator's window as one bit per 4 KiB block of code space, indexed by A15..12, so that
  // every window compare is a lookup in a constant. Below the base the unsigned difference
  // wraps beyond the window.
  function automatic logic [PMEM_WINDOWS-1:0] pmem_window_blocks(input brio_cfg_t cfg);
    logic [PMEM_WINDOWS-1:0] blocks;
    for (int unsigned block = 0; block < PMEM_WINDOWS; block++) begin
      blocks[block] = (block - 32'(cfg.pmem.base)) < cfg.pmem.banks;
    end
    return blocks;
  endfunction

  function automatic logic portx_built(input brio_cfg_t cfg);
    return cfg.portx.modes || cfg.portx.pcint;
  endfunction

  // The identification registers exist with any extension unit, and with any of P4..P7, whose
  // offsets read FFh after reset whether the ports are there or not.
  function automatic logic ident_built(input brio_cfg_t cfg);
    return cfg.rstsup.built || pmem_built(cfg) || portx_built(cfg) || (cfg.port_en[7:4] != '0);
  endfunction

  // Port slots of the top's pin arrays: the highest built port's index plus 1, and 1 when no
  // port is built (an array cannot be empty; that slot is then a port that is not built).
  function automatic int unsigned port_slots(input brio_cfg_t cfg);
    int unsigned slots;
    slots = 1;
    for (int unsigned port_index = 0; port_index < NUM_PORTS; port_index++) begin
      if (cfg.port_en[port_index]) slots = port_index + 1;
    end
    return slots;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // SFR register interface between the bus front end and the peripheral units
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] offset;      // latched A7..0; valid every cycle so reads can follow it
    logic       write;       // one-cycle write commit for offset
    logic [7:0] write_data;  // data captured at write acceptance
    logic       read_done;   // one cycle after the qualified RD rise of a read that stayed valid
  } brio_sfr_req_t;

  typedef struct packed {
    logic       hit;        // the unit implements offset
    logic [7:0] read_data;  // register contents at offset, 00h when hit is low
  } brio_sfr_rsp_t;

  localparam logic [7:0] READ_UNUSED = 8'hFF;

  // ---------------------------------------------------------------------------------------
  // Port modes, from the port extensions to each port (Ports chapter, Mode encoding)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] pm1;  // mode bit 1 of pins 7..0
    logic [7:0] pm0;  // mode bit 0 of pins 7..0
  } brio_port_mode_t;

  // ---------------------------------------------------------------------------------------
  // Fetch interface between the bus front end and the program-memory emulator
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic        addr_load;  // the qualified ALE fall: the address latch loads this cycle
    logic [15:0] load_addr;  // the A15..0 word the latch loads, valid with addr_load
    logic        ale_q;      // qualified levels of the four strobes
    logic        psen_n_q;
    logic        psen_rise;  // the qualified PSEN rise
    logic        rd_n_q;
    logic        wr_n_q;
  } brio_fetch_bus_t;

  typedef struct packed {
    logic       drive;   // the fetch drive flop, for the P0 enable gate
    logic       select;  // p0_ad_o shows data instead of the read-data register
    logic [7:0] data;    // the fetch data register
  } brio_fetch_rsp_t;

  // ---------------------------------------------------------------------------------------
  // Timebase: single-cycle clock enables derived from the sampled host oscillator
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PHASES_PER_MC = 12;  // S1P1 .. S6P2
  localparam logic [3:0] PHASE_S1P1 = 4'd0;
  localparam logic [3:0] PHASE_S6P2 = 4'd11;

  typedef struct packed {
    logic       osc;    // an oscillator period begins (one synchronized xtal_i rising edge)
    logic       state;  // with osc when the new phase is P1 of a state (every 2nd period)
    logic       mc;     // with osc when the new phase is S1P1 (every 12th period)
    logic [3:0] phase;  // 0..11 = S1P1..S6P2 of the period now running
  } brio_tick_t;

  // ---------------------------------------------------------------------------------------
  // Interrupt sources, one bit per flag, gathered from the units for the combiner
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic ie0;
    logic tf0;
    logic ie1;
    logic tf1;
    logic ri;
    logic ti;
    logic tf2;
    logic exf2;
  } brio_irq_src_t;

  // ---------------------------------------------------------------------------------------
  // Register offsets: the 8051/8052 SFR addresses minus 80h
  // ---------------------------------------------------------------------------------------
  localparam logic [7:0] OFS_P0 = 8'h00;
  localparam logic [7:0] OFS_P1 = 8'h10;
  localparam logic [7:0] OFS_P2 = 8'h20;
  localparam logic [7:0] OFS_P3 = 8'h30;
  localparam logic [7:0] OFS_LATCH = 8'h04;  // added to a port offset: read the latch
  localparam logic [7:0] OFS_TCON = 8'h08;
  localparam logic [7:0] OFS_TMOD = 8'h09;
  localparam logic [7:0] OFS_TL0 = 8'h0A;
  localparam logic [7:0] OFS_TL1 = 8'h0B;
  localparam logic [7:0] OFS_TH0 = 8'h0C;
  localparam logic [7:0] OFS_TH1 = 8'h0D;
  localparam logic [7:0] OFS_PCON = 8'h17;
  localparam logic [7:0] OFS_SCON = 8'h18;
  localparam logic [7:0] OFS_SBUF = 8'h19;
  localparam logic [7:0] OFS_IE = 8'h28;
  localparam logic [7:0] OFS_T2CON = 8'h48;
  localparam logic [7:0] OFS_RCAP2L = 8'h4A;
  localparam logic [7:0] OFS_RCAP2H = 8'h4B;
  localparam logic [7:0] OFS_TL2 = 8'h4C;
  localparam logic [7:0] OFS_TH2 = 8'h4D;

  // Extension register space, 80h-FFh: one 16-byte range a unit, decoded on A7..4.
  localparam logic [7:0] EXT_RANGE_MASK = 8'hF0;
  localparam logic [7:0] OFS_RSTSUP_BASE = 8'h90;
  localparam logic [7:0] OFS_RSCTL = 8'h90;
  localparam logic [7:0] OFS_WDKICK = 8'h91;
  localparam logic [7:0] OFS_RSFLAG = 8'h92;
  localparam logic [7:0] OFS_RSCAUSE = 8'h93;
  localparam logic [7:0] OFS_SWRST = 8'h94;
  localparam logic [7:0] OFS_PMEM_BASE = 8'h80;
  localparam logic [7:0] OFS_PMCTL = 8'h80;
  localparam logic [7:0] OFS_PMPTRL = 8'h81;
  localparam logic [7:0] OFS_PMPTRH = 8'h82;
  localparam logic [7:0] OFS_PMDATA = 8'h83;
  localparam logic [7:0] OFS_PMTCTL = 8'h84;
  localparam logic [7:0] OFS_PMTSTAT = 8'h85;
  localparam logic [7:0] OFS_PMTFAL = 8'h86;
  localparam logic [7:0] OFS_PMTFAH = 8'h87;
  localparam logic [7:0] OFS_PMTFEL = 8'h88;
  localparam logic [7:0] OFS_PMTFDAT = 8'h89;
  localparam logic [7:0] OFS_PORTX_BASE = 8'hA0;
  localparam logic [7:0] OFS_PCPAT0 = 8'hA0;  // PCPATn at A0h + n
  localparam logic [7:0] OFS_PCIF = 8'hA8;
  localparam logic [7:0] OFS_PCIE = 8'hA9;
  localparam logic [7:0] OFS_PSEL = 8'hAA;
  localparam logic [7:0] OFS_PM1 = 8'hAB;
  localparam logic [7:0] OFS_PM0 = 8'hAC;
  localparam logic [7:0] OFS_PCMSK = 8'hAD;
  localparam logic [7:0] OFS_IDBLK = 8'hF8;
  localparam logic [7:0] OFS_IDREL = 8'hF9;
  localparam logic [7:0] OFS_IDCORE = 8'hFA;
  localparam logic [7:0] OFS_IDEXT = 8'hFB;
  localparam logic [7:0] OFS_IDPMEM = 8'hFC;
  localparam logic [7:0] OFS_IDBUS = 8'hFD;
  localparam logic [7:0] OFS_IDPORT = 8'hFE;
  localparam logic [7:0] OFS_IDRSVD = 8'hFF;

  // Port n's pin offset.
  function automatic logic [7:0] port_offset(input int unsigned port_index);
    return 8'(port_index << 4);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Bit positions
  // ---------------------------------------------------------------------------------------
  // TCON
  localparam int unsigned TCON_TF1 = 7;
  localparam int unsigned TCON_TR1 = 6;
  localparam int unsigned TCON_TF0 = 5;
  localparam int unsigned TCON_TR0 = 4;
  localparam int unsigned TCON_IE1 = 3;
  localparam int unsigned TCON_IT1 = 2;
  localparam int unsigned TCON_IE0 = 1;
  localparam int unsigned TCON_IT0 = 0;
  // TMOD: Timer 1 in the upper nibble, Timer 0 in the lower
  localparam int unsigned TMOD_GATE = 3;
  localparam int unsigned TMOD_CT = 2;
  localparam int unsigned TMOD_M1 = 1;
  localparam int unsigned TMOD_M0 = 0;
  localparam int unsigned TMOD_T1_SHIFT = 4;
  localparam logic [1:0] TIMER_MODE_13BIT = 2'd0;
  localparam logic [1:0] TIMER_MODE_16BIT = 2'd1;
  localparam logic [1:0] TIMER_MODE_RELOAD8 = 2'd2;
  localparam logic [1:0] TIMER_MODE_SPLIT = 2'd3;
  // PCON
  localparam int unsigned PCON_SMOD = 7;
  // SCON
  localparam int unsigned SCON_SM0 = 7;
  localparam int unsigned SCON_SM1 = 6;
  localparam int unsigned SCON_SM2 = 5;
  localparam int unsigned SCON_REN = 4;
  localparam int unsigned SCON_TB8 = 3;
  localparam int unsigned SCON_RB8 = 2;
  localparam int unsigned SCON_TI = 1;
  localparam int unsigned SCON_RI = 0;
  localparam logic [1:0] UART_MODE_SHIFT = 2'd0;
  localparam logic [1:0] UART_MODE_8BIT_VAR = 2'd1;
  localparam logic [1:0] UART_MODE_9BIT_FIXED = 2'd2;
  localparam logic [1:0] UART_MODE_9BIT_VAR = 2'd3;
  // IE
  localparam int unsigned IE_EA = 7;
  localparam int unsigned IE_EXT = 6;  // extension interrupts, reserved in the 8052
  localparam int unsigned IE_ET2 = 5;
  localparam int unsigned IE_ES = 4;
  localparam int unsigned IE_ET1 = 3;
  localparam int unsigned IE_EX1 = 2;
  localparam int unsigned IE_ET0 = 1;
  localparam int unsigned IE_EX0 = 0;
  // T2CON
  localparam int unsigned T2CON_TF2 = 7;
  localparam int unsigned T2CON_EXF2 = 6;
  localparam int unsigned T2CON_RCLK = 5;
  localparam int unsigned T2CON_TCLK = 4;
  localparam int unsigned T2CON_EXEN2 = 3;
  localparam int unsigned T2CON_TR2 = 2;
  localparam int unsigned T2CON_CT2 = 1;
  localparam int unsigned T2CON_CPRL2 = 0;
  // RSCTL: watchdog enable, timeout select, early-warning and oscillator-reset enables
  localparam int unsigned RSCTL_WDE = 0;
  localparam int unsigned RSCTL_WDSEL_LSB = 1;
  localparam int unsigned RSCTL_WDSEL_WIDTH = 3;
  localparam int unsigned RSCTL_WDWIE = 4;
  localparam int unsigned RSCTL_OSCRE = 5;
  localparam logic [2:0] WDSEL_RESET = 3'd7;  // longest timeout until software picks one
  localparam int unsigned WDT_TIMEOUT_LOG2_MIN = 10;  // WDSEL 0: 2^10 ticks
  // WDKICK: the kick key, two bytes in sequence; bit 0 reads 1 after the first
  localparam logic [7:0] WDT_KEY_FIRST = 8'h55;
  localparam logic [7:0] WDT_KEY_SECOND = 8'hAA;
  localparam int unsigned WDKICK_ARMED = 0;
  // RSFLAG: flags cleared by a host write of 0, set by a write of 1, and a status bit
  localparam int unsigned RSFLAG_WDWF = 0;
  localparam int unsigned RSFLAG_OSCF = 1;
  localparam int unsigned RSFLAG_OSCRUN = 7;
  // RSCAUSE: sticky reset causes, write 1 to clear
  localparam int unsigned RSCAUSE_POR = 0;
  localparam int unsigned RSCAUSE_PB = 1;
  localparam int unsigned RSCAUSE_WDT = 2;
  localparam int unsigned RSCAUSE_SW = 3;
  localparam int unsigned RSCAUSE_OSC = 4;
  localparam int unsigned RSCAUSE_EXT = 5;
  // SWRST: this byte written resets the host
  localparam logic [7:0] SWRST_KEY = 8'hA5;
  // PMCTL: fetch enable and data-port write-protect
  localparam int unsigned PMCTL_EN = 0;
  localparam int unsigned PMCTL_WP = 1;
  // PMTCTL: self-test start
  localparam int unsigned PMTCTL_START = 0;
  // PMTSTAT: self-test status
  localparam int unsigned PMTSTAT_BUSY = 0;
  localparam int unsigned PMTSTAT_DONE = 1;
  localparam int unsigned PMTSTAT_FAIL = 2;
  localparam int unsigned PMTSTAT_REFUSED = 3;
  localparam int unsigned PMTFEL_ELEMENT_WIDTH = 3;  // PMTFEL's ELEMENT field, M1 .. M5
  // PSEL: port index of PM1, PM0 and PCMSK
  localparam int unsigned PSEL_WIDTH = 3;
  // Port modes, (PM1.b, PM0.b) of pin b
  localparam logic [1:0] PORT_MODE_QUASI = 2'b00;
  localparam logic [1:0] PORT_MODE_PUSH_PULL = 2'b01;
  localparam logic [1:0] PORT_MODE_INPUT = 2'b10;
  localparam logic [1:0] PORT_MODE_OPEN_DRAIN = 2'b11;
  // Identification registers
  localparam logic [7:0] ID_BLOCK = 8'h42;  // "B"
  localparam logic [7:0] ID_RELEASE = 8'h02;
  localparam int unsigned IDEXT_RSTSUP = 0;
  localparam int unsigned IDEXT_PMEM = 1;
  localparam int unsigned IDEXT_PMODES = 2;
  localparam int unsigned IDEXT_PCINT = 3;

endpackage
