// brio_ports: MOVX-bus companion chip core with the 8051/8052 peripheral set. It holds the
// resets, every synchronizer, the timebase, the bus front end, the units that CFG builds,
// the read combine and the interrupt source wiring.
module brio_ports #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT,
    parameter type sfr_req_t = brio_pkg::brio_sfr_req_t,
    parameter type sfr_rsp_t = brio_pkg::brio_sfr_rsp_t,
    parameter type fetch_bus_t = brio_pkg::brio_fetch_bus_t,
    parameter type fetch_rsp_t = brio_pkg::brio_fetch_rsp_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions' disable iff also reads the reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic ale_i,
    input logic [7:0] p0_ad_i,
    input logic [7:0] p2_a_i,
    input logic rd_ni,
    input logic wr_ni,
    input logic psen_ni,  // host PSEN (program-memory emulator)
    input logic rst_host_i,
    output logic rst_host_o,  // 1 drives the host RST line high (supervisor)
    input logic pb_ni,  // reset push-button, active low (supervisor)
    input logic xtal_i,
    input logic [brio_pkg::port_slots(CFG)-1:0][7:0] pin_i,
    output logic [brio_pkg::port_slots(CFG)-1:0][7:0] pin_o,
    output logic [brio_pkg::port_slots(CFG)-1:0][7:0] pin_pu_o,  // 1 drives the pin strongly high
    input logic t0_i,
    input logic t1_i,
    input logic t2_i,
    input logic t2ex_i,
    input logic gate0_i,
    input logic gate1_i,
    input logic rxd_i,
    output logic [7:0] p0_ad_o,
    output logic p0_oe_o,
    output logic txd_o,
    output logic rxd_o,
    output logic rxd_oe_o,
    output logic irq_no
);
  import brio_pkg::*;

  localparam int unsigned SYNC_STAGES = CFG.sync_stages;
  localparam int unsigned MIN_STROBE = CFG.min_strobe;
  localparam int unsigned PORT_SLOTS = port_slots(CFG);
  localparam logic PMEM_BUILT = pmem_built(CFG);
  localparam logic PORTX_BUILT = portx_built(CFG);
  localparam logic IDENT_BUILT = ident_built(CFG);

  // Synchronizer idle levels: reset never makes a strobe, an edge or a count.
  localparam logic ALE_IDLE = 1'b0;
  localparam logic STROBE_N_IDLE = 1'b1;
  localparam logic [7:0] BUS_IDLE = 8'hFF;  // AD/A float high on the bus pull-ups
  // With the edge detector's history also at 1, the first osc tick is a real rising edge.
  localparam logic XTAL_IDLE = 1'b1;
  localparam logic RST_HOST_IDLE = 1'b0;
  localparam logic [7:0] PIN_IDLE = 8'hFF;
  localparam logic PERIPH_PIN_IDLE = 1'b1;

  // Outputs of units that are not built sit at their reset values.
  localparam logic [7:0] PIN_RELEASED = 8'hFF;
  localparam logic [7:0] PIN_NO_PULL_UP = 8'h00;
  localparam logic TXD_IDLE = 1'b1;
  localparam logic RXD_IDLE = 1'b1;
  localparam logic RXD_RELEASED = 1'b0;
  localparam logic RST_HOST_RELEASED = 1'b0;  // without the supervisor the board owns RST

  // Synchronizer widths of the unit inputs.
  localparam int unsigned PORT_WIDTH = 8;
  localparam int unsigned T01_PIN_COUNT = 4;  // t0, t1, gate0, gate1
  localparam int unsigned T2_PIN_COUNT = 2;  // t2, t2ex

  // Read combine: one response slot per unit.
  localparam int unsigned UNIT_PORT0 = 0;
  localparam int unsigned UNIT_T01 = NUM_PORTS;
  localparam int unsigned UNIT_T2 = NUM_PORTS + 1;
  localparam int unsigned UNIT_UART = NUM_PORTS + 2;
  localparam int unsigned UNIT_IRQ = NUM_PORTS + 3;
  localparam int unsigned UNIT_RSTSUP = NUM_PORTS + 4;
  localparam int unsigned UNIT_PORTX = NUM_PORTS + 5;
  localparam int unsigned UNIT_PMEM = NUM_PORTS + 6;
  localparam int unsigned UNIT_IDENT = NUM_PORTS + 7;
  localparam int unsigned NUM_UNITS = NUM_PORTS + 8;

  // ---------------------------------------------------------------------------------------
  // Configuration checks
  // ---------------------------------------------------------------------------------------
  if (CFG.sync_stages < SYNC_STAGES_MIN || CFG.sync_stages > SYNC_STAGES_MAX) begin : g_bad_sync
    $error(
        "brio_ports: CFG.sync_stages is %0d, the legal range is %0d to %0d",
        CFG.sync_stages,
        SYNC_STAGES_MIN,
        SYNC_STAGES_MAX
    );
  end
  if (CFG.min_strobe < MIN_STROBE_MIN || CFG.min_strobe > MIN_STROBE_MAX) begin : g_bad_strobe
    $error(
        "brio_ports: CFG.min_strobe is %0d, the legal range is %0d to %0d",
        CFG.min_strobe,
        MIN_STROBE_MIN,
        MIN_STROBE_MAX
    );
  end
  // The drive flop sets sync_stages + min_strobe edges after the first low sample of rd_ni
  // (or psen_ni); with up to one period of sampling phase and one for the port paths that must
  // stay within the read-latency target at the block's ports.
  if (CFG.sync_stages + CFG.min_strobe + 1 + PORT_PATH_CYCLES > READ_LATENCY_MAX)
  begin : g_bad_latency
    $error(
        "brio_ports: CFG.sync_stages + CFG.min_strobe + 1 exceeds %0d clk_i cycles",
        READ_LATENCY_MAX - PORT_PATH_CYCLES
    );
  end

  // ---------------------------------------------------------------------------------------
  // Resets and timebase
  // ---------------------------------------------------------------------------------------
  logic       por_rst_n;
  logic       core_rst_n;
  logic       xtal_sync;
  logic       rst_host_sync;
  logic       osc_edge;
  logic       host_rst_seen;
  brio_tick_t tick;

  brio_reset_ctrl #(
      .CFG(CFG)
  ) u_reset_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rst_host_sync_i(rst_host_sync),
      .osc_edge_i     (osc_edge),
      .host_rst_seen_o(host_rst_seen),
      .por_rst_no     (por_rst_n),
      .core_rst_no    (core_rst_n)
  );

  brio_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(RST_HOST_IDLE)
  ) u_rst_host_sync (
      .clk_i  (clk_i),
      .rst_ni (por_rst_n),
      .async_i(rst_host_i),
      .sync_o (rst_host_sync)
  );

  brio_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(XTAL_IDLE)
  ) u_xtal_sync (
      .clk_i  (clk_i),
      .rst_ni (por_rst_n),
      .async_i(xtal_i),
      .sync_o (xtal_sync)
  );

  brio_timebase u_timebase (
      .clk_i      (clk_i),
      .por_rst_ni (por_rst_n),
      .core_rst_ni(core_rst_n),
      .xtal_sync_i(xtal_sync),
      .osc_edge_o (osc_edge),
      .tick_o     (tick)
  );

  // ---------------------------------------------------------------------------------------
  // Bus front end
  // ---------------------------------------------------------------------------------------
  // The bus lines share one synchronizer depth, so ALE, the strobes and AD/A stay aligned
  // sample for sample.
  localparam int unsigned STROBE_COUNT = 3;  // ALE, RD, WR
  localparam int unsigned BUS_WIDTH = STROBE_COUNT + $bits(p2_a_i) + $bits(p0_ad_i);
  localparam logic [BUS_WIDTH-1:0] BUS_RESET = {
    ALE_IDLE, STROBE_N_IDLE, STROBE_N_IDLE, BUS_IDLE, BUS_IDLE
  };

  logic             ale_sync;
  logic             rd_n_sync;
  logic             wr_n_sync;
  logic             psen_n_sync;
  logic       [7:0] addr_hi_sync;
  logic       [7:0] ad_sync;
  sfr_req_t         sfr_req;
  sfr_rsp_t         combined_rsp;
  fetch_bus_t       fetch_bus;
  fetch_rsp_t       fetch_rsp;

  // With the emulator PSEN joins the bus group, so it is sampled at the same edges as ALE.
  if (PMEM_BUILT) begin : g_bus_sync_psen
    brio_sync #(
        .WIDTH      (BUS_WIDTH + 1),
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE({STROBE_N_IDLE, BUS_RESET})
    ) u_bus_sync (
        .clk_i  (clk_i),
        .rst_ni (por_rst_n),
        .async_i({psen_ni, ale_i, rd_ni, wr_ni, p2_a_i, p0_ad_i}),
        .sync_o ({psen_n_sync, ale_sync, rd_n_sync, wr_n_sync, addr_hi_sync, ad_sync})
    );
  end else begin : g_bus_sync
    brio_sync #(
        .WIDTH      (BUS_WIDTH),
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE(BUS_RESET)
    ) u_bus_sync (
        .clk_i  (clk_i),
        .rst_ni (por_rst_n),
        .async_i({ale_i, rd_ni, wr_ni, p2_a_i, p0_ad_i}),
        .sync_o ({ale_sync, rd_n_sync, wr_n_sync, addr_hi_sync, ad_sync})
    );

    assign psen_n_sync = STROBE_N_IDLE;
  end

  brio_bus_fe #(
      .CFG        (CFG),
      .sfr_req_t  (sfr_req_t),
      .sfr_rsp_t  (sfr_rsp_t),
      .fetch_bus_t(fetch_bus_t),
      .fetch_rsp_t(fetch_rsp_t)
  ) u_bus_fe (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .ale_sync_i    (ale_sync),
      .rd_n_sync_i   (rd_n_sync),
      .wr_n_sync_i   (wr_n_sync),
      .psen_n_sync_i (psen_n_sync),
      .ad_sync_i     (ad_sync),
      .addr_hi_sync_i(addr_hi_sync),
      .rd_n_raw_i    (rd_ni),
      .wr_n_raw_i    (wr_ni),
      .psen_n_raw_i  (psen_ni),
      .sfr_req_o     (sfr_req),
      .sfr_rsp_i     (combined_rsp),
      .fetch_bus_o   (fetch_bus),
      .fetch_rsp_i   (fetch_rsp),
      .p0_ad_o       (p0_ad_o),
      .p0_oe_o       (p0_oe_o)
  );

  // ---------------------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------------------
  sfr_rsp_t unit_rsp[NUM_UNITS];
  brio_irq_src_t irq_src;
  logic ext_irq;  // OR of the extension sources, each under its own enable
  logic t1_overflow;
  logic t2_overflow;
  logic rclk;
  logic tclk;

  // Ports: every slot below PORT_SLOTS has pins at the top; a slot whose port is not built
  // leaves them released and reads no pin. The synchronized pins of all NUM_PORTS ports go to
  // the port extensions, FFh where a port is not built.
  brio_port_mode_t [NUM_PORTS-1:0] port_mode;  // PM1, PM0 of every port
  brio_port_mode_t [NUM_PORTS-1:0] port_mode_next;  // their values from next cycle
  logic [NUM_PORTS-1:0][PORT_WIDTH-1:0] pin_sync_all;
  logic portx_ext_irq;
  logic rstsup_ext_irq;

  for (genvar port_index = 0; port_index < NUM_PORTS; port_index++) begin : g_port
    if (CFG.port_en[port_index]) begin : g_built
      brio_sync #(
          .WIDTH      (PORT_WIDTH),
          .STAGES     (SYNC_STAGES),
          .RESET_VALUE(PIN_IDLE)
      ) u_pin_sync (
          .clk_i  (clk_i),
          .rst_ni (por_rst_n),
          .async_i(pin_i[port_index]),
          .sync_o (pin_sync_all[port_index])
      );

      brio_qport #(
          .CFG       (CFG),
          .PORT_INDEX(port_index),
          .sfr_req_t (sfr_req_t),
          .sfr_rsp_t (sfr_rsp_t)
      ) u_qport (
          .clk_i           (clk_i),
          .rst_ni          (core_rst_n),
          .tick_i          (tick),
          .sfr_req_i       (sfr_req),
          .sfr_rsp_o       (unit_rsp[UNIT_PORT0+port_index]),
          .pin_sync_i      (pin_sync_all[port_index]),
          .port_mode_i     (port_mode[port_index]),
          .port_mode_next_i(port_mode_next[port_index]),
          .pin_o           (pin_o[port_index]),
          .pin_pu_o        (pin_pu_o[port_index])
      );
    end else begin : g_absent
      logic unused_port_mode;

      assign unused_port_mode = ^{port_mode[port_index], port_mode_next[port_index]};
      assign unit_rsp[UNIT_PORT0+port_index] = '0;
      assign pin_sync_all[port_index] = PIN_IDLE;
      if (port_index < PORT_SLOTS) begin : g_slot
        logic unused_pins;

        assign unused_pins = ^pin_i[port_index];
        assign pin_o[port_index] = PIN_RELEASED;
        assign pin_pu_o[port_index] = PIN_NO_PULL_UP;
      end
    end
  end

  if (PORTX_BUILT) begin : g_portx
    brio_portx #(
        .CFG      (CFG),
        .sfr_req_t(sfr_req_t),
        .sfr_rsp_t(sfr_rsp_t)
    ) u_portx (
        .clk_i           (clk_i),
        .rst_ni          (core_rst_n),
        .sfr_req_i       (sfr_req),
        .sfr_rsp_o       (unit_rsp[UNIT_PORTX]),
        .pin_sync_i      (pin_sync_all),
        .port_mode_o     (port_mode),
        .port_mode_next_o(port_mode_next),
        .ext_irq_o       (portx_ext_irq)
    );
  end else begin : g_no_portx
    logic unused_port_inputs;

    assign unused_port_inputs = ^pin_sync_all;
    assign unit_rsp[UNIT_PORTX] = '0;
    assign port_mode = '0;  // quasi-bidirectional: release 1
    assign port_mode_next = '0;
    assign portx_ext_irq = 1'b0;
  end

  if (CFG.has_t01) begin : g_t01
    logic t0_sync;
    logic t1_sync;
    logic gate0_sync;
    logic gate1_sync;

    brio_sync #(
        .WIDTH      (T01_PIN_COUNT),
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE({T01_PIN_COUNT{PERIPH_PIN_IDLE}})
    ) u_t01_sync (
        .clk_i  (clk_i),
        .rst_ni (por_rst_n),
        .async_i({t0_i, t1_i, gate0_i, gate1_i}),
        .sync_o ({t0_sync, t1_sync, gate0_sync, gate1_sync})
    );

    brio_timer01 #(
        .sfr_req_t(sfr_req_t),
        .sfr_rsp_t(sfr_rsp_t)
    ) u_timer01 (
        .clk_i        (clk_i),
        .rst_ni       (core_rst_n),
        .tick_i       (tick),
        .sfr_req_i    (sfr_req),
        .sfr_rsp_o    (unit_rsp[UNIT_T01]),
        .t0_sync_i    (t0_sync),
        .t1_sync_i    (t1_sync),
        .gate0_sync_i (gate0_sync),
        .gate1_sync_i (gate1_sync),
        .t1_overflow_o(t1_overflow),
        .tf0_o        (irq_src.tf0),
        .tf1_o        (irq_src.tf1),
        .ie0_o        (irq_src.ie0),
        .ie1_o        (irq_src.ie1)
    );
  end else begin : g_no_t01
    logic unused_t01_pins;

    assign unused_t01_pins = ^{t0_i, t1_i, gate0_i, gate1_i};
    assign unit_rsp[UNIT_T01] = '0;
    assign t1_overflow = 1'b0;
    assign irq_src.tf0 = 1'b0;
    assign irq_src.tf1 = 1'b0;
    assign irq_src.ie0 = 1'b0;
    assign irq_src.ie1 = 1'b0;
  end

  if (CFG.has_t2) begin : g_t2
    logic t2_sync;
    logic t2ex_sync;

    brio_sync #(
        .WIDTH      (T2_PIN_COUNT),
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE({T2_PIN_COUNT{PERIPH_PIN_IDLE}})
    ) u_t2_sync (
        .clk_i  (clk_i),
        .rst_ni (por_rst_n),
        .async_i({t2_i, t2ex_i}),
        .sync_o ({t2_sync, t2ex_sync})
    );

    brio_timer2 #(
        .sfr_req_t(sfr_req_t),
        .sfr_rsp_t(sfr_rsp_t)
    ) u_timer2 (
        .clk_i        (clk_i),
        .rst_ni       (core_rst_n),
        .tick_i       (tick),
        .sfr_req_i    (sfr_req),
        .sfr_rsp_o    (unit_rsp[UNIT_T2]),
        .t2_sync_i    (t2_sync),
        .t2ex_sync_i  (t2ex_sync),
        .t2_overflow_o(t2_overflow),
        .rclk_o       (rclk),
        .tclk_o       (tclk),
        .tf2_o        (irq_src.tf2),
        .exf2_o       (irq_src.exf2)
    );
  end else begin : g_no_t2
    logic unused_t2_pins;

    assign unused_t2_pins = ^{t2_i, t2ex_i};
    assign unit_rsp[UNIT_T2] = '0;
    assign t2_overflow = 1'b0;
    assign rclk = 1'b0;
    assign tclk = 1'b0;
    assign irq_src.tf2 = 1'b0;
    assign irq_src.exf2 = 1'b0;
  end

  if (CFG.has_uart) begin : g_uart
    logic rxd_sync;

    brio_sync #(
        .WIDTH      (1),
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE(PERIPH_PIN_IDLE)
    ) u_rxd_sync (
        .clk_i  (clk_i),
        .rst_ni (por_rst_n),
        .async_i(rxd_i),
        .sync_o (rxd_sync)
    );

    brio_uart #(
        .CFG      (CFG),
        .sfr_req_t(sfr_req_t),
        .sfr_rsp_t(sfr_rsp_t)
    ) u_uart (
        .clk_i        (clk_i),
        .rst_ni       (core_rst_n),
        .tick_i       (tick),
        .sfr_req_i    (sfr_req),
        .sfr_rsp_o    (unit_rsp[UNIT_UART]),
        .t1_overflow_i(t1_overflow),
        .t2_overflow_i(t2_overflow),
        .rclk_i       (rclk),
        .tclk_i       (tclk),
        .rxd_sync_i   (rxd_sync),
        .txd_o        (txd_o),
        .rxd_o        (rxd_o),
        .rxd_oe_o     (rxd_oe_o),
        .ri_o         (irq_src.ri),
        .ti_o         (irq_src.ti)
    );
  end else begin : g_no_uart
    // Without the serial port the timers' baud outputs have no consumer.
    logic unused_uart_inputs;

    assign unused_uart_inputs = ^{rxd_i, t1_overflow, t2_overflow, rclk, tclk};
    assign unit_rsp[UNIT_UART] = '0;
    assign txd_o = TXD_IDLE;
    assign rxd_o = RXD_IDLE;
    assign rxd_oe_o = RXD_RELEASED;
    assign irq_src.ri = 1'b0;
    assign irq_src.ti = 1'b0;
  end

  // Only the timers, the serial port and the pull-up windows count time; the reset controller
  // uses osc_edge.
  if (!CFG.has_t01 && !CFG.has_t2 && !CFG.has_uart && !(CFG.portx.modes && CFG.port_en != '0))
  begin : g_no_tick_user
    logic unused_tick;

    assign unused_tick = ^tick;
  end

  // ---------------------------------------------------------------------------------------
  // Extension units (offsets 80h-FFh)
  // ---------------------------------------------------------------------------------------
  if (CFG.rstsup.built) begin : g_rstsup
    localparam logic PB_N_IDLE = 1'b1;  // released: reset never makes a press

    logic pb_n_sync;

    brio_sync #(
        .WIDTH      (1),
        .STAGES     (SYNC_STAGES),
        .RESET_VALUE(PB_N_IDLE)
    ) u_pb_sync (
        .clk_i  (clk_i),
        .rst_ni (por_rst_n),
        .async_i(pb_ni),
        .sync_o (pb_n_sync)
    );

    // The supervisor is in the power-on domain: its own drive resets only the core.
    brio_rstsup #(
        .CFG      (CFG),
        .sfr_req_t(sfr_req_t),
        .sfr_rsp_t(sfr_rsp_t)
    ) u_rstsup (
        .clk_i          (clk_i),
        .rst_ni         (por_rst_n),
        .core_rst_ni    (core_rst_n),
        .osc_edge_i     (osc_edge),
        .pb_n_sync_i    (pb_n_sync),
        .host_rst_seen_i(host_rst_seen),
        .sfr_req_i      (sfr_req),
        .sfr_rsp_o      (unit_rsp[UNIT_RSTSUP]),
        .rst_host_o     (rst_host_o),
        .ext_irq_o      (rstsup_ext_irq)
    );
  end else begin : g_no_rstsup
    logic unused_rstsup_inputs;

    assign unused_rstsup_inputs = ^{pb_ni, host_rst_seen};
    assign unit_rsp[UNIT_RSTSUP] = '0;
    assign rst_host_o = RST_HOST_RELEASED;
    assign rstsup_ext_irq = 1'b0;
  end

  // The emulator's registers and SRAM are in the power-on domain; its fetch path is core.
  if (PMEM_BUILT) begin : g_pmem
    brio_pmem #(
        .CFG        (CFG),
        .sfr_req_t  (sfr_req_t),
        .sfr_rsp_t  (sfr_rsp_t),
        .fetch_bus_t(fetch_bus_t),
        .fetch_rsp_t(fetch_rsp_t)
    ) u_pmem (
        .clk_i      (clk_i),
        .rst_ni     (por_rst_n),
        .core_rst_ni(core_rst_n),
        .sfr_req_i  (sfr_req),
        .sfr_rsp_o  (unit_rsp[UNIT_PMEM]),
        .fetch_bus_i(fetch_bus),
        .fetch_rsp_o(fetch_rsp)
    );
  end else begin : g_no_pmem
    logic unused_pmem_inputs;

    assign unused_pmem_inputs = ^{psen_ni, fetch_bus};
    assign unit_rsp[UNIT_PMEM] = '0;
    assign fetch_rsp = '0;
  end

  if (IDENT_BUILT) begin : g_ident
    brio_ident #(
        .CFG      (CFG),
        .sfr_req_t(sfr_req_t),
        .sfr_rsp_t(sfr_rsp_t)
    ) u_ident (
        .clk_i    (clk_i),
        .rst_ni   (core_rst_n),
        .sfr_req_i(sfr_req),
        .sfr_rsp_o(unit_rsp[UNIT_IDENT])
    );
  end else begin : g_no_ident
    assign unit_rsp[UNIT_IDENT] = '0;
  end

  // Every extension source sits under IE bit 6.
  assign ext_irq = rstsup_ext_irq || portx_ext_irq;

  brio_irq #(
      .CFG      (CFG),
      .sfr_req_t(sfr_req_t),
      .sfr_rsp_t(sfr_rsp_t)
  ) u_irq (
      .clk_i    (clk_i),
      .rst_ni   (core_rst_n),
      .sfr_req_i(sfr_req),
      .sfr_rsp_o(unit_rsp[UNIT_IRQ]),
      .irq_src_i(irq_src),
      .ext_irq_i(ext_irq),
      .irq_no   (irq_no)
  );

  // ---------------------------------------------------------------------------------------
  // Read combine
  // ---------------------------------------------------------------------------------------
  // Every unit answers 00h when it does not hit, so the answers OR together; an offset that
  // no unit implements reads FFh.
  logic [NUM_UNITS-1:0] unit_hit;
  logic [          7:0] read_or;

  always_comb begin
    unit_hit = '0;
    read_or  = '0;
    for (int unit_index = 0; unit_index < NUM_UNITS; unit_index++) begin
      unit_hit[unit_index] = unit_rsp[unit_index].hit;
      read_or = read_or | unit_rsp[unit_index].read_data;
    end
  end

  always_comb begin
    combined_rsp = '0;
    combined_rsp.hit = |unit_hit;
    combined_rsp.read_data = (|unit_hit) ? read_or : READ_UNUSED;
  end

`ifndef SYNTHESIS
  // P0 drives only during a selected read or a fetch in the window, never while wr_ni is low,
  // and with the emulator only while exactly one of rd_ni and psen_ni is low.
  if (PMEM_BUILT) begin : g_oe_check_fetch
    a_oe_only_in_read_or_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) p0_oe_o |-> wr_ni && (rd_ni != psen_ni));
  end else begin : g_oe_check
    a_oe_only_in_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) p0_oe_o |-> !rd_ni && wr_ni);
  end

  a_one_unit_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(unit_hit));

  // A write commit follows a qualified WR rise: min_strobe high samples of WR just before.
  // Assertion-only history: wr_n_hist_q[n] is the WR sample taken n + 1 cycles ago.
  logic [MIN_STROBE:0] wr_n_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_n_hist_q <= {(MIN_STROBE + 1) {STROBE_N_IDLE}};
    end else begin
      wr_n_hist_q <= {wr_n_hist_q[MIN_STROBE-1:0], wr_n_sync};
    end
  end

  a_commit_after_wr_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sfr_req.write |-> &wr_n_hist_q[MIN_STROBE:1]);
`endif

endmodule
