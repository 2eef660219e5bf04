// tb_top: top-level bench of brio-ports. 96 MHz clk_i, the host BFM on its own oscillator,
// the pin model, the serial peer, the reference model and the monitors around the DUT;
// +TEST picks a test from the test programs, +define+TB_CFG_<NAME> the configuration.
module tb_top;
  import brio_pkg::*;

`ifdef TB_CFG_MIN
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 4'b0001,
      has_t01: 1'b0,
      has_t2: 1'b0,
      has_uart: 1'b0,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "min";
`elsif TB_CFG_UART_ONLY
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 4'b1111,
      has_t01: 1'b0,
      has_t2: 1'b0,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "uart_only";
`elsif TB_CFG_UART_T2
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 4'b1111,
      has_t01: 1'b0,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "uart_t2";
`elsif TB_CFG_PAGE42
  localparam brio_cfg_t TB_CFG = '{
      page: 8'h42,
      port_en: 4'b1111,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "page42";
`elsif TB_CFG_PAGE00
  // The address register's reset value lies inside this page.
  localparam brio_cfg_t TB_CFG = '{
      page: 8'h00,
      port_en: 4'b1111,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "page00";
`elsif TB_CFG_SLOW_SYNC
  // One of the two slowest legal front ends, (3, 3); pmem_slow runs the other, (2, 4).
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 4'b1111,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 3,
      min_strobe: 3,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "slow_sync";
`elsif TB_CFG_RSTSUP
  // The supervisor with short times: H = 800, B = 200 and O = 256 clk_i cycles.
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 4'b1111,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: '{
          built: 1'b1,
          tick_cycles: 4,
          hold_ticks: 200,
          debounce_ticks: 50,
          osc_timeout_ticks: 64,
          wdt_locked: 1'b0
      },
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "rstsup";
`elsif TB_CFG_RSTSUP_LOCKED
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 4'b1111,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: '{
          built: 1'b1,
          tick_cycles: 4,
          hold_ticks: 200,
          debounce_ticks: 50,
          osc_timeout_ticks: 64,
          wdt_locked: 1'b1
      },
      portx: PORTX_CFG_DEFAULT,
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "rstsup_locked";
`elsif TB_CFG_PORTX
  // The port extensions on the default ports: drive modes, pull-up and pin-change interrupt.
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 8'h0F,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: '{modes: 1'b1, pcint: 1'b1},
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "portx";
`elsif TB_CFG_PORTS8
  // The eight-port expander with both port extensions.
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 8'hFF,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: '{modes: 1'b1, pcint: 1'b1},
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "ports8";
`elsif TB_CFG_PORTS_SPARSE
  // P0, P5 and P7 only: slots 1 to 4 and 6 inside the pin arrays are not built.
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 8'hA1,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: '{modes: 1'b1, pcint: 1'b1},
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "ports_sparse";
`elsif TB_CFG_MODES_ONLY
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 8'h0F,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: '{modes: 1'b1, pcint: 1'b0},
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "modes_only";
`elsif TB_CFG_PCINT_RSTSUP
  // The pin-change interrupt beside the reset supervisor (the rstsup times): two sources
  // share IE bit 6.
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 8'h0F,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: '{
          built: 1'b1,
          tick_cycles: 4,
          hold_ticks: 200,
          debounce_ticks: 50,
          osc_timeout_ticks: 64,
          wdt_locked: 1'b0
      },
      portx: '{modes: 1'b0, pcint: 1'b1},
      pmem: PMEM_CFG_DEFAULT
  };
  localparam string TB_CFG_NAME = "pcint_rstsup";
  // Program-memory emulator configurations: begin
`elsif TB_CFG_PMEM
  // The emulator with four banks at base 0: window 0000h-3FFFh.
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 8'h0F,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 2,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: '{base: 4'h0, banks: 4}
  };
  localparam string TB_CFG_NAME = "pmem";
`elsif TB_CFG_PMEM_SLOW
  // One bank at base 1 (window 1000h-1FFFh) behind a slowest legal front end, (2, 4): the
  // longest PSEN qualification; slow_sync runs the other slowest pair, (3, 3).
  localparam brio_cfg_t TB_CFG = '{
      page: 8'hFF,
      port_en: 8'h0F,
      has_t01: 1'b1,
      has_t2: 1'b1,
      has_uart: 1'b1,
      sync_stages: 2,
      min_strobe: 4,
      rstsup: RSTSUP_CFG_DEFAULT,
      portx: PORTX_CFG_DEFAULT,
      pmem: '{base: 4'h1, banks: 1}
  };
  localparam string TB_CFG_NAME = "pmem_slow";
  // Program-memory emulator configurations: end
`else
  localparam brio_cfg_t TB_CFG = BRIO_CFG_DEFAULT;
  localparam string TB_CFG_NAME = "default";
`endif

  localparam real CLK_PERIOD_NS = 1000.0 / 96.0;
  localparam int DEFAULT_OSC_KHZ = 12000;
  localparam longint unsigned DEFAULT_WATCHDOG_CYCLES = 64'd20_000_000;
  localparam int RESET_HOLD_CYCLES = 8;
  localparam real STARTUP_NS = 0.5;
  // irq_no and pin_o may disagree with the model for at most this many consecutive cycles:
  // write commit (sync_stages + min_strobe + 2 after WR rises) plus the output flop plus 3.
  localparam int OUTPUT_WINDOW = int'(TB_CFG.sync_stages) + int'(TB_CFG.min_strobe) + 6;
  // With the drive modes the model applies every port write in its commit cycle (ref_portx),
  // so pin_o and pin_pu_o must equal the model's mode table in every cycle, with no lag.
  localparam int PIN_WINDOW = TB_CFG.portx.modes ? 0 : OUTPUT_WINDOW;

  // ------------------------------------------------------------------------------------------
  // Clock, reset, bench-driven inputs
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic rst_ni;
  logic t0_in;
  logic t1_in;
  logic t2_in;
  logic t2ex_in;
  logic gate0_in;
  logic gate1_in;
  logic rst_host_in;  // the board's other RST sources; the line is this OR rst_host_o
  logic pb_in;  // reset push-button, active low
  longint unsigned clk_cycles;

  string test_name;
  int seed;
  int osc_khz;
  bit failed;
  bit test_running;
  longint unsigned watchdog_limit;
  longint unsigned reads_checked;

  initial begin : clock
    longint unsigned edge_index;
    clk = 1'b0;
    edge_index = 0;
    forever begin
      edge_index++;
      #(real'(edge_index) * CLK_PERIOD_NS / 2.0 - $realtime);
      clk = !clk;
    end
  end

  initial clk_cycles = 0;
  always @(posedge clk) clk_cycles <= clk_cycles + 1;

  // ------------------------------------------------------------------------------------------
  // Bench parts and DUT
  // ------------------------------------------------------------------------------------------
  logic                      xtal;
  logic                      ale;
  logic                      psen_n;
  logic [          7:0]      p2_a;
  logic                      rd_n;
  logic                      wr_n;
  logic [          7:0]      host_p0_data;
  logic                      host_p0_oe;
  logic [          7:0]      mem_p0_data;
  logic                      mem_p0_oe;
  logic [          7:0]      p0_bus;
  // The bench's pins of every port a configuration can have: the DUT's pin_o and pin_pu_o
  // where it has the slot, released (FFh, 00h) where it has none.
  logic [NUM_PORTS-1:0][7:0] pin_o;
  logic [NUM_PORTS-1:0][7:0] pin_pu_o;
  logic [NUM_PORTS-1:0][7:0] pin_level;
  logic [          7:0]      p0_ad_o;
  logic                      p0_oe_o;
  logic                      txd_o;
  logic                      rxd_o;
  logic                      rxd_oe_o;
  logic                      rxd_line;
  logic                      rxd_i;
  logic                      irq_no;
  logic                      rst_host_o;

  tb_xtal u_xtal (.xtal(xtal));

  tb_host_bfm #(
      .CFG(TB_CFG)
  ) u_host (
      .p0_bus      (p0_bus),
      .ale         (ale),
      .psen_n      (psen_n),
      .p2_a        (p2_a),
      .rd_n        (rd_n),
      .wr_n        (wr_n),
      .host_p0_data(host_p0_data),
      .host_p0_oe  (host_p0_oe),
      .mem_p0_data (mem_p0_data),
      .mem_p0_oe   (mem_p0_oe)
  );

  tb_pins #(
      .CFG(TB_CFG)
  ) u_pins (
      .clk       (clk),
      .checking  (u_mon.enabled),
      .core_n    (u_model.core_n),
      .osc_tick  (u_model.osc_tick),
      .model_mode(u_model.portx_mode),
      .pin_o     (pin_o),
      .pin_pu_o  (pin_pu_o),
      .pin_level (pin_level)
  );

  tb_serial_peer u_peer (
      .clk     (clk),
      .txd     (txd_o),
      .rxd_dut (rxd_o),
      .rxd_oe  (rxd_oe_o),
      .rxd_line(rxd_line)
  );

  // RXD is open-drain-like in mode 0: a 0 from either side wins.
  assign rxd_i = rxd_oe_o ? (rxd_o & rxd_line) : rxd_line;

  // Edge guard. Every asynchronous input reaches the DUT, the model and the bus monitor
  // through its own copy (the *_pin nets). A change that would land within EDGE_GUARD_NS of
  // a rising clk_i edge is moved to just after it, so no scheduling race in the simulator
  // decides which edge samples it; every other change passes at once. rst_ni is not guarded:
  // it asserts asynchronously at any instant, and release_rst_ni() places its release.
  localparam real EDGE_GUARD_NS = 0.005;

  function automatic real edge_guard_delay_ns();
    real since_edge;
    since_edge = $realtime - CLK_PERIOD_NS / 2.0;
    since_edge -= CLK_PERIOD_NS * $floor(since_edge / CLK_PERIOD_NS);
    if (since_edge < EDGE_GUARD_NS) return EDGE_GUARD_NS - since_edge;
    if (since_edge > CLK_PERIOD_NS - EDGE_GUARD_NS) begin
      return CLK_PERIOD_NS - since_edge + EDGE_GUARD_NS;
    end
    return 0.0;
  endfunction

  logic                                 xtal_pin;
  logic                                 ale_pin;
  logic            [          7:0]      p0_pin;
  logic            [          7:0]      p2_pin;
  logic                                 rd_n_pin;
  logic                                 wr_n_pin;
  logic                                 psen_n_pin;
  logic                                 rst_host_pin;
  logic                                 board_rst_pin;
  logic                                 pb_pin;
  logic            [NUM_PORTS-1:0][7:0] pin_level_pin;
  logic                                 t0_pin;
  logic                                 t1_pin;
  logic                                 t2_pin;
  logic                                 t2ex_pin;
  logic                                 gate0_pin;
  logic                                 gate1_pin;
  logic                                 rxd_pin;
  longint unsigned                      edge_guard_moves;  // changes moved off a clk_i edge

  initial edge_guard_moves = 0;

  task automatic edge_guard_wait();
    real delay_ns;
    delay_ns = edge_guard_delay_ns();
    if (delay_ns > 0.0) begin
      edge_guard_moves++;
      #(delay_ns);
    end
  endtask

  // P0: pull-ups when nobody drives; contention is checked below.
  always_comb begin
    p0_bus = 8'hFF;
    if (host_p0_oe) p0_bus &= host_p0_data;
    if (mem_p0_oe) p0_bus &= mem_p0_data;
    if (p0_oe_o) p0_bus &= p0_ad_o;
  end

  always begin
    xtal_pin = xtal;
    @(xtal);
    edge_guard_wait();
  end

  always begin
    ale_pin = ale;
    @(ale);
    edge_guard_wait();
  end

  always begin
    p0_pin = p0_bus;
    @(p0_bus);
    edge_guard_wait();
  end

  always begin
    p2_pin = p2_a;
    @(p2_a);
    edge_guard_wait();
  end

  always begin
    rd_n_pin = rd_n;
    @(rd_n);
    edge_guard_wait();
  end

  always begin
    wr_n_pin = wr_n;
    @(wr_n);
    edge_guard_wait();
  end

  always begin
    psen_n_pin = psen_n;
    @(psen_n);
    edge_guard_wait();
  end

  always begin
    rst_host_pin = rst_host_in;
    @(rst_host_in);
    edge_guard_wait();
  end

  // The board's RST line as the block's rst_host_i sees it; the model takes the bench's
  // driver alone and ORs in its own prediction of rst_host_o.
  logic board_rst;
  assign board_rst = rst_host_in || rst_host_o;

  always begin
    board_rst_pin = board_rst;
    @(board_rst);
    edge_guard_wait();
  end

  always begin
    pb_pin = pb_in;
    @(pb_in);
    edge_guard_wait();
  end

  always begin
    pin_level_pin = pin_level;
    @(pin_level);
    edge_guard_wait();
  end

  always begin
    t0_pin = t0_in;
    @(t0_in);
    edge_guard_wait();
  end

  always begin
    t1_pin = t1_in;
    @(t1_in);
    edge_guard_wait();
  end

  always begin
    t2_pin = t2_in;
    @(t2_in);
    edge_guard_wait();
  end

  always begin
    t2ex_pin = t2ex_in;
    @(t2ex_in);
    edge_guard_wait();
  end

  always begin
    gate0_pin = gate0_in;
    @(gate0_in);
    edge_guard_wait();
  end

  always begin
    gate1_pin = gate1_in;
    @(gate1_in);
    edge_guard_wait();
  end

  always begin
    rxd_pin = rxd_i;
    @(rxd_i);
    edge_guard_wait();
  end


  // The DUT's pin arrays have port_slots(CFG) slots; the bench's pin model has NUM_PORTS.
  localparam int PORT_SLOTS = int'(port_slots(TB_CFG));
  localparam int BENCH_PORTS = int'(NUM_PORTS);
  logic [PORT_SLOTS-1:0][7:0] dut_pin_o;
  logic [PORT_SLOTS-1:0][7:0] dut_pin_pu_o;

  if (PORT_SLOTS > BENCH_PORTS) begin : g_bad_slots
    $error("tb_top: the pin model has %0d ports, the configuration %0d", BENCH_PORTS, PORT_SLOTS);
  end

  always_comb begin
    pin_o = '1;
    pin_pu_o = '0;
    pin_o[PORT_SLOTS-1:0] = dut_pin_o;
    pin_pu_o[PORT_SLOTS-1:0] = dut_pin_pu_o;
  end

  brio_ports #(
      .CFG(TB_CFG)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .ale_i     (ale_pin),
      .p0_ad_i   (p0_pin),
      .p2_a_i    (p2_pin),
      .rd_ni     (rd_n_pin),
      .wr_ni     (wr_n_pin),
      .psen_ni   (psen_n_pin),
      .rst_host_i(board_rst_pin),
      .rst_host_o(rst_host_o),
      .pb_ni     (pb_pin),
      .xtal_i    (xtal_pin),
      .pin_i     (pin_level_pin[PORT_SLOTS-1:0]),
      .pin_o     (dut_pin_o),
      .pin_pu_o  (dut_pin_pu_o),
      .t0_i      (t0_pin),
      .t1_i      (t1_pin),
      .t2_i      (t2_pin),
      .t2ex_i    (t2ex_pin),
      .gate0_i   (gate0_pin),
      .gate1_i   (gate1_pin),
      .rxd_i     (rxd_pin),
      .p0_ad_o   (p0_ad_o),
      .p0_oe_o   (p0_oe_o),
      .txd_o     (txd_o),
      .rxd_o     (rxd_o),
      .rxd_oe_o  (rxd_oe_o),
      .irq_no    (irq_no)
  );

  ref_model #(
      .CFG(TB_CFG)
  ) u_model (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .rst_host  (rst_host_pin),
      .xtal      (xtal_pin),
      .wr_n      (wr_n_pin),
      .pulled_low(u_pins.pulled_low),
      .t0        (t0_pin),
      .t1        (t1_pin),
      .t2        (t2_pin),
      .t2ex      (t2ex_pin),
      .gate0     (gate0_pin),
      .gate1     (gate1_pin),
      .rxd       (rxd_pin)
  );

  tb_bus_monitor #(
      .CFG(TB_CFG)
  ) u_mon (
      .clk       (clk),
      .core_rst_n(u_model.core_n),
      .ale       (ale_pin),
      .p0_bus    (p0_pin),
      .p2_a      (p2_pin),
      .rd_n      (rd_n_pin),
      .wr_n      (wr_n_pin),
      .psen_n    (psen_n_pin),
      .p0_oe     (p0_oe_o),
      .p0_ad     (p0_ad_o)
  );

  // Program-memory emulator: begin
  tb_fetch_monitor #(
      .CFG(TB_CFG)
  ) u_fmon (
      .clk       (clk),
      .core_rst_n(u_model.core_n),
      .ale       (ale_pin),
      .p0_bus    (p0_pin),
      .p2_a      (p2_pin),
      .psen_n    (psen_n_pin),
      .rd_n      (rd_n_pin),
      .wr_n      (wr_n_pin),
      .p0_oe     (p0_oe_o),
      .p0_ad     (p0_ad_o)
  );

  tests_pmem #(.CFG(TB_CFG)) u_tests_pmem ();
  // Program-memory emulator: end

  tests_bus #(.CFG(TB_CFG)) u_tests_bus ();
  tests_timers u_tests_timers ();
  tests_timer2 u_tests_timer2 ();
  tests_uart u_tests_uart ();
  tests_mutants u_tests_mutants ();
  tests_cover u_tests_cover ();

`ifdef TB_COVERAGE
  // Functional coverage, in the coverage builds only.
  tb_coverage #(.CFG(TB_CFG)) u_coverage ();
`endif
  tests_rstsup #(.CFG(TB_CFG)) u_tests_rstsup ();
  tests_portx #(.CFG(TB_CFG)) u_tests_portx ();

  // ------------------------------------------------------------------------------------------
  // Failure reporting and watchdog
  // ------------------------------------------------------------------------------------------
  // Prints the one FAIL line; $error then ends the run with a non-zero exit. The report runs
  // in a process of its own so that the many call sites of fail() stay small.
  string fail_reasons[$];
  bit fail_reported;
  event fail_ev;

  function automatic void fail(input string reason);
    failed = 1'b1;
    fail_reasons.push_back(reason);
    ->fail_ev;
  endfunction

  always @(fail_ev) begin
    while (fail_reasons.size() > 0) begin
      string reason;
      reason = fail_reasons.pop_front();
      if (!fail_reported) begin
        fail_reported = 1'b1;
        $display("FAIL %s: %s (config %s, osc %0d kHz, seed %0d, t=%0t)", test_name, reason,
                 TB_CFG_NAME, osc_khz, seed, $time);
      end
      $error("%s", reason);
    end
  end

  task automatic set_watchdog(input longint unsigned cycles);
    watchdog_limit = clk_cycles + cycles;
  endtask

  always @(posedge clk) begin
    if (test_running && clk_cycles > watchdog_limit) begin
      fail($sformatf("watchdog: %0d clk_i cycles without completing", clk_cycles));
    end
  end

  // P0 contention: two drivers for longer than a gate delay.
  logic p0_contention;
  assign p0_contention = (int'(host_p0_oe) + int'(mem_p0_oe) + int'(p0_oe_o)) > 1;

  always @(posedge p0_contention) begin
    #(0.001);
    if (p0_contention && u_mon.enabled) begin
      fail($sformatf(
           "P0 contention: host %0b, program memory %0b, DUT %0b", host_p0_oe, mem_p0_oe, p0_oe_o));
    end
  end

  // Outputs against the model: pin_o and irq_no may lag the model by OUTPUT_WINDOW cycles.
  int pin_mismatch_cycles;
  int irq_mismatch_cycles;
  bit irq_check_enabled;

  // With the drive modes, pin_o and pin_pu_o against the model's mode table; the contention
  // monitor in tb_pins checks the pull-up window cycle by cycle.
  always @(negedge clk) begin
    logic [NUM_PORTS-1:0][7:0] expected_pins;
    logic [NUM_PORTS-1:0][7:0] expected_pull_ups;
    if (u_mon.enabled) begin
      for (int port_index = 0; port_index < int'(NUM_PORTS); port_index++) begin
        expected_pins[port_index] = u_model.expected_pin_o(port_index);
        expected_pull_ups[port_index] = u_model.expected_pin_pu_o(port_index);
      end
      if (pin_o != expected_pins || pin_pu_o != expected_pull_ups) pin_mismatch_cycles++;
      else pin_mismatch_cycles = 0;
      if (pin_mismatch_cycles > PIN_WINDOW) begin
        fail($sformatf(
             "pin_o %016h pin_pu_o %016h, model %016h %016h",
             pin_o,
             pin_pu_o,
             expected_pins,
             expected_pull_ups
             ));
      end
      if (irq_check_enabled && !$isunknown(
              u_model.irq_n_expected
          ) && irq_no != u_model.irq_n_expected) begin
        irq_mismatch_cycles++;
      end else begin
        irq_mismatch_cycles = 0;
      end
      if (irq_mismatch_cycles > OUTPUT_WINDOW) begin
        fail($sformatf("irq_no %0b, model %0b", irq_no, u_model.irq_n_expected));
      end
    end
  end

  // A netlist has no internal core reset or tick nets: its build leaves this check out.
`ifndef TB_NETLIST
  // Core reset, cycle-exact (Clocking and reset, host RST timing): the block's core reset
  // asserts and releases in the model's cycles, with no slack; in every cycle of it the outputs
  // are at their reset values; out of it the osc and mc ticks fall in the model's cycles, so
  // the first tick after a release is checked too.
  longint unsigned reset_cycles_checked;
  initial reset_cycles_checked = 0;

  always @(negedge clk) begin
    logic [NUM_PORTS-1:0][7:0] released_pins;
    released_pins = '1;
    if (u_mon.enabled) begin
      if (u_dut.core_rst_n !== u_model.core_n) begin
        fail($sformatf(
             "cycle %0d: core reset %b, model %b (active low)",
             clk_cycles,
             u_dut.core_rst_n,
             u_model.core_n
             ));
      end
      if (u_model.core_n !== 1'b1) begin
        reset_cycles_checked++;
        if (p0_oe_o !== 1'b0 || pin_o !== released_pins || pin_pu_o !== '0 || irq_no !== 1'b1 ||
            txd_o !== 1'b1 || rxd_o !== 1'b1 || rxd_oe_o !== 1'b0) begin
          fail($sformatf(
               "cycle %0d of core reset: p0_oe_o %b pin_o %016h pin_pu_o %016h irq_no %b txd_o %b rxd_o %b rxd_oe_o %b",
               clk_cycles,
               p0_oe_o,
               pin_o,
               pin_pu_o,
               irq_no,
               txd_o,
               rxd_o,
               rxd_oe_o
               ));
        end
      end else if (u_dut.tick.osc !== u_model.osc_tick || u_dut.tick.mc !== u_model.mc_tick) begin
        fail($sformatf(
             "cycle %0d: osc/mc tick %b%b, model %b%b",
             clk_cycles,
             u_dut.tick.osc,
             u_dut.tick.mc,
             u_model.osc_tick,
             u_model.mc_tick
             ));
      end
    end
  end

  final $display("INFO core reset cycles checked: %0d", reset_cycles_checked);
`endif

  // rst_host_o against ref_rstsup in every cycle, from the first power-on reset: the chapter
  // gives every figure exactly, so there is no window.
  always @(negedge clk) begin
    if (test_running && rst_host_o !== u_model.rstsup_drive) begin
      fail($sformatf(
           "rst_host_o %0b in cycle %0d after power-on, model %0b",
           rst_host_o,
           u_model.u_rstsup.cycle,
           u_model.rstsup_drive
           ));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Tasks for the test programs
  // ------------------------------------------------------------------------------------------
  // Power-on reset; release half an oscillator period after an xtal edge, clear of ticks.
  task automatic reset_por();
    rst_ni = 1'b0;
    repeat (RESET_HOLD_CYCLES) @(posedge clk);
    if (!u_xtal.stopped) begin
      @(u_xtal.rise_ev);
      #(u_xtal.period_ns / 2.0);
    end
    release_rst_ni();
    repeat (2 * int'(TB_CFG.sync_stages) + 2) @(posedge clk);
    u_mon.enable();
    u_fmon.enable();  // Program-memory emulator
  endtask

  // rst_ni rises a quarter clk_i period after an edge: the reset synchronizer's first stage
  // and its assertion then agree on the edge that first samples the release.
  task automatic release_rst_ni();
    @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    rst_ni = 1'b1;
  endtask

  // n of the bench's own machine cycles: 12 xtal rising edges each.
  task automatic wait_mc(input int count);
    longint unsigned target;
    target = u_xtal.edge_count + 64'(12 * count);
    while (u_xtal.edge_count < target) @(u_xtal.rise_ev);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic string value_set(input logic [255:0] acceptable);
    string text;
    text = "";
    for (int value = 0; value < 256; value++) begin
      if (acceptable[value]) text = {text, (text == "") ? "" : "/", $sformatf("%02h", value)};
    end
    return text;
  endfunction

  // Scores a read the host has just made. The bus monitor has already compared the driven
  // byte with the model; here the read must have been driven, at the offset the test meant,
  // and the byte the host sampled must be one the model accepts.
  task automatic score_read(input logic [7:0] offset, input logic [7:0] data, input string form);
    wait (u_mon.read_done);
    reads_checked++;
    if (!u_mon.read_driven) begin
      fail($sformatf("%s read of offset %02h: P0 not driven (host sampled %02h)", form, offset, data
           ));
    end else if (u_mon.read_offset != offset) begin
      fail($sformatf(
           "%s read of offset %02h: the bus latched offset %02h", form, offset, u_mon.read_offset));
    end else if (!u_mon.read_acceptable[data]) begin
      fail($sformatf(
           "%s read of offset %02h: host sampled %02h, expected %s",
           form,
           offset,
           data,
           value_set(
               u_mon.read_acceptable
           )
           ));
    end
  endtask

  // MOVX read at offset (@DPTR) scored against the model.
  task automatic check_read(input logic [7:0] offset);
    logic [7:0] data;
    check_read_data(offset, data);
  endtask

  task automatic check_read_data(input logic [7:0] offset, output logic [7:0] data);
    check_read_form(offset, 1'b0, data);
  endtask

  task automatic check_read_ri(input logic [7:0] offset);
    logic [7:0] data;
    check_read_form(offset, 1'b1, data);
  endtask

  // Scored reads run in a server process of their own: Verilator inlines every task at every
  // call site, and a test program makes hundreds of reads.
  tb_handshake u_read_req ();
  bit         read_request_ri;
  logic [7:0] read_request_offset;
  logic [7:0] read_result;

  task automatic check_read_form(input logic [7:0] offset, input bit ri_form,
                                 output logic [7:0] data);
    u_read_req.claim();
    read_request_offset = offset;
    read_request_ri = ri_form;
    u_read_req.call();
    data = read_result;
    u_read_req.free();
  endtask

  initial begin : read_server
    forever begin
      u_read_req.wait_request();
      if (read_request_ri) u_host.movx_read_ri(read_request_offset, read_result);
      else u_host.movx_read(read_request_offset, read_result);
      score_read(read_request_offset, read_result, read_request_ri ? "@Ri" : "@DPTR");
      u_read_req.done();
    end
  end

  // ------------------------------------------------------------------------------------------
  // Test dispatch
  // ------------------------------------------------------------------------------------------
  initial begin : main
    bit found;
    // rst_ni starts high and falls before the first clk_i edge: from a random initial state
    // only a real falling edge resets every asynchronously reset flop at once.
    rst_ni = 1'b1;
    t0_in = 1'b1;
    t1_in = 1'b1;
    t2_in = 1'b1;
    t2ex_in = 1'b1;
    gate0_in = 1'b1;
    gate1_in = 1'b1;
    rst_host_in = 1'b0;
    pb_in = 1'b1;
    failed = 1'b0;
    fail_reported = 1'b0;
    test_running = 1'b0;
    reads_checked = 0;
    pin_mismatch_cycles = 0;
    irq_mismatch_cycles = 0;
    irq_check_enabled = 1'b1;
    watchdog_limit = DEFAULT_WATCHDOG_CYCLES;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("OSC_KHZ=%d", osc_khz)) osc_khz = DEFAULT_OSC_KHZ;
    process::self().srandom(seed);
    // After every other time-0 initial block (tb_xtal sets its defaults there), before the
    // oscillator's first edge and the first clk_i edge.
    #(STARTUP_NS);
    rst_ni = 1'b0;
    u_xtal.set_khz(osc_khz);
    $display("INFO test %s config %s osc %0d kHz seed %0d", test_name, TB_CFG_NAME, osc_khz, seed);
    test_running = 1'b1;
    reset_por();
    found = 1'b0;
    if (test_name != "") begin
      u_tests_bus.run(test_name, found);
      if (!found) u_tests_timers.run(test_name, found);
      if (!found) u_tests_timer2.run(test_name, found);
      if (!found) u_tests_uart.run(test_name, found);
      if (!found) u_tests_mutants.run(test_name, found);
      if (!found) u_tests_cover.run(test_name, found);
      if (!found) u_tests_rstsup.run(test_name, found);
      if (!found) u_tests_pmem.run(test_name, found);  // Program-memory emulator
      if (!found) u_tests_portx.run(test_name, found);
    end
    if (!found) fail($sformatf("unknown test '%s'", test_name));
    test_running = 1'b0;
    u_mon.report();
    u_fmon.report();  // Program-memory emulator
    $display("INFO reads scored: %0d", reads_checked);
    if (!failed) $display("PASS %s", test_name);
    // Lets the failure report process print before the run ends.
    #(STARTUP_NS);
    $finish;
  end

endmodule
