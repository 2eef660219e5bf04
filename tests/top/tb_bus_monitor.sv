// tb_bus_monitor: watches the host bus at the DUT's pins. A reference of the specification's
// strobe qualification and address latch says when a selected read may drive P0; P0 driven
// at any other time, data changing while driven, a read slower than 8 clk_i cycles and a
// driven byte that the reference model does not accept fail. Every driven read is scored.
// With the program-memory emulator, PSEN excludes reads as RD and WR exclude each other, and
// a drive under PSEN is the fetch monitor's to judge.
module tb_bus_monitor #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT
) (
    input logic       clk,
    input logic       core_rst_n,  // the reference model's core reset
    input logic       ale,
    input logic [7:0] p0_bus,
    input logic [7:0] p2_a,
    input logic       rd_n,
    input logic       wr_n,
    input logic       psen_n,      // 1 when the emulator is not built
    input logic       p0_oe,
    input logic [7:0] p0_ad
);

  localparam int SYNC_STAGES = int'(CFG.sync_stages);
  localparam int MIN_STROBE = int'(CFG.min_strobe);
  localparam int LATENCY_LIMIT = brio_pkg::READ_LATENCY_MAX;
  localparam real CLK_NS = 1000.0 / 96.0;
  localparam real LATENCY_LIMIT_NS = real'(LATENCY_LIMIT) * CLK_NS;
  localparam int LATENCY_BUDGET = SYNC_STAGES + MIN_STROBE + 1;  // the specified worst case
  // The edge guard may move a pin change by up to 5 ps past a clk_i edge.
  localparam real EDGE_TOLERANCE_NS = 0.01;
  localparam real LATENCY_BUDGET_NS = real'(LATENCY_BUDGET) * CLK_NS + EDGE_TOLERANCE_NS;
  // A read fails over the tighter of the target and the configuration's own worst case (Bus
  // front end, read latency budget); the budget keeps one period of the target for the port
  // paths, so in every legal configuration the tighter is the configuration's own.
  localparam int LATENCY_BOUND = (LATENCY_BUDGET < LATENCY_LIMIT) ? LATENCY_BUDGET : LATENCY_LIMIT;
  localparam real LATENCY_BOUND_NS =
      (LATENCY_BUDGET_NS < LATENCY_LIMIT_NS) ? LATENCY_BUDGET_NS : LATENCY_LIMIT_NS;
  localparam real SETTLE_NS = 0.001;  // a gate delay: checks look just after each change
  // Scoring window around the acceptance edge A (the edge after which p0_oe_o rose): the
  // read-data register loads the combine's answer of cycle A - 1; a pin reaches that answer
  // through sync_stages flops, so it shows the model's pins of cycle A - sync_stages - 1.
  // One cycle of slack on each side for a change that lands between two model samples.
  localparam int SCORE_BEFORE = SYNC_STAGES + 3;
  localparam int SCORE_AFTER = 1;
  localparam bit PMEM_BUILT = CFG.pmem.banks != 0;

  typedef struct packed {
    logic       ale;
    logic       rd_n;
    logic       wr_n;
    logic       psen_n;
    logic [7:0] address_lo;
    logic [7:0] address_hi;
  } bus_sample_t;

  typedef struct {
    logic qualified;
    logic run_value;
    int   run_length;
  } filter_t;

  bit enabled;  // off until the first power-on reset
  bus_sample_t sync_line[SYNC_STAGES];
  filter_t ale_filter;
  filter_t rd_filter;
  filter_t wr_filter;
  filter_t psen_filter;
  logic [15:0] run_start_address;  // word sampled with the first sample of ALE's latest run
  logic [15:0] latched_address;
  bit address_valid;
  bit read_active;  // accepted read, before its qualified rise
  bit read_void;
  bit drive_allowed;
  bit drive_allowed_prev;

  // Per-read measurement and scoring.
  longint unsigned last_rd_fall_cycle;
  real last_rd_fall_ns;
  real last_latency_ns;
  longint unsigned last_rd_rise_cycle;
  longint unsigned last_oe_rise_cycle;
  bit oe_seen;  // p0_oe rose during the current RD low interval
  bit rd_low;
  int last_latency;
  logic [7:0] driven_data;
  int worst_latency[int];
  real worst_latency_ns[int];
  int read_count[int];
  logic [7:0] driven_offset;  // latched offset at the drive start
  bit read_done;  // the latest RD low interval has ended and been scored
  bit read_driven;  // ... and it was driven
  logic [7:0] read_offset;  // ... at this offset
  logic [255:0] read_acceptable;  // ... where the model accepts these values
  longint unsigned reads_scored;
  longint unsigned checks_done;
  longint unsigned oe_rises;  // every p0_oe rise after enable()

  function automatic void reset_reference();
    for (int stage = 0; stage < SYNC_STAGES; stage++) begin
      sync_line[stage] = '{
          ale: 1'b0,
          rd_n: 1'b1,
          wr_n: 1'b1,
          psen_n: 1'b1,
          address_lo: 8'hFF,
          address_hi: 8'hFF
      };
    end
    ale_filter = '{qualified: 1'b0, run_value: 1'b0, run_length: MIN_STROBE};
    rd_filter = '{qualified: 1'b1, run_value: 1'b1, run_length: MIN_STROBE};
    wr_filter = '{qualified: 1'b1, run_value: 1'b1, run_length: MIN_STROBE};
    psen_filter = '{qualified: 1'b1, run_value: 1'b1, run_length: MIN_STROBE};
    run_start_address = 16'hFFFF;
    address_valid = 1'b0;
    read_active = 1'b0;
    read_void = 1'b0;
    drive_allowed = 1'b0;
    drive_allowed_prev = 1'b0;
  endfunction

  // One synchronized sample into a strobe filter; returns 1 when the qualified level changes.
  function automatic bit filter_step(inout filter_t filter, input logic sample);
    if (sample == filter.run_value) begin
      filter.run_length++;
    end else begin
      filter.run_value  = sample;
      filter.run_length = 1;
    end
    if (filter.run_value != filter.qualified && filter.run_length >= MIN_STROBE) begin
      filter.qualified = filter.run_value;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    enabled = 1'b0;
    last_rd_fall_cycle = 0;
    last_rd_rise_cycle = 0;
    last_oe_rise_cycle = 0;
    oe_seen = 1'b0;
    rd_low = 1'b0;
    last_latency = 0;
    driven_data = 8'hFF;
    checks_done = 0;
    oe_rises = 0;
    last_rd_fall_ns = 0.0;
    last_latency_ns = 0.0;
    driven_offset = 8'hFF;
    read_done = 1'b1;
    read_driven = 1'b0;
    read_offset = 8'hFF;
    read_acceptable = '0;
    reads_scored = 0;
    reset_reference();
    latched_address = 16'hFFFF;
  end

  task automatic enable();
    enabled = 1'b1;
  endtask

  // The reference: the filter at edge k takes the pin sample of edge k - sync_stages.
  always @(posedge clk or negedge core_rst_n) begin : reference
    bus_sample_t sample;
    bit ale_changed;
    bit rd_changed;
    bit wr_changed;
    bit unused_psen_changed;
    bit psen_high;
    if (!core_rst_n) begin
      // No drive from the model's first core reset cycle on: the bench checks that the block's
      // core reset falls in the same cycles, so no slack is left here.
      reset_reference();
    end else begin
      sample = sync_line[SYNC_STAGES-1];
      for (int stage = SYNC_STAGES - 1; stage > 0; stage--) begin
        sync_line[stage] = sync_line[stage-1];
      end
      sync_line[0] = '{
          ale: ale,
          rd_n: rd_n,
          wr_n: wr_n,
          psen_n: PMEM_BUILT ? psen_n : 1'b1,
          address_lo: p0_bus,
          address_hi: p2_a
      };
      if (sample.ale != ale_filter.run_value) begin
        run_start_address = {sample.address_hi, sample.address_lo};
      end
      ale_changed = filter_step(ale_filter, sample.ale);
      rd_changed = filter_step(rd_filter, sample.rd_n);
      wr_changed = filter_step(wr_filter, sample.wr_n);
      unused_psen_changed = filter_step(psen_filter, sample.psen_n);
      psen_high = psen_filter.qualified;
      drive_allowed_prev = drive_allowed;
      if (ale_changed && !ale_filter.qualified) begin
        latched_address = run_start_address;
        address_valid   = 1'b1;
        // The model records this offset's values from now on, for the reads that follow.
        tb_top.u_model.watch(latched_address[7:0]);
      end
      if (rd_changed && !rd_filter.qualified) begin
        read_active = address_valid && latched_address[15:8] == CFG.page && wr_filter.qualified &&
            psen_high;
        read_void = 1'b0;
      end
      if (rd_changed && rd_filter.qualified) read_active = 1'b0;
      if (read_active && (!wr_filter.qualified || !psen_high)) read_void = 1'b1;
      drive_allowed = read_active && !read_void;
    end
  end

  function automatic void check_drive(input string when);
    checks_done++;
    if (!enabled || !p0_oe) return;
    // A drive under PSEN with RD high is a fetch's: the fetch monitor judges it.
    if (PMEM_BUILT && !psen_n && rd_n) return;
    if (!wr_n) tb_top.fail($sformatf("P0 driven while WR is low (%s)", when));
    else if (PMEM_BUILT && !psen_n)
      tb_top.fail($sformatf("P0 driven while RD and PSEN are low (%s)", when));
    else if (rd_n) tb_top.fail($sformatf("P0 driven while RD is high (%s)", when));
    else if (!(drive_allowed || drive_allowed_prev)) begin
      tb_top.fail(
          $sformatf(
          "P0 driven outside a selected read, latched address %04h (%s)", latched_address, when));
    end
  endfunction

  // Checked a gate delay after every pin change, and in every clk_i cycle (at the falling
  // edge, where the rising edge's updates have settled) below.
  initial begin : pin_change_checks
    forever begin
      @(p0_oe or rd_n or wr_n or ale or psen_n);
      #(SETTLE_NS);
      check_drive("pin change");
    end
  end

  // Read latency: RD fall to p0_oe high, in clk_i edges (the fall's own cycle excluded, the
  // edge that raises p0_oe included) and in ns.
  // Taken at the fall itself, before the p0_oe check below looks a gate delay later: with an
  // RD high too short to qualify, the read goes on and p0_oe rises with this very fall. The
  // pin copy never changes within 5 ps of a rising clk_i edge, so the cycle count is settled.
  always @(negedge rd_n) begin
    rd_low = 1'b1;
    oe_seen = 1'b0;
    read_done = 1'b0;
    read_driven = 1'b0;
    last_rd_fall_cycle = tb_top.clk_cycles;
    last_rd_fall_ns = $realtime;
  end

  // At the end of every RD low interval: a driven byte must be one the model accepts for the
  // offset latched at the drive start, over the window around the acceptance edge.
  always @(posedge rd_n) begin
    logic [255:0] acceptable;
    #(SETTLE_NS);
    rd_low = 1'b0;
    last_rd_rise_cycle = tb_top.clk_cycles;
    if (enabled && oe_seen) begin
      if (!tb_top.u_model.expect_read(
              driven_offset,
              last_oe_rise_cycle - longint'(SCORE_BEFORE),
              last_oe_rise_cycle + longint'(SCORE_AFTER),
              acceptable
          )) begin
        tb_top.fail($sformatf(
                    "driven read of offset %02h: the model was not watching it", driven_offset));
      end else if (!acceptable[driven_data]) begin
        tb_top.fail($sformatf(
                    "read of offset %02h: DUT drove %02h, model expects %s",
                    driven_offset,
                    driven_data,
                    tb_top.value_set(
                        acceptable
                    )
                    ));
      end
      reads_scored++;
      read_driven = 1'b1;
      read_offset = driven_offset;
      read_acceptable = acceptable;
    end
    read_done = 1'b1;
  end

  always @(posedge p0_oe) begin
    int khz;
    #(SETTLE_NS);
    if (enabled) oe_rises++;
    if (enabled && rd_low && !oe_seen) begin
      oe_seen = 1'b1;
      last_oe_rise_cycle = tb_top.clk_cycles;
      last_latency = int'(last_oe_rise_cycle - last_rd_fall_cycle);
      last_latency_ns = $realtime - SETTLE_NS - last_rd_fall_ns;
      driven_data = p0_ad;
      driven_offset = latched_address[7:0];
      khz = tb_top.u_xtal.khz;
      if (!worst_latency.exists(khz)) begin
        worst_latency[khz] = 0;
        worst_latency_ns[khz] = 0.0;
        read_count[khz] = 0;
      end
      read_count[khz]++;
      if (last_latency > worst_latency[khz]) worst_latency[khz] = last_latency;
      if (last_latency_ns > worst_latency_ns[khz]) worst_latency_ns[khz] = last_latency_ns;
      if (last_latency > LATENCY_BOUND || last_latency_ns > LATENCY_BOUND_NS) begin
        tb_top.fail($sformatf(
                    "read latency %0d clk_i cycles (%.2f ns), over the specified %0d (target %0d), offset %02h",
                    last_latency,
                    last_latency_ns,
                    LATENCY_BUDGET,
                    LATENCY_LIMIT,
                    latched_address[7:0]
                    ));
      end
    end
  end

  // In every cycle: the drive rule, and a read accepted by the reference driven in time.
  always @(negedge clk) begin
    check_drive("clk_i cycle");
    if (enabled && rd_low && wr_n && (psen_n || !PMEM_BUILT) && !oe_seen && drive_allowed &&
        tb_top.clk_cycles - last_rd_fall_cycle > longint'(LATENCY_LIMIT)) begin
      tb_top.fail($sformatf(
                  "selected read of offset %02h not driven %0d cycles after RD fell",
                  latched_address[7:0],
                  LATENCY_LIMIT
                  ));
    end
  end

  always @(p0_ad) begin
    #(SETTLE_NS);
    if (enabled && p0_oe && rd_low && oe_seen && p0_ad != driven_data) begin
      tb_top.fail($sformatf("P0 data changed from %02h to %02h while driven", driven_data, p0_ad));
    end
  end

  // Worst latency per host rate seen in this run.
  function automatic void report();
    foreach (worst_latency[khz]) begin
      $display("READ_LATENCY config=%s osc_khz=%0d worst_cycles=%0d worst_ns=%.1f limit_cycles=%0d",
               tb_top.TB_CFG_NAME, khz, worst_latency[khz], worst_latency_ns[khz], LATENCY_LIMIT);
      $display("INFO reads measured at %0d kHz: %0d (specified worst case %0d cycles)", khz,
               read_count[khz], LATENCY_BUDGET);
    end
    $display("INFO driven reads scored by the bus monitor: %0d", reads_scored);
  endfunction

  function automatic int reads_measured();
    int total;
    total = 0;
    foreach (read_count[khz]) total += read_count[khz];
    return total;
  endfunction

endmodule
