// tb_fetch_monitor: watches code fetches at the DUT's pins. A reference of the specification's
// strobe qualification, address load and fetch request says when a fetch may drive P0; it
// scores the host's tPLIV sample of every fetch against the reference model's code byte,
// measures the fetch latency (PSEN fall to p0_oe_o high), the ALE-to-PSEN distance d of every
// served fetch and the release at PSEN rise.
module tb_fetch_monitor #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT
) (
    input logic       clk,
    input logic       core_rst_n,  // the reference model's core reset
    input logic       ale,
    input logic [7:0] p0_bus,
    input logic [7:0] p2_a,
    input logic       psen_n,
    input logic       rd_n,
    input logic       wr_n,
    input logic       p0_oe,
    input logic [7:0] p0_ad
);

`ifdef TB_CFG_PMEM
  `define TB_PMEM_HOOKS
`elsif TB_CFG_PMEM_SLOW
  `define TB_PMEM_HOOKS
`endif

  localparam bit PMEM_BUILT = CFG.pmem.banks != 0;
  localparam int SYNC_STAGES = int'(CFG.sync_stages);
  localparam int MIN_STROBE = int'(CFG.min_strobe);
  localparam int PMEM_BASE = int'(CFG.pmem.base);
  localparam int PMEM_END = int'(CFG.pmem.base) + int'(CFG.pmem.banks);
  localparam int LATENCY_LIMIT = brio_pkg::READ_LATENCY_MAX;
  localparam real CLK_NS = 1000.0 / 96.0;
  // Fetch latency budget (Program-memory emulator): s + m + 1 cycles, never over the target.
  localparam int LATENCY_BUDGET = SYNC_STAGES + MIN_STROBE + 1;
  localparam int LATENCY_BOUND = (LATENCY_BUDGET < LATENCY_LIMIT) ? LATENCY_BUDGET : LATENCY_LIMIT;
  // The edge guard may move a pin change by up to 5 ps past a clk_i edge.
  localparam real EDGE_TOLERANCE_NS = 0.01;
  localparam real LATENCY_BOUND_NS = real'(LATENCY_BOUND) * CLK_NS + EDGE_TOLERANCE_NS;
  localparam real SETTLE_NS = 0.001;  // a gate delay: checks look just after each change
  // Fetch latency budget: the byte is in the fetch data register by P when d = P - L >= 4.
  localparam int DISTANCE_NEEDED = 4;

  typedef struct packed {
    logic       ale;
    logic       psen_n;
    logic       rd_n;
    logic       wr_n;
    logic [7:0] address_lo;
    logic [7:0] address_hi;
  } bus_sample_t;

  typedef struct {
    logic qualified;
    logic run_value;
    int   run_length;
  } filter_t;

  // Reference fetch state: LOADED from an address load with a request until PSEN qualifies
  // low (ACTIVE), which lasts until the qualified PSEN rise; RD or WR qualified low, an
  // address load without request and core reset end it.
  typedef enum logic [1:0] {
    F_IDLE,
    F_LOADED,
    F_ACTIVE
  } fetch_state_e;

  bit enabled;  // off until the first power-on reset
  bit trace;  // +FETCH_TRACE prints every address load, PSEN edge and fetch drive
  bus_sample_t sync_line[SYNC_STAGES];
  filter_t ale_filter;
  filter_t psen_filter;
  filter_t rd_filter;
  filter_t wr_filter;
  logic [15:0] run_start_address;
  logic [15:0] load_address;  // the latest address load's word
  bit load_pending;  // an address load this cycle: the request is decided at the falling edge
  bit levels_high_at_load;  // PSEN, RD and WR qualified high in the load cycle
  bit request;  // the latest address load raised a fetch request
  bit en_at_load;  // the model's EN in the load cycle
  bit uncertain;  // EN changed during the fetch: either outcome is accepted
  fetch_state_e fetch_state;
  bit drive_allowed;
  bit drive_allowed_prev;

  // Per PSEN low interval at the pins.
  bit psen_low;
  bit oe_seen;  // p0_oe rose during this PSEN low interval
  bit oe_in_interval;  // p0_oe high at any time of it
  bit cut_by_reset;  // a core reset fell into it: the fetch was cut
  longint unsigned psen_fall_cycle;
  real psen_fall_ns;
  real psen_rise_ns;
  bit release_pending;
  logic [7:0] driven_data;
  logic [15:0] driven_address;
  int worst_latency[int];
  real worst_latency_ns[int];
  int served_count[int];
  longint unsigned load_cycle;  // cycle L of the latest address load
  int min_distance[int];  // per host rate: the smallest d of a fetch with a request
  int short_distances[int];  // per host rate: fetches with a request and d < 4 (Bad input)

  // Counters the tests read.
  longint unsigned fetches_served;  // host samples equal to the model's code byte
  longint unsigned fetches_not_served;  // window fetches with EN = 0, P0 left alone
  longint unsigned fetches_outside;  // fetches outside the window, P0 left alone
  longint unsigned fetches_uncertain;
  longint unsigned fetches_cut;  // cut by a core reset
  longint unsigned fetches_unknown;  // served from a word not written since power-on
  longint unsigned drives_seen;  // every fetch drive start
  longint unsigned releases_checked;
  real worst_release_ns;  // PSEN rise to p0_oe low, over every served fetch
  logic [15:0] last_served_address;
  longint unsigned last_served_cycle;

  // ------------------------------------------------------------------------------------------
  // The reference model's emulator, present in the configurations that build it
  // ------------------------------------------------------------------------------------------
  function automatic bit model_fetch_enabled();
`ifdef TB_PMEM_HOOKS
    return tb_top.u_model.u_pmem.fetch_enabled();
`else
    return 1'b0;
`endif
  endfunction

  function automatic logic [7:0] model_code_byte(input logic [15:0] address);
`ifdef TB_PMEM_HOOKS
    return tb_top.u_model.u_pmem.code_byte(address);
`else
    return 8'hXX;
`endif
  endfunction

  // The model holds a byte as known once it has been written since power-on.
  function automatic bit model_code_known(input logic [15:0] address);
`ifdef TB_PMEM_HOOKS
    return tb_top.u_model.u_pmem.code_known(address);
`else
    return 1'b0;
`endif
  endfunction

  function automatic bit model_in_window(input logic [15:0] address);
`ifdef TB_PMEM_HOOKS
    return tb_top.u_model.u_pmem.in_window(address);
`else
    return 1'b0;
`endif
  endfunction

  // The window from the configuration (Program-memory emulator, Configuration); the model's
  // own answer must agree.
  function automatic bit in_window(input logic [15:0] address);
    bit window_hit;
    window_hit = int'(address[15:12]) >= PMEM_BASE && int'(address[15:12]) < PMEM_END;
    if (window_hit != model_in_window(address)) begin
      tb_top.fail($sformatf(
                  "window of %04h: the configuration says %0b, the model %0b",
                  address,
                  window_hit,
                  model_in_window(
                      address
                  )
                  ));
    end
    return window_hit;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reference of the fetch path's qualification, from the bus front end's rules
  // ------------------------------------------------------------------------------------------
  function automatic void reset_reference();
    for (int stage = 0; stage < SYNC_STAGES; stage++) begin
      sync_line[stage] = '{
          ale: 1'b0,
          psen_n: 1'b1,
          rd_n: 1'b1,
          wr_n: 1'b1,
          address_lo: 8'hFF,
          address_hi: 8'hFF
      };
    end
    ale_filter = '{qualified: 1'b0, run_value: 1'b0, run_length: MIN_STROBE};
    psen_filter = '{qualified: 1'b1, run_value: 1'b1, run_length: MIN_STROBE};
    rd_filter = '{qualified: 1'b1, run_value: 1'b1, run_length: MIN_STROBE};
    wr_filter = '{qualified: 1'b1, run_value: 1'b1, run_length: MIN_STROBE};
    run_start_address = 16'hFFFF;
    load_pending = 1'b0;
    request = 1'b0;
    uncertain = 1'b0;
    fetch_state = F_IDLE;
    drive_allowed = 1'b0;
    drive_allowed_prev = 1'b0;
  endfunction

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
    trace = $test$plusargs("FETCH_TRACE");
    load_address = 16'hFFFF;
    load_cycle = 0;
    levels_high_at_load = 1'b0;
    en_at_load = 1'b0;
    psen_low = 1'b0;
    oe_seen = 1'b0;
    oe_in_interval = 1'b0;
    psen_fall_cycle = 0;
    psen_fall_ns = 0.0;
    psen_rise_ns = 0.0;
    release_pending = 1'b0;
    driven_data = 8'hFF;
    driven_address = 16'hFFFF;
    fetches_served = 0;
    fetches_not_served = 0;
    fetches_outside = 0;
    fetches_uncertain = 0;
    fetches_cut = 0;
    fetches_unknown = 0;
    cut_by_reset = 1'b0;
    drives_seen = 0;
    releases_checked = 0;
    worst_release_ns = 0.0;
    last_served_address = 16'hFFFF;
    last_served_cycle = 0;
    reset_reference();
  end

  task automatic enable();
    enabled = 1'b1;
  endtask

  // d = P - L of a fetch with a request, per host rate.
  function automatic void note_distance(input int distance);
    int khz;
    khz = tb_top.u_xtal.khz;
    if (!min_distance.exists(khz) || distance < min_distance[khz]) min_distance[khz] = distance;
    if (!short_distances.exists(khz)) short_distances[khz] = 0;
    if (distance < DISTANCE_NEEDED) short_distances[khz]++;
  endfunction

  // The filter at edge k takes the pin sample of edge k - sync_stages, as in the bus monitor.
  // In cycle order: core reset, an address load, then the leaving conditions, then the steps.
  always @(posedge clk or negedge core_rst_n) begin : reference
    bus_sample_t sample;
    bit ale_changed;
    bit psen_changed;
    bit rd_changed;
    bit wr_changed;
    if (!core_rst_n) begin
      reset_reference();
      if (psen_low) cut_by_reset = 1'b1;
    end else begin
      sample = sync_line[SYNC_STAGES-1];
      for (int stage = SYNC_STAGES - 1; stage > 0; stage--) begin
        sync_line[stage] = sync_line[stage-1];
      end
      sync_line[0] = '{
          ale: ale,
          psen_n: psen_n,
          rd_n: rd_n,
          wr_n: wr_n,
          address_lo: p0_bus,
          address_hi: p2_a
      };
      if (sample.ale != ale_filter.run_value) begin
        run_start_address = {sample.address_hi, sample.address_lo};
      end
      ale_changed = filter_step(ale_filter, sample.ale);
      psen_changed = filter_step(psen_filter, sample.psen_n);
      rd_changed = filter_step(rd_filter, sample.rd_n);
      wr_changed = filter_step(wr_filter, sample.wr_n);
      drive_allowed_prev = drive_allowed;
      if (ale_changed && !ale_filter.qualified) begin
        load_address = run_start_address;
        load_cycle = tb_top.clk_cycles;
        load_pending = 1'b1;
        levels_high_at_load = psen_filter.qualified && rd_filter.qualified && wr_filter.qualified;
        request = 1'b0;
        uncertain = 1'b0;
        fetch_state = F_LOADED;
      end else if (!rd_filter.qualified || !wr_filter.qualified) begin
        fetch_state = F_IDLE;
      end else if (psen_changed && psen_filter.qualified) begin
        fetch_state = F_IDLE;
      end else if (fetch_state == F_LOADED && !psen_filter.qualified) begin
        fetch_state = F_ACTIVE;
        if (enabled && request && !uncertain) note_distance(int'(tb_top.clk_cycles - load_cycle));
      end
      drive_allowed = fetch_state == F_ACTIVE && (request || uncertain);
    end
  end

  // The request needs EN in the load cycle: the model is read after the cycle's rising edge.
  always @(negedge clk) begin
    if (load_pending) begin
      load_pending = 1'b0;
      en_at_load = model_fetch_enabled();
      request = PMEM_BUILT && levels_high_at_load && en_at_load && in_window(load_address);
      if (trace) begin
        $display("FETCH_TRACE %0t cycle %0d: address load %04h, request %0b (EN %0b, levels %0b)",
                 $time, tb_top.clk_cycles, load_address, request, en_at_load, levels_high_at_load);
      end
    end else if (fetch_state != F_IDLE && model_fetch_enabled() != en_at_load) begin
      // EN = 0 ends a fetch in progress; EN = 1 acts from the next load. Near the change
      // either outcome is the specification's.
      uncertain = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Drive rule
  // ------------------------------------------------------------------------------------------
  // A drive with PSEN low is a fetch drive; the bus monitor judges the others.
  function automatic void check_drive(input string when);
    if (!enabled || !p0_oe || psen_n) return;
    if (!PMEM_BUILT) begin
      tb_top.fail($sformatf("P0 driven during PSEN low without the emulator (%s)", when));
    end else if (!rd_n || !wr_n) begin
      tb_top.fail($sformatf("P0 driven with PSEN low and RD %0b WR %0b (%s)", rd_n, wr_n, when));
    end else if (!(drive_allowed || drive_allowed_prev)) begin
      tb_top.fail(
          $sformatf(
          "P0 driven under PSEN outside a served fetch, load address %04h (%s)", load_address, when
          ));
    end
  endfunction

  initial begin : pin_change_checks
    forever begin
      @(p0_oe or psen_n or rd_n or wr_n or ale);
      #(SETTLE_NS);
      check_drive("pin change");
    end
  end

  // ------------------------------------------------------------------------------------------
  // Latency, data and release, at the pins
  // ------------------------------------------------------------------------------------------
  // The pin copy never changes within 5 ps of a rising clk_i edge (tb_top's edge guard), so
  // the cycle count read here is the fall's own cycle.
  always @(negedge psen_n) begin
    psen_low = 1'b1;
    oe_seen = 1'b0;
    oe_in_interval = p0_oe;
    cut_by_reset = !core_rst_n;
    psen_fall_cycle = tb_top.clk_cycles;
    psen_fall_ns = $realtime;
    if (trace) $display("FETCH_TRACE %0t cycle %0d: PSEN falls", $time, tb_top.clk_cycles);
  end

  always @(posedge psen_n) begin
    psen_rise_ns = $realtime;
    if (trace) $display("FETCH_TRACE %0t cycle %0d: PSEN rises", $time, tb_top.clk_cycles);
    release_pending = psen_low && oe_seen;
    #(SETTLE_NS);
    psen_low = 1'b0;
    if (enabled && release_pending) begin
      releases_checked++;
      if (p0_oe && rd_n) begin
        tb_top.fail(
            $sformatf(
            "P0 still driven %.3f ns after PSEN rose (fetch at %04h)", SETTLE_NS, driven_address));
      end
    end
    release_pending = 1'b0;
  end

  // The release itself, timed from the PSEN rise that ended a served fetch.
  always @(negedge p0_oe) begin
    if (enabled && release_pending && $realtime - psen_rise_ns > worst_release_ns) begin
      worst_release_ns = $realtime - psen_rise_ns;
    end
  end

  always @(posedge p0_oe) begin
    int khz;
    int latency;
    real latency_ns;
    logic [7:0] code;
    #(SETTLE_NS);
    if (psen_low) oe_in_interval = 1'b1;
    if (enabled && psen_low && !oe_seen && rd_n && wr_n) begin
      oe_seen = 1'b1;
      drives_seen++;
      if (trace) begin
        $display("FETCH_TRACE %0t cycle %0d: drive %02h, state %s request %0b", $time,
                 tb_top.clk_cycles, p0_ad, fetch_state.name(), request);
      end
      latency = int'(tb_top.clk_cycles - psen_fall_cycle);
      latency_ns = $realtime - SETTLE_NS - psen_fall_ns;
      driven_data = p0_ad;
      driven_address = load_address;
      khz = tb_top.u_xtal.khz;
      if (!worst_latency.exists(khz)) begin
        worst_latency[khz] = 0;
        worst_latency_ns[khz] = 0.0;
        served_count[khz] = 0;
      end
      served_count[khz]++;
      if (latency > worst_latency[khz]) worst_latency[khz] = latency;
      if (latency_ns > worst_latency_ns[khz]) worst_latency_ns[khz] = latency_ns;
      if (latency > LATENCY_BOUND || latency_ns > LATENCY_BOUND_NS) begin
        tb_top.fail($sformatf(
                    "fetch latency %0d clk_i cycles (%.2f ns), over the specified %0d (target %0d), address %04h",
                    latency,
                    latency_ns,
                    LATENCY_BUDGET,
                    LATENCY_LIMIT,
                    load_address
                    ));
      end
      code = model_code_byte(load_address);
      if (model_code_known(load_address) && p0_ad !== code && !uncertain) begin
        tb_top.fail($sformatf(
                    "fetch at %04h: DUT drove %02h, model code byte %02h", load_address, p0_ad, code
                    ));
      end
    end
  end

  always @(p0_ad) begin
    #(SETTLE_NS);
    if (enabled && p0_oe && psen_low && oe_seen && rd_n && p0_ad != driven_data) begin
      tb_top.fail($sformatf(
                  "fetch at %04h: P0 changed from %02h to %02h while driven",
                  driven_address,
                  driven_data,
                  p0_ad
                  ));
    end
  end

  // In every cycle: the drive rule, and a served fetch driven in time.
  always @(negedge clk) begin
    check_drive("clk_i cycle");
    if (p0_oe && psen_low) oe_in_interval = 1'b1;
    if (enabled && psen_low && !psen_n && rd_n && wr_n && !oe_seen && !p0_oe &&
        fetch_state == F_ACTIVE &&
        request && !uncertain && tb_top.clk_cycles - psen_fall_cycle > longint'(LATENCY_BOUND)) begin
      tb_top.fail(
          $sformatf(
          "served fetch at %04h not driven %0d cycles after PSEN fell", load_address, LATENCY_BOUND
          ));
    end
  end

  // The host's sample at tPLIV (from the host BFM): a served fetch must show the model's
  // code byte; any other fetch must leave P0 to the bench's memory or the pull-ups.
  function automatic void host_sample(input logic [15:0] address, input logic [7:0] data);
    logic [7:0] code;
    if (!enabled) return;
    if (fetch_state != F_IDLE && load_address != address) begin
      tb_top.fail($sformatf(
                  "fetch at %04h: the monitor's reference loaded %04h", address, load_address));
      return;
    end
    if (cut_by_reset) begin
      fetches_cut++;
    end else if (uncertain) begin
      fetches_uncertain++;
    end else if (fetch_state == F_ACTIVE && request) begin
      code = model_code_byte(address);
      if (!model_code_known(address)) begin
        fetches_unknown++;
      end else if (data !== code) begin
        tb_top.fail(
            $sformatf(
            "fetch at %04h: host sampled %02h at tPLIV, model code byte %02h", address, data, code
            ));
      end else begin
        fetches_served++;
        last_served_address = address;
        last_served_cycle   = tb_top.clk_cycles;
      end
    end else begin
      if (oe_in_interval || p0_oe) begin
        tb_top.fail($sformatf("fetch at %04h not served, but P0 driven by the DUT", address));
      end
      if (PMEM_BUILT && in_window(address)) fetches_not_served++;
      else fetches_outside++;
    end
  endfunction

  // Worst latency per host rate seen in this run.
  function automatic void report();
    foreach (worst_latency[khz]) begin
      $display(
          "FETCH_LATENCY config=%s osc_khz=%0d worst_cycles=%0d worst_ns=%.1f limit_cycles=%0d",
          tb_top.TB_CFG_NAME, khz, worst_latency[khz], worst_latency_ns[khz], LATENCY_LIMIT);
      $display("INFO fetches driven at %0d kHz: %0d (specified worst case %0d cycles)", khz,
               served_count[khz], LATENCY_BUDGET);
    end
    foreach (min_distance[khz]) begin
      $display(
          "INFO fetch ALE-to-PSEN distance at %0d kHz: d at least %0d cycles, needed %0d; %0d fetches with d < %0d",
          khz, min_distance[khz], DISTANCE_NEEDED, short_distances[khz], DISTANCE_NEEDED);
    end
    $display(
        "INFO fetches: served %0d, from unwritten words %0d, not served in the window %0d, outside %0d, uncertain %0d, cut by a core reset %0d; P0 releases at PSEN rise checked %0d, worst %.3f ns",
        fetches_served, fetches_unknown, fetches_not_served, fetches_outside, fetches_uncertain,
        fetches_cut, releases_checked, worst_release_ns);
  endfunction

endmodule
