// tb_pmem: unit bench of the program-memory emulator. Four brio_pmem instances with different
// windows take one stimulus (SFR request and fetch bus), each over its brio_sram_1p_model banks
// and compared in every cycle with a ref_pmem of its configuration (registers, fetch response,
// the SRAM access on the macro pins a cycle after the arbiter presents it); directed tests
// check the Program-memory emulator chapter's figures on the pins, cycle by cycle.
module tb_pmem;
  import brio_pkg::*;

  localparam int NUM_DUTS = 4;
  localparam int MAX_BANKS = int'(PMEM_BANKS_MAX);
  localparam int BANK_WORDS = int'(PMEM_BANK_WORDS);
  // Windows: 0000h-0FFFh, 1000h-2FFFh, 0000h-3FFFh and E000h-FFFFh (the pointer wraps there).
  localparam logic [3:0] DUT_BASE[NUM_DUTS] = '{4'h0, 4'h1, 4'h0, 4'hE};
  localparam int DUT_BANKS[NUM_DUTS] = '{1, 2, 4, 2};
  localparam realtime CLK_HALF_PERIOD = 5.208;  // ns: clk_i at 96 MHz
  localparam realtime DRIVE_DELAY = 1.0;  // ns after a rising edge: inputs change like flops
  localparam realtime SWEEP_DELAY = 0.3;  // after the drive: the compare sweep starts
  localparam realtime SWEEP_STEP = 0.2;  // ns from an offset change to its answer
  localparam int NUM_SWEEP = 15;
  localparam logic [7:0] SWEEP_OFFSETS[NUM_SWEEP] = '{
      8'h80,
      8'h81,
      8'h82,
      8'h83,
      8'h84,
      8'h85,
      8'h86,
      8'h87,
      8'h88,
      8'h89,
      8'h8A,
      8'h8F,
      8'h7F,
      8'h90,
      8'hF8
  };
  localparam int HISTORY = 256;  // cycles of observations kept for the directed checks
  localparam logic [7:0] IDLE_OFFSET = 8'h5A;
  localparam int TEST_CYCLES_PER_WORD = 15;
  localparam logic [7:0] BYTE_UNUSED = READ_UNUSED;

  // ------------------------------------------------------------------------------------------
  // Clock, resets, stimulus
  // ------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic por_n = 1'b1;  // the unit's power-on reset (rst_ni)
  logic core_n = 1'b1;  // the unit's core reset (core_rst_ni)
  brio_sfr_req_t cyc_req;  // the request of the cycle now running
  brio_fetch_bus_t fetch_bus;
  brio_sfr_rsp_t dut_rsp[NUM_DUTS];
  brio_fetch_rsp_t dut_fetch[NUM_DUTS];

  always #(CLK_HALF_PERIOD) clk = ~clk;

  string test_name = "";
  int unsigned seed = 1;
  longint cycle = 0;  // the cycle now running: rising edges so far
  longint watchdog_cycles = 2_000_000;
  bit failed = 1'b0;
  bit compare_on = 1'b0;
  longint falling_cycle = 0;  // the cycle whose falling edge came last
  longint checks = 0;
  // BUSY and FAIL as each DUT showed them: first and last cycle of BUSY, first cycle of FAIL.
  longint busy_first[NUM_DUTS];
  longint busy_last[NUM_DUTS];
  longint fail_first[NUM_DUTS];
  longint access_checks = 0;
  longint fetch_checks = 0;
  longint drive_cycles = 0;  // cycles with a DUT's fetch drive flop set

  always @(negedge clk) falling_cycle = cycle;

  function automatic void fail(input string reason);
    if (!failed) $display("FAIL %s: %s (seed %0d, cycle %0d)", test_name, reason, seed, cycle);
    failed = 1'b1;
    $error("%s", reason);
  endfunction

  function automatic void expect_byte(input logic [7:0] got, input logic [7:0] want,
                                      input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: %02h, expected %02h", what, got, want));
  endfunction

  function automatic void expect_bit(input bit got, input bit want, input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: %0b, expected %0b", what, got, want));
  endfunction

  function automatic bit dut_in_window(input int dut, input logic [15:0] address);
    int window;
    window = int'(address[15:12]);
    return window >= int'(DUT_BASE[dut]) && window < int'(DUT_BASE[dut]) + DUT_BANKS[dut];
  endfunction

  function automatic int dut_word(input int dut, input logic [15:0] address);
    return (int'(address[15:12]) - int'(DUT_BASE[dut])) * BANK_WORDS + int'(address[11:0]);
  endfunction

  function automatic int dut_words(input int dut);
    return DUT_BANKS[dut] * BANK_WORDS;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bus plan: qualified strobe levels, address loads, commits and offsets per cycle. The driver
  // applies a cycle's plan DRIVE_DELAY after its rising edge.
  // ------------------------------------------------------------------------------------------
  bit ale_plan[longint];
  bit psen_plan[longint];
  bit rd_plan[longint];
  bit wr_plan[longint];
  logic [15:0] address_plan[longint];  // the word an ALE fall in that cycle loads
  logic [15:0] write_plan[longint];  // {offset, data} committed in that cycle
  logic [7:0] offset_plan[longint];  // the latched offset from that cycle on

  bit ale_level = 1'b0;
  bit psen_level = 1'b1;
  bit rd_level = 1'b1;
  bit wr_level = 1'b1;
  logic [15:0] next_address = 16'h0000;
  logic [7:0] bus_offset = IDLE_OFFSET;
  bit read_live = 1'b0;  // a read accepted with WR and PSEN high, still valid
  bit read_rose = 1'b0;  // the qualified RD rose in the previous cycle, the read valid

  task automatic plan_write(input longint at, input logic [7:0] offset, input logic [7:0] data);
    if (at <= cycle) fail($sformatf("write planned for past cycle %0d", at));
    if (write_plan.exists(at)) fail($sformatf("two writes planned in cycle %0d", at));
    write_plan[at] = {offset, data};
  endtask

  // An ALE pulse whose qualified fall (address load, cycle L) is in cycle `load`.
  task automatic plan_ale(input longint load, input logic [15:0] address,
                          input int high_cycles = 3);
    ale_plan[load-longint'(high_cycles)] = 1'b1;
    ale_plan[load] = 1'b0;
    address_plan[load] = address;
  endtask

  // PSEN qualified low from `fall` to `rise` - 1; `rise` is the qualified rise (cycle R).
  task automatic plan_psen(input longint fall, input longint rise);
    psen_plan[fall] = 1'b0;
    psen_plan[rise] = 1'b1;
  endtask

  task automatic plan_rd(input longint fall, input longint rise);
    rd_plan[fall] = 1'b0;
    rd_plan[rise] = 1'b1;
  endtask

  task automatic plan_wr(input longint fall, input longint rise);
    wr_plan[fall] = 1'b0;
    wr_plan[rise] = 1'b1;
  endtask

  always @(posedge clk) begin : driver
    brio_sfr_req_t req;
    brio_fetch_bus_t bus;
    bit ale_before;
    bit psen_before;
    bit rd_before;
    cycle++;
    if (cycle > watchdog_cycles) begin
      fail($sformatf("watchdog: %0d cycles", cycle));
      $finish;
    end
    #(DRIVE_DELAY);
    ale_before  = ale_level;
    psen_before = psen_level;
    rd_before   = rd_level;
    if (ale_plan.exists(cycle)) ale_level = ale_plan[cycle];
    if (psen_plan.exists(cycle)) psen_level = psen_plan[cycle];
    if (rd_plan.exists(cycle)) rd_level = rd_plan[cycle];
    if (wr_plan.exists(cycle)) wr_level = wr_plan[cycle];
    if (address_plan.exists(cycle)) next_address = address_plan[cycle];
    if (offset_plan.exists(cycle)) bus_offset = offset_plan[cycle];
    ale_plan.delete(cycle);
    psen_plan.delete(cycle);
    rd_plan.delete(cycle);
    wr_plan.delete(cycle);
    address_plan.delete(cycle);
    offset_plan.delete(cycle);
    bus = '0;
    bus.ale_q = ale_level;
    bus.addr_load = ale_before && !ale_level;
    bus.load_addr = next_address;
    bus.psen_n_q = psen_level;
    bus.psen_rise = !psen_before && psen_level;
    bus.rd_n_q = rd_level;
    bus.wr_n_q = wr_level;
    req = '0;
    req.offset = bus_offset;
    // Read done: the cycle after the qualified RD rise of a read that stayed valid.
    req.read_done = read_rose;
    read_rose = 1'b0;
    if (rd_before && !rd_level) read_live = wr_level && psen_level;
    else if (!wr_level || !psen_level) read_live = 1'b0;
    if (!rd_before && rd_level) begin
      read_rose = read_live;
      read_live = 1'b0;
    end
    if (write_plan.exists(cycle)) begin
      req.write = 1'b1;
      req.offset = write_plan[cycle][15:8];
      req.write_data = write_plan[cycle][7:0];
      write_plan.delete(cycle);
    end
    // The address latch loads at the end of L: the offset follows from L + 1.
    if (bus.addr_load) offset_plan[cycle+1] = next_address[7:0];
    cyc_req   = req;
    fetch_bus = bus;
  end

  // Returns 0.5 ns into cycle `target`, before its inputs are driven.
  task automatic wait_cycle(input longint target);
    while (cycle < target) begin
      @(posedge clk);
      #(0.5);
    end
  endtask

  task automatic wait_cycles(input int count);
    wait_cycle(cycle + longint'(count));
  endtask

  // ------------------------------------------------------------------------------------------
  // SRAM probes: one per bank of every DUT, bound into brio_sram_1p_model. A probe learns its
  // DUT from its instance path and its bank from the order of its DUT's paths.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        men;
    logic        wen;
    logic        ren;
    logic [11:0] addr;
    logic [7:0]  din;
  } pins_t;

  bind brio_sram_1p_model tb_sram_probe u_probe (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_DIN (A_DIN)
  );

  string probe_name[$];
  int probe_dut[$];
  int probe_bank[$];
  pins_t probe_pins[NUM_DUTS][MAX_BANKS];
  bit probes_resolved = 1'b0;
  event fault_request;
  int fault_probe;
  int fault_word;
  int fault_bit;
  logic fault_value;
  bit fault_clear;

  function automatic int register_probe(input string name);
    probe_name.push_back(name);
    probe_dut.push_back(-1);
    probe_bank.push_back(-1);
    return probe_name.size() - 1;
  endfunction

  function automatic void probe_sample(input int id, input logic men, input logic wen,
                                       input logic ren, input logic [11:0] addr,
                                       input logic [7:0] din);
    if (!probes_resolved || probe_dut[id] < 0) return;
    probe_pins[probe_dut[id]][probe_bank[id]] = '{
        men: men,
        wen: wen,
        ren: ren,
        addr: addr,
        din: din
    };
  endfunction

  // Paths read tb_pmem.g_dut[<dut>]....; banks are numbered in the order of their paths.
  task automatic resolve_probes();
    int count[NUM_DUTS];
    foreach (count[dut]) count[dut] = 0;
    foreach (probe_name[id]) begin
      int at;
      at = -1;
      for (int index = 0; index + 6 < probe_name[id].len(); index++) begin
        if (probe_name[id].substr(index, index + 5) == "g_dut[") begin
          at = index + 6;
          break;
        end
      end
      if (at < 0) begin
        fail($sformatf("probe %s outside a DUT", probe_name[id]));
        continue;
      end
      probe_dut[id] = probe_name[id].getc(at) - "0";
    end
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      string names[$];
      foreach (probe_name[id]) if (probe_dut[id] == dut) names.push_back(probe_name[id]);
      names.sort();
      foreach (probe_name[id]) begin
        if (probe_dut[id] != dut) continue;
        foreach (names[rank]) if (names[rank] == probe_name[id]) probe_bank[id] = rank;
        count[dut]++;
      end
      if (count[dut] != DUT_BANKS[dut]) begin
        fail($sformatf("DUT %0d has %0d SRAM models, expected %0d", dut, count[dut], DUT_BANKS[dut]
             ));
      end
    end
    probes_resolved = 1'b1;
  endtask

  function automatic int probe_of(input int dut, input int bank);
    foreach (probe_dut[id]) if (probe_dut[id] == dut && probe_bank[id] == bank) return id;
    return -1;
  endfunction

  // Pin watch across a reset between clk_i edges: every probe reports each change of its pins;
  // while the watch is armed, a change of A_ADDR or A_DIN or a rise of A_MEN, A_WEN or A_REN
  // fails, with the phase the test names (before the next edge, or while rst_ni holds).
  pins_t live_pins[int];  // per probe: the pins as they are now
  pins_t watch_base[int];  // per probe: the pins just before rst_ni fell
  bit watch_armed = 1'b0;
  string watch_phase = "";
  realtime watch_reset_time = 0.0;
  realtime last_rise_time = 0.0;  // the latest rising clk_i edge

  always @(posedge clk) last_rise_time = $realtime;

  function automatic string probe_label(input int id);
    if (!probes_resolved || probe_dut[id] < 0) return $sformatf("probe %0d", id);
    return $sformatf("DUT %0d bank %0d", probe_dut[id], probe_bank[id]);
  endfunction

  function automatic void watch_check(input int id, input pins_t old_pins, input pins_t new_pins,
                                      input string when);
    string moved;
    moved = "";
    if (new_pins.addr !== old_pins.addr) begin
      moved = {moved, $sformatf(" A_ADDR %03h -> %03h", old_pins.addr, new_pins.addr)};
    end
    if (new_pins.din !== old_pins.din)
      moved = {moved, $sformatf(" A_DIN %02h -> %02h", old_pins.din, new_pins.din)};
    if (old_pins.men !== 1'b1 && new_pins.men === 1'b1) moved = {moved, " A_MEN rises"};
    if (old_pins.wen !== 1'b1 && new_pins.wen === 1'b1) moved = {moved, " A_WEN rises"};
    if (old_pins.ren !== 1'b1 && new_pins.ren === 1'b1) moved = {moved, " A_REN rises"};
    checks++;
    if (moved != "") begin
      fail($sformatf(
           "%s:%s at %.3f ns, %.3f ns after rst_ni fell, %s (%s)",
           probe_label(
               id
           ),
           moved,
           $realtime,
           $realtime - watch_reset_time,
           when,
           watch_phase
           ));
    end
  endfunction

  function automatic void probe_change(input int id, input logic men, input logic wen,
                                       input logic ren, input logic [11:0] addr,
                                       input logic [7:0] din);
    pins_t new_pins;
    new_pins = '{men: men, wen: wen, ren: ren, addr: addr, din: din};
    if (watch_armed && live_pins.exists(id))
      watch_check(id, live_pins[id], new_pins, "as it changed");
    live_pins[id] = new_pins;
  endfunction

  // Arms the watch with the pins as they are now.
  function automatic void watch_arm(input string phase);
    foreach (live_pins[id]) watch_base[id] = live_pins[id];
    watch_phase = phase;
    watch_armed = 1'b1;
  endfunction

  // Disarms it, checking every probe's pins against those at arming once more.
  function automatic void watch_disarm();
    watch_armed = 1'b0;
    foreach (live_pins[id]) watch_check(id, watch_base[id], live_pins[id], "at the window's end");
  endfunction

  // Waits to `margin` ns before the rising clk_i edge that ends the cycle now running.
  task automatic wait_before_next_edge(input realtime margin);
    realtime next_edge;
    next_edge = last_rise_time + 2.0 * CLK_HALF_PERIOD;
    if (next_edge - margin > $realtime) #(next_edge - margin - $realtime);
  endtask

  // ------------------------------------------------------------------------------------------
  // Observations of every cycle, per DUT, for the directed checks
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [15:0] word;
    logic [7:0]  data;
  } access_obs_t;

  longint obs_cycle[NUM_DUTS][HISTORY];
  logic [7:0] obs_reg[NUM_DUTS][HISTORY][NUM_SWEEP];
  brio_fetch_rsp_t obs_fetch[NUM_DUTS][HISTORY];
  // The access presented in that cycle, as the macro pins showed it in the next.
  access_obs_t obs_access[NUM_DUTS][HISTORY];
  longint obs_access_cycle[NUM_DUTS][HISTORY];

  function automatic int sweep_index(input logic [7:0] offset);
    foreach (SWEEP_OFFSETS[index]) if (SWEEP_OFFSETS[index] == offset) return index;
    return -1;
  endfunction

  // The DUT's answer at a swept offset in cycle `at` (within the last HISTORY cycles).
  function automatic logic [7:0] reg_at(input int dut, input longint at, input logic [7:0] offset);
    int slot;
    slot = int'(at % HISTORY);
    if (obs_cycle[dut][slot] != at) begin
      fail($sformatf("no observation of DUT %0d in cycle %0d", dut, at));
      return 8'hXX;
    end
    return obs_reg[dut][slot][sweep_index(offset)];
  endfunction

  function automatic brio_fetch_rsp_t fetch_at(input int dut, input longint at);
    int slot;
    slot = int'(at % HISTORY);
    if (obs_cycle[dut][slot] != at) fail($sformatf("no fetch observation in cycle %0d", at));
    return obs_fetch[dut][slot];
  endfunction

  function automatic access_obs_t access_at(input int dut, input longint at);
    int slot;
    slot = int'(at % HISTORY);
    if (obs_access_cycle[dut][slot] != at) begin
      fail($sformatf("no access observation of DUT %0d in cycle %0d", dut, at));
      return '0;
    end
    return obs_access[dut][slot];
  endfunction

  // ------------------------------------------------------------------------------------------
  // DUTs and their models
  // ------------------------------------------------------------------------------------------
  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_dut
    localparam brio_cfg_t CFG = '{
        page: 8'hFF,
        port_en: 8'h0F,
        has_t01: 1'b1,
        has_t2: 1'b1,
        has_uart: 1'b1,
        sync_stages: 2,
        min_strobe: 2,
        rstsup: RSTSUP_CFG_DEFAULT,
        portx: PORTX_CFG_DEFAULT,
        pmem: '{base: DUT_BASE[dut], banks: DUT_BANKS[dut]}
    };
    brio_sfr_req_t req;

    brio_pmem #(
        .CFG(CFG)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (por_n),
        .core_rst_ni(core_n),
        .sfr_req_i  (req),
        .sfr_rsp_o  (dut_rsp[dut]),
        .fetch_bus_i(fetch_bus),
        .fetch_rsp_o(dut_fetch[dut])
    );

    ref_pmem #(.CFG(CFG)) u_model ();

    initial req = '0;

    // The model takes the cycle that ends at this edge. The DUT's macro pins in that cycle (at
    // the falling edge) must be the model's access register before it: the access presented in
    // the cycle before. They are kept as that cycle's observation, the access it presented.
    always @(posedge clk) begin : step
      access_obs_t observed;
      int slot;
      int presenting;
      access_obs_t model_pins;
      model_pins.valid = u_model.pin_access.valid;
      model_pins.write = u_model.pin_access.write;
      model_pins.word  = 16'(u_model.pin_access.word);
      model_pins.data  = u_model.pin_access.data;
      u_model.step(por_n, core_n, cyc_req, fetch_bus);
      observed   = '0;
      presenting = 0;
      for (int bank = 0; bank < DUT_BANKS[dut]; bank++) begin
        pins_t pins;
        pins = probe_pins[dut][bank];
        if (pins.men) begin
          presenting++;
          observed.valid = 1'b1;
          observed.write = pins.wen;
          observed.word  = 16'(bank * BANK_WORDS + int'(pins.addr));
          observed.data  = pins.din;
          if (pins.wen == pins.ren)
            fail($sformatf("DUT %0d bank %0d: WEN = REN with MEN", dut, bank));
        end
      end
      slot = int'((falling_cycle - 1) % HISTORY);
      obs_access[dut][slot] = observed;
      obs_access_cycle[dut][slot] = falling_cycle - 1;
      if (compare_on && por_n) begin
        access_checks++;
        if (presenting > 1)
          fail($sformatf("DUT %0d: %0d banks accessed in one cycle", dut, presenting));
        if (observed.valid != model_pins.valid ||
            (observed.valid && (observed.write != model_pins.write ||
             observed.word != model_pins.word ||
             (observed.write && observed.data != model_pins.data)))) begin
          fail($sformatf(
               "DUT %0d cycle %0d: SRAM pins valid %0b write %0b word %04h data %02h, model (presented in cycle %0d) %0b %0b %04h %02h",
               dut,
               falling_cycle,
               observed.valid,
               observed.write,
               observed.word,
               observed.data,
               falling_cycle - 1,
               model_pins.valid,
               model_pins.write,
               model_pins.word,
               model_pins.data
               ));
        end
      end
    end

    // The compare sweep: every swept offset, then the fetch response, against the model.
    always @(posedge clk) begin : sweep
      int slot;
      logic [7:0] want;
      bit known;
      bit want_hit;
      #(DRIVE_DELAY + 0.05);
      req = cyc_req;
      #(SWEEP_DELAY);
      slot = int'(cycle % HISTORY);
      obs_cycle[dut][slot] = cycle;
      foreach (SWEEP_OFFSETS[index]) begin
        req.offset = SWEEP_OFFSETS[index];
        #(SWEEP_STEP);
        obs_reg[dut][slot][index] = dut_rsp[dut].read_data;
        want_hit = u_model.read_full(SWEEP_OFFSETS[index], want, known) &&
            SWEEP_OFFSETS[index] < OFS_IDBLK;
        if (!want_hit) want = 8'h00;
        if (compare_on && por_n) begin
          checks++;
          if (dut_rsp[dut].hit !== want_hit || (known && dut_rsp[dut].read_data !== want)) begin
            fail($sformatf(
                 "DUT %0d cycle %0d offset %02h: hit %b data %02h, model %b %02h%s",
                 dut,
                 cycle,
                 SWEEP_OFFSETS[index],
                 dut_rsp[dut].hit,
                 dut_rsp[dut].read_data,
                 want_hit,
                 want,
                 known ? "" : " (undefined byte)"
                 ));
          end
        end
      end
      req = cyc_req;
      if (compare_on && por_n) begin
        logic [7:0] status;
        status = obs_reg[dut][slot][sweep_index(OFS_PMTSTAT)];
        if (status[PMTSTAT_BUSY] && busy_first[dut] < 0) busy_first[dut] = cycle;
        if (status[PMTSTAT_BUSY]) busy_last[dut] = cycle;
        if (status[PMTSTAT_FAIL] && fail_first[dut] < 0) fail_first[dut] = cycle;
      end
      obs_fetch[dut][slot] = dut_fetch[dut];
      if (compare_on && por_n) begin
        fetch_checks++;
        if (dut_fetch[dut].drive) drive_cycles++;
        if (dut_fetch[dut].drive !== u_model.fetch_drive() ||
            dut_fetch[dut].select !== u_model.fetch_select() ||
            (u_model.fetch_select() && u_model.fetch_data_known &&
             dut_fetch[dut].data !== u_model.fetch_data)) begin
          fail($sformatf(
               "DUT %0d cycle %0d: fetch drive %b select %b data %02h, model %b %b %02h (state %s)",
               dut,
               cycle,
               dut_fetch[dut].drive,
               dut_fetch[dut].select,
               dut_fetch[dut].data,
               u_model.fetch_drive(),
               u_model.fetch_select(),
               u_model.fetch_data,
               u_model.fetch_state.name()
               ));
        end
      end
    end

    // Model calls from the tests, one DUT at a time.
    always @(negedge por_n) u_model.por_reset();
    always @(negedge core_n) u_model.core_reset();
  end

  // Model access with a run-time DUT index.
  task automatic declare_fault(input int dut, input int word, input int bit_index,
                               input logic value);
    case (dut)
      0: g_dut[0].u_model.declare_stuck_at(word, bit_index, value);
      1: g_dut[1].u_model.declare_stuck_at(word, bit_index, value);
      2: g_dut[2].u_model.declare_stuck_at(word, bit_index, value);
      default: g_dut[3].u_model.declare_stuck_at(word, bit_index, value);
    endcase
    fault_probe = probe_of(dut, word / BANK_WORDS);
    fault_word  = word % BANK_WORDS;
    fault_bit   = bit_index;
    fault_value = value;
    fault_clear = 1'b0;
    ->fault_request;
    #(0.01);
  endtask

  task automatic clear_all_faults();
    g_dut[0].u_model.clear_faults();
    g_dut[1].u_model.clear_faults();
    g_dut[2].u_model.clear_faults();
    g_dut[3].u_model.clear_faults();
    foreach (probe_name[id]) begin
      fault_probe = id;
      fault_clear = 1'b1;
      ->fault_request;
      #(0.01);
    end
  endtask

  // The model's event counts over every DUT: fetch requests, prefetches, prefetches dropped,
  // host writes presented, served reads, refused starts, tests ended.
  function automatic void model_counts(output longint counts[7]);
    counts = '{
        g_dut[0].u_model.fetch_requests
        +
        g_dut[1].u_model.fetch_requests
        +
        g_dut[2].u_model.fetch_requests
        +
        g_dut[3].u_model.fetch_requests,
        g_dut[0].u_model.prefetches
        +
        g_dut[1].u_model.prefetches
        +
        g_dut[2].u_model.prefetches
        +
        g_dut[3].u_model.prefetches,
        g_dut[0].u_model.prefetches_dropped
        +
        g_dut[1].u_model.prefetches_dropped
        +
        g_dut[2].u_model.prefetches_dropped
        +
        g_dut[3].u_model.prefetches_dropped,
        g_dut[0].u_model.host_writes
        +
        g_dut[1].u_model.host_writes
        +
        g_dut[2].u_model.host_writes
        +
        g_dut[3].u_model.host_writes,
        g_dut[0].u_model.served_reads
        +
        g_dut[1].u_model.served_reads
        +
        g_dut[2].u_model.served_reads
        +
        g_dut[3].u_model.served_reads,
        g_dut[0].u_model.tests_refused
        +
        g_dut[1].u_model.tests_refused
        +
        g_dut[2].u_model.tests_refused
        +
        g_dut[3].u_model.tests_refused,
        g_dut[0].u_model.tests_ended
        +
        g_dut[1].u_model.tests_ended
        +
        g_dut[2].u_model.tests_ended
        +
        g_dut[3].u_model.tests_ended
    };
  endfunction

  function automatic longint model_errors();
    return g_dut[0].u_model.model_errors + g_dut[1].u_model.model_errors +
        g_dut[2].u_model.model_errors + g_dut[3].u_model.model_errors;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------
  // Both resets released DRIVE_DELAY + 2 ns after the given number of edges: the cycle of the
  // release is the unit's cycle 0 (the first edge out of reset ends it).
  task automatic release_resets(input int edges, output longint cycle_zero);
    repeat (edges) @(posedge clk);
    #(DRIVE_DELAY + 2.0);
    por_n = 1'b1;
    core_n = 1'b1;
    cycle_zero = cycle;
  endtask

  // The power-on reset, held for three edges.
  task automatic power_on(output longint cycle_zero);
    release_resets(3, cycle_zero);
  endtask

  task automatic core_reset_pulse(input int cycles);
    @(negedge clk);
    core_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY + 2.0);
    core_n = 1'b1;
  endtask

  // ------------------------------------------------------------------------------------------
  // Host-side operations at the unit's interface
  // ------------------------------------------------------------------------------------------
  // A write committed in cycle `at`; returns in the cycle after it.
  task automatic write_at(input longint at, input logic [7:0] offset, input logic [7:0] data);
    plan_write(at, offset, data);
    wait_cycle(at + 1);
  endtask

  // A write a few cycles from now, then a gap of a MOVX cycle's length.
  task automatic write_reg(input logic [7:0] offset, input logic [7:0] data, output longint at);
    at = cycle + 2;
    write_at(at, offset, data);
    wait_cycles(12);
  endtask

  task automatic write_only(input logic [7:0] offset, input logic [7:0] data);
    longint at;
    write_reg(offset, data, at);
  endtask

  task automatic set_pointer(input logic [15:0] address);
    write_only(OFS_PMPTRH, address[15:8]);
    write_only(OFS_PMPTRL, address[7:0]);
  endtask

  // A MOVX read at the unit: the offset latched, RD accepted in cycle `accept` (with WR and
  // PSEN high) and held low for `low` cycles; read done follows the rise. Returns the answers
  // of every DUT in the acceptance cycle, and the read-done cycle.
  task automatic read_reg(input logic [7:0] offset, output logic [7:0] data[NUM_DUTS],
                          output longint done_cycle, input int low = 4);
    longint accept;
    accept = cycle + 3;
    offset_plan[accept-2] = offset;
    plan_rd(accept, accept + longint'(low));
    done_cycle = accept + longint'(low) + 1;
    wait_cycle(accept);
    #(DRIVE_DELAY + SWEEP_DELAY + SWEEP_STEP * NUM_SWEEP + 0.3);
    foreach (data[dut]) data[dut] = dut_rsp[dut].read_data;
    wait_cycle(done_cycle + 12);
  endtask

  // ------------------------------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------------------------------
  // Expected pointer of every DUT, tracked by the directed tests from the chapter's rules.
  logic [15:0] pointer_expected[NUM_DUTS];

  function automatic void clear_busy_record();
    foreach (busy_first[dut]) begin
      busy_first[dut] = -1;
      busy_last[dut]  = -1;
      fail_first[dut] = -1;
    end
  endfunction

  function automatic void expect_access(input int dut, input longint at, input bit valid,
                                        input bit write, input int word, input logic [7:0] data,
                                        input string what);
    access_obs_t observed;
    observed = access_at(dut, at);
    access_checks++;
    if (observed.valid !== valid || (valid && (observed.write !== write ||
        int'(observed.word) != word || (write && observed.data !== data)))) begin
      fail($sformatf(
           "DUT %0d cycle %0d, %s: access valid %0b write %0b word %04h data %02h, expected %0b %0b %04h %02h",
           dut,
           at,
           what,
           observed.valid,
           observed.write,
           observed.word,
           observed.data,
           valid,
           write,
           word,
           data
           ));
    end
  endfunction

  function automatic void expect_no_access(input int dut, input longint at, input string what);
    expect_access(dut, at, 1'b0, 1'b0, 0, 8'h00, what);
  endfunction

  function automatic void expect_pointer(input int dut, input longint at, input logic [15:0] value,
                                         input string what);
    expect_byte(reg_at(dut, at, OFS_PMPTRL), value[7:0], $sformatf("DUT %0d PMPTRL %s", dut, what));
    expect_byte(reg_at(dut, at, OFS_PMPTRH), value[15:8], $sformatf("DUT %0d PMPTRH %s", dut, what
                ));
  endfunction

  // Pointer write: both bytes, the low byte committing in cycle t. Pointer from t + 1, prefetch
  // presented in t + 1 (EN = 0, on the pins in t + 2), PMDATA from t + 5.
  task automatic pointer_write_checked(input logic [15:0] address, output longint commit);
    write_only(OFS_PMPTRH, address[15:8]);
    commit = cycle + 2;
    write_at(commit, OFS_PMPTRL, address[7:0]);
    wait_cycle(commit + 6);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_pointer(dut, commit + 1, address, "from the cycle after the pointer write");
      if (dut_in_window(dut, address)) begin
        expect_access(dut, commit + 1, 1'b1, 1'b0, dut_word(dut, address), 8'h00,
                      "prefetch after a pointer write");
        expect_no_access(dut, commit + 2, "the idle cycle after the prefetch");
      end else begin
        expect_no_access(dut, commit + 1, "pointer outside the window");
        expect_byte(reg_at(dut, commit + 5, OFS_PMDATA), BYTE_UNUSED, $sformatf(
                    "DUT %0d PMDATA with the pointer outside the window", dut));
      end
      pointer_expected[dut] = address;
    end
    wait_cycles(6);
  endtask

  // Data-port write committing in t: served where the pointer is in the window (WP = 0):
  // SRAM write at the old pointer in t + 1, pointer + 1 from t + 1, prefetch in t + 2.
  task automatic data_write_checked(input logic [7:0] data, input bit protect);
    longint commit;
    commit = cycle + 2;
    write_at(commit, OFS_PMDATA, data);
    wait_cycle(commit + 8);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      logic [15:0] old_pointer;
      old_pointer = pointer_expected[dut];
      if (dut_in_window(dut, old_pointer) && !protect) begin
        expect_access(dut, commit + 1, 1'b1, 1'b1, dut_word(dut, old_pointer), data,
                      "data-port write at the old pointer");
        pointer_expected[dut] = old_pointer + 16'd1;
        if (dut_in_window(dut, pointer_expected[dut])) begin
          expect_access(dut, commit + 2, 1'b1, 1'b0, dut_word(dut, pointer_expected[dut]), 8'h00,
                        "prefetch after a data-port write");
        end
      end else begin
        expect_no_access(
            dut, commit + 1,
            protect ? "data-port write with WP = 1" : "data-port write outside the window");
      end
      expect_pointer(dut, commit, old_pointer, "in the commit cycle");
      expect_pointer(dut, commit + 1, pointer_expected[dut], "after a data-port write");
    end
    wait_cycles(6);
  endtask

  // Data-port read with read done in D: the byte at the pointer (FFh outside the window);
  // served: pointer + 1 from D + 1, prefetch in D + 1, the next byte from D + 5.
  task automatic data_read_checked(input logic [7:0] want[NUM_DUTS], input bit want_known,
                                   input logic [7:0] next_byte, input bit next_known);
    logic [7:0] data[NUM_DUTS];
    longint done_cycle;
    read_reg(OFS_PMDATA, data, done_cycle);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      logic [15:0] old_pointer;
      old_pointer = pointer_expected[dut];
      if (dut_in_window(dut, old_pointer)) begin
        if (want_known) expect_byte(data[dut], want[dut], $sformatf("DUT %0d PMDATA read", dut));
        pointer_expected[dut] = old_pointer + 16'd1;
        expect_pointer(dut, done_cycle, old_pointer, "in the read-done cycle");
        if (dut_in_window(dut, pointer_expected[dut])) begin
          expect_access(dut, done_cycle + 1, 1'b1, 1'b0, dut_word(dut, pointer_expected[dut]),
                        8'h00, "prefetch after read done");
          if (next_known) begin
            if (want_known) begin
              expect_byte(reg_at(dut, done_cycle + 4, OFS_PMDATA), want[dut], $sformatf(
                          "DUT %0d PMDATA 4 cycles after read done: still the byte read", dut));
            end
            expect_byte(reg_at(dut, done_cycle + 5, OFS_PMDATA), next_byte, $sformatf(
                        "DUT %0d PMDATA 5 cycles after read done", dut));
          end
        end
      end else begin
        expect_byte(data[dut], BYTE_UNUSED, $sformatf(
                    "DUT %0d PMDATA read with the pointer outside the window", dut));
        expect_no_access(dut, done_cycle + 1, "no prefetch after a read not served");
      end
      expect_pointer(dut, done_cycle + 1, pointer_expected[dut], "after read done");
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_reset: reset values, the reset-pending prefetch, core and power-on reset in operation
  // ------------------------------------------------------------------------------------------
  // pmem_reset_cycle0: reset values from the first cycle out of reset (cycle 0); no access on
  // the pins in cycles 0 and 1, the reset-pending prefetch presented in cycle 1 and on the pins
  // in cycle 2, and PMDATA at 00h in cycles 0 to 4.
  task automatic t_reset_cycle0(input longint cycle_zero);
    wait_cycle(cycle_zero + 6);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      brio_fetch_rsp_t response;
      for (int index = 0; index < NUM_SWEEP; index++) begin
        if (SWEEP_OFFSETS[index] == OFS_PMDATA) continue;
        expect_byte(reg_at(dut, cycle_zero, SWEEP_OFFSETS[index]), 8'h00, $sformatf(
                    "DUT %0d offset %02h after power-on", dut, SWEEP_OFFSETS[index]));
      end
      for (longint at_cycle = cycle_zero; at_cycle < cycle_zero + 5; at_cycle++) begin
        expect_byte(reg_at(dut, at_cycle, OFS_PMDATA), dut_in_window(dut, 16'h0000
                    ) ? 8'h00 : BYTE_UNUSED, $sformatf(
                    "DUT %0d PMDATA in cycle %0d after power-on", dut, at_cycle - cycle_zero));
      end
      expect_no_access(dut, cycle_zero - 1, "no access on the pins in cycle 0");
      expect_no_access(dut, cycle_zero, "no access presented in cycle 0");
      if (dut_in_window(dut, 16'h0000)) begin
        expect_access(dut, cycle_zero + 1, 1'b1, 1'b0, 0, 8'h00,
                      "reset-pending prefetch presented in cycle 1, on the pins in cycle 2");
        expect_no_access(dut, cycle_zero + 2, "idle cycle after the reset-pending prefetch");
      end else begin
        expect_no_access(dut, cycle_zero + 1, "reset-pending prefetch outside the window");
      end
      response = fetch_at(dut, cycle_zero);
      expect_bit(response.drive, 1'b0, "fetch drive after power-on");
      expect_bit(response.select, 1'b0, "fetch select after power-on");
      expect_byte(response.data, 8'hFF, "fetch data register after power-on");
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_reset: reset values; core and power-on reset in operation; the SRAM kept
  // ------------------------------------------------------------------------------------------
  task automatic t_reset(input longint cycle_zero);
    logic [7:0] data[NUM_DUTS];
    logic [7:0] image[4];
    longint done_cycle;
    longint at;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int index = 0; index < NUM_SWEEP; index++) begin
        if (SWEEP_OFFSETS[index] == OFS_PMDATA) continue;
        expect_byte(reg_at(dut, cycle - 1, SWEEP_OFFSETS[index]), 8'h00, $sformatf(
                    "DUT %0d offset %02h after power-on", dut, SWEEP_OFFSETS[index]));
      end
      expect_byte(fetch_at(dut, cycle - 1).data, 8'hFF, "fetch data register after power-on");
    end
    // Load four bytes at 0010h (in the windows of DUTs 0 and 2).
    foreach (image[index]) image[index] = 8'($urandom);
    pointer_write_checked(16'h0010, at);
    foreach (image[index]) data_write_checked(image[index], 1'b0);
    write_reg(OFS_PMCTL, 8'h03, at);
    core_reset_pulse(3);
    wait_cycles(4);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, cycle - 1, OFS_PMCTL), 8'h03, "PMCTL after a core reset");
      expect_pointer(dut, cycle - 1, pointer_expected[dut], "after a core reset");
    end
    // Power-on reset in operation: registers at reset, the SRAM kept.
    @(negedge clk);
    por_n  = 1'b0;
    core_n = 1'b0;
    #(0.5);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_bit(dut_fetch[dut].drive, 1'b0, "fetch drive in power-on reset");
      expect_bit(dut_fetch[dut].select, 1'b0, "fetch select in power-on reset");
    end
    release_resets(2, cycle_zero);
    wait_cycle(cycle_zero + 8);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, cycle_zero, OFS_PMCTL), 8'h00, "PMCTL after a power-on reset");
      expect_pointer(dut, cycle_zero, 16'h0000, "after a power-on reset");
      pointer_expected[dut] = 16'h0000;
    end
    pointer_write_checked(16'h0010, at);
    for (int index = 0; index < 4; index++) begin
      logic [7:0] want[NUM_DUTS];
      foreach (want[dut]) want[dut] = image[index];
      data_read_checked(want, 1'b1, (index < 3) ? image[index+1] : 8'h00, index < 3);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_loader: pointer, data port, post-increment and its carry, write-protect, the pointer
  // outside the window, the loader timing table
  // ------------------------------------------------------------------------------------------
  task automatic t_loader();
    localparam int NUM_ADDRESSES = 5;
    localparam int LOAD_BYTES = 5;
    logic [15:0] addresses[NUM_ADDRESSES];
    longint at;
    // In the windows of DUTs 0 and 2; 1 and 2 across a carry; 3 across its bank boundary; 3
    // across the wrap to 0000h; none.
    addresses = '{16'h0ABC, 16'h1FFE, 16'hEFFD, 16'hFFFE, 16'h5000};
    foreach (addresses[address_index]) begin
      logic [ 7:0] image [LOAD_BYTES];
      logic [15:0] start;
      start = addresses[address_index];
      foreach (image[index]) image[index] = 8'($urandom);
      pointer_write_checked(start, at);
      foreach (image[index]) data_write_checked(image[index], 1'b0);
      // Write-protect: the write is ignored, reads go on.
      write_only(OFS_PMCTL, 8'h02);
      data_write_checked(8'h5A, 1'b1);
      write_only(OFS_PMCTL, 8'h00);
      // Back to the start: PMDATA from t + 5 is the first byte where the start is in a window.
      pointer_write_checked(start, at);
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        if (!dut_in_window(dut, start)) continue;
        expect_byte(reg_at(dut, at + 5, OFS_PMDATA), image[0], $sformatf(
                    "DUT %0d PMDATA 5 cycles after the pointer write", dut));
      end
      for (int index = 0; index < LOAD_BYTES; index++) begin
        logic [7:0] want[NUM_DUTS];
        foreach (want[dut]) want[dut] = image[index];
        data_read_checked(want, 1'b1, (index + 1 < LOAD_BYTES) ? image[index+1] : 8'h00,
                          index + 1 < LOAD_BYTES);
      end
      // A served write at the start again: PMDATA holds the old byte to t + 5 and reads the
      // byte at the new pointer from t + 6.
      pointer_write_checked(start, at);
      at = cycle + 2;
      plan_write(at, OFS_PMDATA, image[0]);
      wait_cycle(at + 8);
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        if (!dut_in_window(dut, start)) continue;
        pointer_expected[dut] = start + 16'd1;
        if (!dut_in_window(dut, start + 16'd1)) continue;
        expect_byte(reg_at(dut, at + 5, OFS_PMDATA), image[0], $sformatf(
                    "DUT %0d PMDATA 5 cycles after a data-port write", dut));
        expect_byte(reg_at(dut, at + 6, OFS_PMDATA), image[1], $sformatf(
                    "DUT %0d PMDATA 6 cycles after a data-port write", dut));
      end
      wait_cycles(4);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_fetch: the fetch path's timing for d = 1 .. 13 and its leaving conditions: the read
  // presented in L and on the pins in L + 1, the byte captured at the end of L + 3 (WAIT3),
  // READY and select from L + 4, the drive from P + 1 for d >= 4 and from L + 5 below
  // ------------------------------------------------------------------------------------------
  localparam int NUM_FETCH_ADDRESSES = 3;
  localparam logic [15:0] FETCH_ADDRESSES[NUM_FETCH_ADDRESSES] = '{16'h0123, 16'h1456, 16'hE789};
  logic [7:0] fetch_image[NUM_FETCH_ADDRESSES];

  task automatic load_fetch_image();
    longint at;
    foreach (FETCH_ADDRESSES[index]) begin
      fetch_image[index] = 8'($urandom);
      pointer_write_checked(FETCH_ADDRESSES[index], at);
      data_write_checked(fetch_image[index], 1'b0);
    end
  endtask

  // One fetch: address load in L, PSEN qualified low from L + d (d = distance), its rise in
  // R = L + d + low.
  // Checks the chapter's cycles on every DUT whose window holds the address, with EN = 1.
  task automatic fetch_checked(input int address_index, input int distance, input int low);
    longint load;
    longint rise;
    longint drive_from;
    logic [15:0] address;
    address = FETCH_ADDRESSES[address_index];
    load = cycle + 6;
    rise = load + longint'(distance + low);
    plan_ale(load, address);
    plan_psen(load + longint'(distance), rise);
    ale_plan[rise+2] = 1'b1;
    wait_cycle(rise + 8);
    drive_from = (distance >= 4) ? load + longint'(distance) + 1 : load + 5;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      bit served;
      served = dut_in_window(dut, address);
      if (served) begin
        expect_access(dut, load, 1'b1, 1'b0, dut_word(dut, address), 8'h00, "fetch read in L");
        expect_no_access(dut, load + 1, "the idle cycle after the fetch read");
      end else begin
        expect_no_access(dut, load, "fetch outside the window");
      end
      for (longint at = load; at <= rise + 2; at++) begin
        brio_fetch_rsp_t response;
        bit want_select;
        bit want_drive;
        response = fetch_at(dut, at);
        want_select = served && at >= load + 4 && at <= rise;
        want_drive = served && at >= drive_from && at <= rise;
        expect_bit(response.select, want_select, $sformatf(
                   "DUT %0d fetch select at L + %0d (d = %0d)", dut, at - load, distance));
        expect_bit(response.drive, want_drive, $sformatf(
                   "DUT %0d fetch drive at L + %0d (d = %0d)", dut, at - load, distance));
        if (want_select) begin
          expect_byte(response.data, fetch_image[address_index], $sformatf(
                      "DUT %0d fetch data at L + %0d", dut, at - load));
        end
      end
    end
    wait_cycles(4);
  endtask

  // A fetch of address index 0 (DUTs 0 and 2) that stops driving at `cut` through some
  // leaving condition the caller plans; drive 0 from cut + 1.
  task automatic fetch_cut(input string what, input longint load, input longint cut);
    wait_cycle(cut + 8);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!dut_in_window(dut, FETCH_ADDRESSES[0])) continue;
      expect_bit(fetch_at(dut, cut).drive, 1'b1, $sformatf("DUT %0d drive before %s", dut, what));
      expect_bit(fetch_at(dut, cut + 1).drive, 1'b0, $sformatf("DUT %0d drive after %s", dut, what
                 ));
      expect_bit(fetch_at(dut, cut + 1).select, 1'b0, $sformatf("DUT %0d select after %s", dut, what
                 ));
    end
    wait_cycles(8);
  endtask

  task automatic t_fetch();
    int depths[7];
    longint load;
    longint at;
    depths = '{4, 5, 6, 13, 1, 2, 3};
    load_fetch_image();
    // EN = 0: no request, no drive.
    fetch_checked_disabled();
    write_only(OFS_PMCTL, 8'h01);
    foreach (FETCH_ADDRESSES[address_index]) begin
      foreach (depths[depth_index]) fetch_checked(address_index, depths[depth_index], 20);
    end
    // Outside every window.
    load = cycle + 6;
    plan_ale(load, 16'h8000);
    plan_psen(load + 5, load + 25);
    ale_plan[load+27] = 1'b1;
    wait_cycle(load + 30);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_no_access(dut, load, "fetch outside the window");
      for (at = load; at < load + 28; at++) begin
        expect_bit(fetch_at(dut, at).select, 1'b0, "select for a fetch outside the window");
      end
    end
    // PSEN already low at the address load: not served.
    load = cycle + 6;
    plan_psen(load - 2, load + 20);
    plan_ale(load, FETCH_ADDRESSES[0]);
    ale_plan[load+22] = 1'b1;
    wait_cycle(load + 26);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_no_access(dut, load, "PSEN already low at the address load");
      for (at = load; at < load + 22; at++) begin
        expect_bit(fetch_at(dut, at).select, 1'b0, "select with PSEN low at the address load");
      end
    end
    // RD low during the drive: IDLE at the end of the first cycle with RD low.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_psen(load + 5, load + 25);
    plan_rd(load + 10, load + 14);
    ale_plan[load+27] = 1'b1;
    fetch_cut("RD low", load, load + 10);
    // WR low during the drive.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_psen(load + 5, load + 25);
    plan_wr(load + 12, load + 15);
    ale_plan[load+27] = 1'b1;
    fetch_cut("WR low", load, load + 12);
    // EN = 0 committing in W: EN reads 0 from W + 1, which ends the fetch.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_psen(load + 5, load + 25);
    plan_write(load + 9, OFS_PMCTL, 8'h00);
    ale_plan[load+27] = 1'b1;
    fetch_cut("EN written 0", load, load + 10);
    write_only(OFS_PMCTL, 8'h01);
    // A new address load during the drive ends it; PSEN is low there, so it makes no request.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_psen(load + 5, load + 22);
    plan_ale(load + 16, FETCH_ADDRESSES[0], 2);
    ale_plan[load+24] = 1'b1;
    fetch_cut("a new address load", load, load + 16);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_no_access(dut, load + 16, "an address load with PSEN low");
    end
    // A new address load while the byte waits (READY) starts the next fetch at once.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_ale(load + 6, FETCH_ADDRESSES[0], 2);
    plan_psen(load + 11, load + 20);
    ale_plan[load+22] = 1'b1;
    wait_cycle(load + 26);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!dut_in_window(dut, FETCH_ADDRESSES[0])) continue;
      expect_access(dut, load + 6, 1'b1, 1'b0, dut_word(dut, FETCH_ADDRESSES[0]), 8'h00,
                    "the next fetch's read in its L");
      expect_bit(fetch_at(dut, load + 6).select, 1'b1, "select in READY before the new load");
      expect_bit(fetch_at(dut, load + 7).select, 1'b0, "select in WAIT1 of the next fetch");
      expect_bit(fetch_at(dut, load + 9).select, 1'b0, "select in WAIT3 of the next fetch");
      expect_bit(fetch_at(dut, load + 10).select, 1'b1, "select in READY of the next fetch");
      expect_bit(fetch_at(dut, load + 11).drive, 1'b0, "drive in the next fetch's P");
      expect_bit(fetch_at(dut, load + 12).drive, 1'b1, "drive after the next fetch's P");
    end
    wait_cycles(4);
    // Two PSEN pulses after one ALE: the second is not served.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_psen(load + 5, load + 12);
    plan_psen(load + 15, load + 22);
    ale_plan[load+24] = 1'b1;
    wait_cycle(load + 28);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!dut_in_window(dut, FETCH_ADDRESSES[0])) continue;
      expect_bit(fetch_at(dut, load + 12).drive, 1'b1, "drive in the first PSEN pulse");
      for (at = load + 13; at < load + 24; at++) begin
        expect_bit(fetch_at(dut, at).drive, 1'b0, "drive in a second PSEN pulse");
        expect_bit(fetch_at(dut, at).select, 1'b0, "select after the first PSEN pulse");
      end
    end
    // A core reset (host RST) in the drive: drive and select off at once, the data register
    // at FFh; the registers keep EN.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_psen(load + 5, load + 30);
    ale_plan[load+32] = 1'b1;
    wait_cycle(load + 10);
    @(negedge clk);
    core_n = 1'b0;
    #(0.5);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_bit(dut_fetch[dut].drive, 1'b0, $sformatf("DUT %0d drive at a core reset", dut));
      expect_bit(dut_fetch[dut].select, 1'b0, $sformatf("DUT %0d select at a core reset", dut));
      expect_byte(dut_fetch[dut].data, 8'hFF, $sformatf("DUT %0d fetch data at a core reset", dut));
    end
    repeat (2) @(posedge clk);
    #(DRIVE_DELAY + 2.0);
    core_n = 1'b1;
    wait_cycle(load + 36);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_bit(reg_at(dut, cycle - 1, OFS_PMCTL) == 8'h01, 1'b1, "EN after a core reset");
      for (at = load + 12; at < load + 34; at++) begin
        expect_bit(fetch_at(dut, at).drive, 1'b0, "drive after a core reset in the fetch");
      end
    end
    // A MOVX data address in the window: the fetch read happens, RD (not PSEN) follows.
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_rd(load + 5, load + 9);
    ale_plan[load+12] = 1'b1;
    wait_cycle(load + 16);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!dut_in_window(dut, FETCH_ADDRESSES[0])) continue;
      expect_access(dut, load, 1'b1, 1'b0, dut_word(dut, FETCH_ADDRESSES[0]), 8'h00,
                    "fetch read for a MOVX address in the window");
      for (at = load + 5; at < load + 14; at++) begin
        expect_bit(fetch_at(dut, at).drive, 1'b0, "drive during a MOVX read");
      end
    end
    wait_cycles(8);
  endtask

  task automatic fetch_checked_disabled();
    longint load;
    load = cycle + 6;
    plan_ale(load, FETCH_ADDRESSES[0]);
    plan_psen(load + 5, load + 25);
    ale_plan[load+27] = 1'b1;
    wait_cycle(load + 30);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_no_access(dut, load, "fetch with EN = 0");
      for (longint at = load; at < load + 28; at++) begin
        expect_bit(fetch_at(dut, at).select, 1'b0, "select with EN = 0");
        expect_bit(fetch_at(dut, at).drive, 1'b0, "drive with EN = 0");
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_arbiter: a fetch never waits; host writes within 3 cycles; prefetch rules
  // ------------------------------------------------------------------------------------------
  task automatic t_arbiter();
    localparam logic [15:0] LOAD_ADDRESS = 16'h0200;  // DUTs 0 and 2
    localparam logic [15:0] OUTSIDE = 16'h8000;
    longint write_cycle;
    longint load;
    longint at;
    int word;
    load_fetch_image();
    pointer_write_checked(LOAD_ADDRESS, at);
    write_only(OFS_PMCTL, 8'h01);
    // Write in W, fetch in W + 1: the fetch's read in W + 1, its idle cycle, the write in W + 3.
    write_cycle = cycle + 8;
    plan_write(write_cycle, OFS_PMDATA, 8'hC3);
    plan_ale(write_cycle + 1, FETCH_ADDRESSES[0]);
    plan_psen(write_cycle + 6, write_cycle + 16);
    ale_plan[write_cycle+18] = 1'b1;
    wait_cycle(write_cycle + 22);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!dut_in_window(dut, LOAD_ADDRESS)) continue;
      word = dut_word(dut, FETCH_ADDRESSES[0]);
      expect_access(dut, write_cycle + 1, 1'b1, 1'b0, word, 8'h00, "fetch read in W + 1");
      expect_no_access(dut, write_cycle + 2, "idle cycle of the fetch read");
      expect_access(dut, write_cycle + 3, 1'b1, 1'b1, dut_word(dut, pointer_expected[dut]), 8'hC3,
                    "host write in W + 3 behind a fetch read");
      pointer_expected[dut]++;
    end
    // Write and fetch in the same cycle W: the fetch in W, its idle cycle, the write in W + 2.
    write_cycle = cycle + 8;
    plan_write(write_cycle, OFS_PMDATA, 8'h3C);
    plan_ale(write_cycle, FETCH_ADDRESSES[0]);
    plan_psen(write_cycle + 5, write_cycle + 15);
    ale_plan[write_cycle+17] = 1'b1;
    wait_cycle(write_cycle + 22);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!dut_in_window(dut, LOAD_ADDRESS)) continue;
      word = dut_word(dut, FETCH_ADDRESSES[0]);
      expect_access(dut, write_cycle, 1'b1, 1'b0, word, 8'h00, "fetch read in W");
      expect_no_access(dut, write_cycle + 1, "idle cycle of the fetch read");
      expect_access(dut, write_cycle + 2, 1'b1, 1'b1, dut_word(dut, pointer_expected[dut]), 8'h3C,
                    "host write in W + 2 behind a fetch read in W");
      pointer_expected[dut]++;
    end
    // EN = 1: a prefetch waits while ALE's qualified level is high, and goes in L when L
    // makes no fetch request.
    ale_plan[cycle+2] = 1'b1;
    at = cycle + 6;
    plan_write(at, OFS_PMPTRL, LOAD_ADDRESS[7:0]);
    plan_ale(at + 7, OUTSIDE, 9);
    wait_cycle(at + 12);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      pointer_expected[dut] = LOAD_ADDRESS;
      if (!dut_in_window(dut, LOAD_ADDRESS)) continue;
      for (longint wait_at = at + 1; wait_at < at + 7; wait_at++) begin
        expect_no_access(dut, wait_at, "prefetch with EN = 1 while ALE is high");
      end
      expect_access(dut, at + 7, 1'b1, 1'b0, dut_word(dut, LOAD_ADDRESS), 8'h00,
                    "prefetch in the address load cycle, EN = 1");
    end
    // EN = 1, ALE falling on a window address: the fetch in L, its idle cycle, the prefetch.
    ale_plan[cycle+2] = 1'b1;
    at = cycle + 6;
    plan_write(at, OFS_PMPTRL, LOAD_ADDRESS[7:0] + 8'd1);
    plan_ale(at + 7, FETCH_ADDRESSES[0], 9);
    ale_plan[at+12] = 1'b1;
    wait_cycle(at + 16);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      pointer_expected[dut] = LOAD_ADDRESS + 16'd1;
      if (!dut_in_window(dut, LOAD_ADDRESS)) continue;
      expect_no_access(dut, at + 6, "prefetch with EN = 1 while ALE is high");
      expect_access(dut, at + 7, 1'b1, 1'b0, dut_word(dut, FETCH_ADDRESSES[0]), 8'h00,
                    "fetch read in L ahead of the prefetch");
      expect_no_access(dut, at + 8, "idle cycle of the fetch read");
      expect_access(dut, at + 9, 1'b1, 1'b0, dut_word(dut, pointer_expected[dut]), 8'h00,
                    "prefetch after the fetch's idle cycle");
    end
    // EN = 0: the prefetch goes in t + 1 whatever ALE does.
    write_only(OFS_PMCTL, 8'h00);
    ale_plan[cycle+2] = 1'b1;
    at = cycle + 6;
    plan_write(at, OFS_PMPTRL, LOAD_ADDRESS[7:0] + 8'd2);
    plan_ale(at + 7, OUTSIDE, 9);
    wait_cycle(at + 12);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      pointer_expected[dut] = LOAD_ADDRESS + 16'd2;
      if (!dut_in_window(dut, LOAD_ADDRESS)) continue;
      expect_access(dut, at + 1, 1'b1, 1'b0, dut_word(dut, pointer_expected[dut]), 8'h00,
                    "prefetch in t + 1 with EN = 0 and ALE high");
    end
    // EN = 0 with an EN = 1 write committing in t + 1: EN does not stay 0, so the prefetch
    // waits for ALE's qualified level low.
    ale_plan[cycle+2] = 1'b1;
    at = cycle + 6;
    plan_write(at, OFS_PMPTRL, LOAD_ADDRESS[7:0] + 8'd3);
    plan_write(at + 1, OFS_PMCTL, 8'h01);
    plan_ale(at + 8, OUTSIDE, 10);
    wait_cycle(at + 12);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      pointer_expected[dut] = LOAD_ADDRESS + 16'd3;
      if (!dut_in_window(dut, LOAD_ADDRESS)) continue;
      for (longint wait_at = at + 1; wait_at < at + 8; wait_at++) begin
        expect_no_access(dut, wait_at, "prefetch while an EN = 1 write commits, ALE high");
      end
      expect_access(dut, at + 8, 1'b1, 1'b0, dut_word(dut, pointer_expected[dut]), 8'h00,
                    "prefetch once ALE's qualified level is low");
    end
    // A data-port write committing in the prefetch's cycle: its idle cycle, then the write.
    write_only(OFS_PMCTL, 8'h00);
    at = cycle + 6;
    plan_write(at, OFS_PMPTRL, LOAD_ADDRESS[7:0]);
    plan_write(at + 1, OFS_PMDATA, 8'h99);
    wait_cycle(at + 8);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      pointer_expected[dut] = LOAD_ADDRESS + 16'd1;
      if (!dut_in_window(dut, LOAD_ADDRESS)) continue;
      expect_access(dut, at + 1, 1'b1, 1'b0, dut_word(dut, LOAD_ADDRESS), 8'h00,
                    "prefetch in t + 1");
      expect_no_access(dut, at + 2, "idle cycle of the prefetch");
      expect_access(dut, at + 3, 1'b1, 1'b1, dut_word(dut, LOAD_ADDRESS), 8'h99,
                    "host write in W + 2 behind the prefetch");
      expect_access(dut, at + 4, 1'b1, 1'b0, dut_word(dut, pointer_expected[dut]), 8'h00,
                    "prefetch after the write");
    end
    wait_cycles(8);
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_selftest: March C- over every bank, stuck-at faults, BUSY for 15N + 2 cycles
  // ------------------------------------------------------------------------------------------
  localparam int FAULT_WORD_0 = 12'h123;
  localparam int FAULT_WORD_1 = BANK_WORDS + 12'h0A5;
  localparam int FAULT_WORD_2 = 3 * BANK_WORDS + 12'hFFF;
  localparam int FAULT_WORD_2B = 2 * BANK_WORDS + 5;

  // First failure expected from the schedule: the element, the word, the byte read and the
  // cycle of the read (from S).
  typedef struct {
    bit fails;
    int element;
    int word;
    logic [7:0] data;
    longint read_step;
  } failure_t;

  task automatic t_selftest();
    failure_t expected[NUM_DUTS];
    longint start;
    longint end_cycle[NUM_DUTS];
    longint at;
    int words;
    // DUT 0: bit 3 stuck at 1 fails M1's r0; DUT 1: bit 6 stuck at 0 in bank 1 fails M2's r1;
    // DUT 2: bit 7 stuck at 1 in the last word fails M1 before bit 0 stuck at 0 fails M2; DUT 3
    // has no fault.
    declare_fault(0, FAULT_WORD_0, 3, 1'b1);
    declare_fault(1, FAULT_WORD_1, 6, 1'b0);
    declare_fault(2, FAULT_WORD_2, 7, 1'b1);
    declare_fault(2, FAULT_WORD_2B, 0, 1'b0);
    expected[0] = '{1'b1, 1, FAULT_WORD_0, 8'h08, longint'(dut_words(0) + 1 + 3 * FAULT_WORD_0)};
    expected[1] = '{
        1'b1,
        2,
        FAULT_WORD_1,
        8'hBF,
        longint'(4 * dut_words(1) + 1 + 3 * FAULT_WORD_1)
    };
    expected[2] = '{1'b1, 1, FAULT_WORD_2, 8'h80, longint'(dut_words(2) + 1 + 3 * FAULT_WORD_2)};
    expected[3] = '{1'b0, 0, 0, 8'h00, 0};
    pointer_write_checked(16'h0040, at);
    clear_busy_record();
    // A pointer write just before the start: its prefetch would go in S, which an accepted
    // start keeps free; it waits for the end.
    start = cycle + 4;
    plan_write(start - 1, OFS_PMPTRL, 8'h41);
    write_at(start, OFS_PMTCTL, 8'h01);
    wait_cycle(start + 6);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_no_access(dut, start, "no prefetch in the start's commit cycle");
      expect_byte(reg_at(dut, start, OFS_PMTSTAT), 8'h00, "PMTSTAT in the start's commit cycle");
      expect_byte(reg_at(dut, start + 1, OFS_PMTSTAT), 8'h01, "PMTSTAT from S + 1");
      expect_access(dut, start + 1, 1'b1, 1'b1, 0, 8'h00, "M0 writes word 0 in S + 1");
      expect_access(dut, start + 2, 1'b1, 1'b1, 1, 8'h00, "M0 writes word 1 in S + 2");
      expect_byte(reg_at(dut, start + 2, OFS_PMDATA), BYTE_UNUSED, "PMDATA while BUSY");
    end
    // While BUSY: EN = 1 is ignored, WP takes the write; a start is refused; the pointer
    // takes a write and its prefetch waits.
    write_reg(OFS_PMCTL, 8'h03, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at + 1, OFS_PMCTL), 8'h02, "PMCTL after EN = 1 written while BUSY");
    end
    write_reg(OFS_PMTCTL, 8'h01, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at + 1, OFS_PMTSTAT), 8'h09, "PMTSTAT after a start while BUSY");
    end
    write_only(OFS_PMCTL, 8'h00);
    write_reg(OFS_PMPTRL, 8'h44, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at + 1, OFS_PMPTRL), 8'h44, "pointer written while BUSY");
      pointer_expected[dut] = 16'h0044;
    end
    // A core reset does not stop the test.
    core_reset_pulse(4);
    // DUT 0's schedule at the element boundaries (N = 4096).
    words = dut_words(0);
    foreach (expected[dut]) end_cycle[dut] = start + 15 * longint'(dut_words(dut)) + 3;
    for (int element = 1; element <= 5; element++) begin
      longint first_read;
      int first_word;
      first_read = start + longint'((element == 5) ? 13 * words + 1 : (3 * element - 2) * words + 1);
      first_word = (element == 3 || element == 4) ? words - 1 : 0;
      wait_cycle(first_read + 4);
      expect_access(0, first_read, 1'b1, 1'b0, first_word, 8'h00, $sformatf(
                    "M%0d's first read", element));
      expect_no_access(0, first_read + 1, "idle cycle after a test read");
      if (element < 5) begin
        expect_access(0, first_read + 2, 1'b1, 1'b1, first_word, element[0] ? 8'hFF : 8'h00,
                      $sformatf("M%0d's first write", element));
      end
    end
    wait_cycle(start + 15 * longint'(words) + 8);
    expect_access(0, start + 15 * longint'(words) - 1, 1'b1, 1'b0, words - 1, 8'h00,
                  "the last read in S + 15N - 1");
    expect_no_access(0, start + 15 * longint'(words), "no access in S + 15N");
    expect_no_access(0, start + 15 * longint'(words) + 1, "no access in S + 15N + 1");
    expect_no_access(0, start + 15 * longint'(words) + 2, "no access in S + 15N + 2");
    // The prefetch of the end: BUSY reads 0 from t = S + 15N + 3, the prefetch in t.
    at = end_cycle[0];
    expect_byte(reg_at(0, at - 1, OFS_PMTSTAT), 8'h0D, "PMTSTAT in S + 15N + 2: still BUSY");
    expect_byte(reg_at(0, at, OFS_PMTSTAT), 8'h0E, "PMTSTAT in S + 15N + 3: DONE");
    expect_access(0, at, 1'b1, 1'b0, 16'h0044, 8'h00, "prefetch as BUSY falls");
    expect_byte(reg_at(0, at + 4, OFS_PMDATA), 8'h00, "PMDATA 4 cycles after the end");
    wait_cycle(end_cycle[2] + 8);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      longint measured;
      longint specified;
      logic [7:0] status;
      specified = 15 * longint'(dut_words(dut)) + 2;
      measured  = busy_last[dut] - busy_first[dut] + 1;
      $display(
          "TARGET pmem_selftest banks=%0d: BUSY high %0d clk_i cycles from S + %0d; specified 15N + 2 = %0d",
          DUT_BANKS[dut], measured, busy_first[dut] - start, specified);
      if (busy_first[dut] != start + 1 || measured != specified) begin
        fail($sformatf(
             "DUT %0d: BUSY from S + %0d for %0d cycles, specified S + 1 for %0d",
             dut,
             busy_first[dut] - start,
             measured,
             specified
             ));
      end
      status = reg_at(dut, cycle - 1, OFS_PMTSTAT);
      expect_byte(status, expected[dut].fails ? 8'h0E : 8'h0A, $sformatf(
                  "DUT %0d PMTSTAT after the test (a start was refused while BUSY)", dut));
      if (expected[dut].fails) begin
        expect_byte(reg_at(dut, cycle - 1, OFS_PMTFAL), 8'(expected[dut].word % BANK_WORDS),
                    $sformatf("DUT %0d PMTFAL", dut));
        expect_byte(reg_at(dut, cycle - 1, OFS_PMTFAH), {
                    2'b00, 2'(expected[dut].word / BANK_WORDS), 4'(expected[dut].word / 256)},
                    $sformatf("DUT %0d PMTFAH", dut));
        expect_byte(reg_at(dut, cycle - 1, OFS_PMTFEL), 8'(expected[dut].element), $sformatf(
                    "DUT %0d PMTFEL", dut));
        expect_byte(reg_at(dut, cycle - 1, OFS_PMTFDAT), expected[dut].data, $sformatf(
                    "DUT %0d PMTFDAT", dut));
        if (fail_first[dut] != start + expected[dut].read_step + 4) begin
          fail($sformatf(
               "DUT %0d: FAIL from S + %0d, specified S + %0d (the read's c + 4)",
               dut,
               fail_first[dut] - start,
               expected[dut].read_step + 4
               ));
        end
      end else begin
        expect_bit(fail_first[dut] < 0, 1'b1, $sformatf("DUT %0d FAIL without a fault", dut));
      end
    end
    // After the test every working word holds 00h: read back around the pointer.
    pointer_write_checked(16'h0FFE, at);
    for (int index = 0; index < 3; index++) begin
      logic [7:0] want[NUM_DUTS];
      foreach (want[dut]) want[dut] = 8'h00;
      data_read_checked(want, 1'b1, 8'h00, 1'b1);
    end
    clear_all_faults();
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_refusal: START refused with EN = 1, WP = 1 and BUSY; START = 0 does nothing; an
  // accepted start clears REFUSED; rst_ni stops a running test
  // ------------------------------------------------------------------------------------------
  task automatic t_refusal();
    longint at;
    longint cycle_zero;
    write_only(OFS_PMCTL, 8'h01);
    write_reg(OFS_PMTCTL, 8'h01, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at, OFS_PMTSTAT), 8'h00, "PMTSTAT in the refused start's cycle");
      expect_byte(reg_at(dut, at + 1, OFS_PMTSTAT), 8'h08, "REFUSED after a start with EN = 1");
      expect_no_access(dut, at + 1, "no test access after a refused start");
    end
    write_only(OFS_PMCTL, 8'h02);
    write_reg(OFS_PMTCTL, 8'hFF, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at + 1, OFS_PMTSTAT), 8'h08, "REFUSED after a start with WP = 1");
    end
    write_reg(OFS_PMTCTL, 8'hFE, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at + 1, OFS_PMTSTAT), 8'h08, "PMTSTAT after a write of START = 0");
      expect_byte(reg_at(dut, at + 1, OFS_PMTCTL), 8'h00, "PMTCTL reads 00h");
    end
    write_only(OFS_PMCTL, 8'h00);
    write_reg(OFS_PMTCTL, 8'h01, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at + 1, OFS_PMTSTAT), 8'h01, "an accepted start clears REFUSED");
    end
    write_reg(OFS_PMTCTL, 8'h01, at);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      expect_byte(reg_at(dut, at + 1, OFS_PMTSTAT), 8'h09, "REFUSED after a start while BUSY");
    end
    wait_cycles(2000);
    // rst_ni during the test: it stops, BUSY = 0 and DONE = 0.
    @(negedge clk);
    por_n  = 1'b0;
    core_n = 1'b0;
    release_resets(2, cycle_zero);
    // The access presented in a cycle is observed on the pins in the next.
    wait_cycle(cycle_zero + 21);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (longint at_cycle = cycle_zero; at_cycle < cycle_zero + 20; at_cycle++) begin
        expect_byte(reg_at(dut, at_cycle, OFS_PMTSTAT), 8'h00, "PMTSTAT after rst_ni in a test");
      end
      for (longint at_cycle = cycle_zero + 3; at_cycle < cycle_zero + 20; at_cycle++) begin
        expect_no_access(dut, at_cycle, "no test access after rst_ni");
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_random: random loader traffic, fetches, EN and WP changes, strobe overlaps and core
  // resets, every cycle against the models
  // ------------------------------------------------------------------------------------------
  localparam int RANDOM_STEPS = 1500;

  function automatic logic [15:0] random_address();
    logic [15:0] choices[6];
    choices = '{16'h0000, 16'h0FFF, 16'h1000, 16'h2FFF, 16'hE000, 16'hFFFF};
    case ($urandom_range(
        3, 0
    ))
      0: return 16'($urandom);
      1: return choices[$urandom_range(5, 0)] ^ 16'($urandom_range(7, 0));
      default:
      return {4'($urandom_range(3, 0)) | ($urandom_range(1, 0) ? 4'hE : 4'h0), 12'($urandom)};
    endcase
  endfunction

  task automatic t_random();
    longint counts[7];
    logic [7:0] data[NUM_DUTS];
    longint done_cycle;
    longint load;
    bit en;
    bit wp;
    en = 1'b0;
    wp = 1'b0;
    watchdog_cycles = 400_000;
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      int action;
      action = $urandom_range(99, 0);
      if (action < 15) begin
        set_pointer(random_address());
      end else if (action < 40) begin
        write_only(OFS_PMDATA, 8'($urandom));
      end else if (action < 55) begin
        read_reg(OFS_PMDATA, data, done_cycle, $urandom_range(8, 2));
      end else if (action < 62) begin
        en = $urandom_range(1, 0);
        wp = $urandom_range(3, 0) == 0;
        write_only(OFS_PMCTL, {6'd0, wp, en});
      end else if (action < 85) begin
        // A fetch with a random ALE-to-PSEN distance and length, now and then an overlap.
        load = cycle + 4;
        plan_ale(load, $urandom_range(1, 0) ? random_address() : FETCH_ADDRESSES[$urandom_range(2, 0
                 )], $urandom_range(4, 2));
        plan_psen(load + longint'($urandom_range(13, 1)), load + longint'($urandom_range(30, 15)));
        if ($urandom_range(9, 0) == 0) plan_rd(load + 8, load + 10);
        if ($urandom_range(9, 0) == 0) plan_write(load + 9, OFS_PMCTL, {6'd0, wp, en});
        ale_plan[load+32] = 1'b1;
        wait_cycle(load + 36);
      end else if (action < 92) begin
        // Offsets read and written that the unit does not implement or reads only.
        write_only(8'($urandom_range(8'h8F, 8'h85)), 8'($urandom));
        read_reg(8'($urandom_range(8'h8F, 8'h80)), data, done_cycle);
      end else if (action < 96) begin
        if (en || wp) write_only(OFS_PMTCTL, 8'h01);
      end else if (action < 98) begin
        core_reset_pulse($urandom_range(4, 1));
      end else begin
        wait_cycles($urandom_range(40, 1));
      end
    end
    // The traffic must have reached every path it is meant to mix.
    model_counts(counts);
    if (counts[0] == 0 || counts[1] == 0 || counts[2] == 0 || counts[3] == 0 || counts[4] == 0 ||
        counts[5] == 0 || drive_cycles == 0) begin
      fail(
          "random traffic missed a fetch, prefetch, dropped prefetch, write, read, refusal or drive");
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // pmem_reset_between_edges: rst_ni falling between two clk_i edges, during a granted host
  // write, a fetch with a write pending and the self-test, moves no macro's A_ADDR or A_DIN and
  // raises no A_MEN, A_WEN or A_REN before the next edge, nor while it holds (Access register);
  // every word but the one on the pins keeps its byte, which the models score after the reset
  // ------------------------------------------------------------------------------------------
  localparam realtime RESET_DROP_DELAY = 4.6;  // ns after an edge: past the drive and the sweep
  localparam realtime WATCH_EDGE_MARGIN = 0.01;  // ns: a window ends this long before an edge
  localparam int NUM_CUT_ADDRESSES = 4;
  // A write at bank 3 (DUT 2), bank 2 (DUT 2) and 1 (DUT 1), bank 1 (DUT 3), bank 0 (DUTs 0, 2).
  localparam logic [15:0] CUT_ADDRESSES[NUM_CUT_ADDRESSES] = '{
      16'h3ABC,
      16'h2ABC,
      16'hFABC,
      16'h0ABC
  };

  // The pins of DUT `dut` as they are now must show one access at window word `word`.
  function automatic void expect_pins_now(input int dut, input int word, input bit write,
                                          input logic [7:0] data, input string what);
    for (int bank = 0; bank < DUT_BANKS[dut]; bank++) begin
      pins_t pins;
      bit mine;
      string kind;
      kind = write ? "write" : "read";
      pins = live_pins[probe_of(dut, bank)];
      mine = bank == word / BANK_WORDS;
      access_checks++;
      if (pins.men !== mine || (mine && (pins.wen !== write || pins.ren !== !write ||
          int'(pins.addr) != word % BANK_WORDS || (write && pins.din !== data)))) begin
        fail($sformatf(
             "DUT %0d bank %0d, %s: pins MEN %b WEN %b REN %b ADDR %03h DIN %02h, expected the %s of word %04h",
             dut,
             bank,
             what,
             pins.men,
             pins.wen,
             pins.ren,
             pins.addr,
             pins.din,
             kind,
             word
             ));
      end
    end
  endfunction

  // rst_ni and the core reset fall RESET_DROP_DELAY into cycle `at` and rise as at power-on,
  // DRIVE_DELAY + 2 ns into the third cycle after; returns the new cycle 0. The pins are
  // watched from the fall to just before the next edge, then, with the same reference, while
  // rst_ni holds and until the first access out of reset (the reset-pending prefetch, presented
  // in cycle 1) can reach them at the edge that ends cycle 1.
  task automatic reset_between_edges(input longint at, input string what,
                                     output longint cycle_zero);
    wait_cycle(at);
    if (last_rise_time + RESET_DROP_DELAY > $realtime) begin
      #(last_rise_time + RESET_DROP_DELAY - $realtime);
    end
    if ($realtime - last_rise_time > RESET_DROP_DELAY + 0.002 || cycle != at) begin
      fail($sformatf(
           "rst_ni planned %.3f ns after an edge, falls %.3f ns after",
           RESET_DROP_DELAY,
           $realtime - last_rise_time
           ));
    end
    watch_reset_time = $realtime;
    watch_arm($sformatf(
              "before the next clk_i edge, rst_ni falling %.1f ns into cycle %0d, %s",
              RESET_DROP_DELAY,
              at,
              what
              ));
    por_n  = 1'b0;
    core_n = 1'b0;
    wait_before_next_edge(WATCH_EDGE_MARGIN);
    watch_disarm();
    watch_phase = $sformatf(
        "while rst_ni holds and up to cycle 2 out of reset, rst_ni falling in cycle %0d, %s",
        at,
        what
    );
    watch_armed = 1'b1;
    release_resets(2, cycle_zero);
    wait_cycle(cycle_zero + 1);
    wait_before_next_edge(WATCH_EDGE_MARGIN);
    watch_disarm();
    foreach (pointer_expected[dut]) pointer_expected[dut] = 16'h0000;
    // PMDATA from cycle 5 is the byte at 0000h, which the sweep scores against the model.
    wait_cycle(cycle_zero + 12);
  endtask

  // Pointer writes to each address in turn: PMDATA, scored against the model in every cycle,
  // then shows each word's byte.
  task automatic score_words(input logic [15:0] address, input int count);
    for (int index = 0; index < count; index++) set_pointer(address + 16'(index));
  endtask

  task automatic t_reset_between_edges();
    logic [7:0] data;
    longint commit;
    longint load;
    longint start;
    longint cycle_zero;
    logic [15:0] fetch_address;
    // Known bytes at the reset vector and around every address, so that the models score them
    // after each reset.
    pointer_write_checked(16'h0000, commit);
    data_write_checked(8'($urandom), 1'b0);
    foreach (CUT_ADDRESSES[index]) begin
      pointer_write_checked(CUT_ADDRESSES[index] - 16'd1, commit);
      repeat (3) data_write_checked(8'($urandom_range(254, 1)), 1'b0);
    end
    // (a) A served data-port write committing in W: presented in W + 1 (EN = 0), on the pins in
    // W + 2; rst_ni falls in W + 1 and, in a second run, in W + 2.
    foreach (CUT_ADDRESSES[index]) begin
      for (int offset = 1; offset <= 2; offset++) begin
        set_pointer(CUT_ADDRESSES[index]);
        data   = 8'($urandom_range(254, 1));
        commit = cycle + 2;
        plan_write(commit, OFS_PMDATA, data);
        wait_cycle(commit + longint'(offset));
        #(RESET_DROP_DELAY - 0.5);
        if (offset == 2) begin
          for (int dut = 0; dut < NUM_DUTS; dut++) begin
            if (!dut_in_window(dut, CUT_ADDRESSES[index])) continue;
            expect_pins_now(dut, dut_word(dut, CUT_ADDRESSES[index]), 1'b1, data,
                            "the host write presented in W + 1 on the pins in W + 2");
          end
        end
        reset_between_edges(commit + longint'(offset), $sformatf(
                            "a host write of %02h at %04h committed in W = %0d, rst_ni in W + %0d",
                            data,
                            CUT_ADDRESSES[index],
                            commit,
                            offset
                            ), cycle_zero);
        score_words(CUT_ADDRESSES[index] - 16'd1, 3);
      end
    end
    // (b) EN = 1: a served data-port write commits in W and a fetch loads its address in
    // L = W + 1, so the write waits behind the fetch read (on the pins in L + 1) and its idle
    // cycle; rst_ni falls in L and, in a second run, in L + 1.
    foreach (FETCH_ADDRESSES[index]) begin
      fetch_address = FETCH_ADDRESSES[index];
      for (int offset = 0; offset <= 1; offset++) begin
        write_only(OFS_PMCTL, 8'h01);
        set_pointer(CUT_ADDRESSES[index]);
        data   = 8'($urandom_range(254, 1));
        commit = cycle + 8;
        load   = commit + 1;
        plan_write(commit, OFS_PMDATA, data);
        plan_ale(load, fetch_address);
        plan_psen(load + 6, load + 16);
        ale_plan[load+18] = 1'b1;
        wait_cycle(load + longint'(offset));
        #(RESET_DROP_DELAY - 0.5);
        if (offset == 1) begin
          for (int dut = 0; dut < NUM_DUTS; dut++) begin
            if (!dut_in_window(dut, fetch_address)) continue;
            expect_pins_now(dut, dut_word(dut, fetch_address), 1'b0, 8'h00,
                            "the fetch read presented in L on the pins in L + 1");
          end
        end
        reset_between_edges(load + longint'(offset), $sformatf(
                            "a fetch of %04h loaded in L = %0d with a host write of %02h at %04h waiting, rst_ni in L + %0d",
                            fetch_address,
                            load,
                            data,
                            CUT_ADDRESSES[index],
                            offset
                            ), cycle_zero);
        wait_cycle(load + 24);
        score_words(CUT_ADDRESSES[index] - 16'd1, 3);
      end
    end
    // (c) The self-test: rst_ni in M0 (a write on the pins in every DUT), and in DUT 0's M1 in
    // the cycle of its idle slot on the pins (word 7's r0, presented in S + N + 1 + 21) and in
    // the next, with word 7's w1 on the pins.
    for (int index = 0; index < 3; index++) begin
      longint drops[3];
      drops = '{
          longint'(12'h123),
          longint'(dut_words(0) + 1 + 21 + 2),
          longint'(dut_words(0) + 1 + 21 + 3)
      };
      start = cycle + 4;
      write_at(start, OFS_PMTCTL, 8'h01);
      reset_between_edges(start + drops[index], $sformatf(
                          "the self-test started in S = %0d, rst_ni in S + %0d", start, drops[index]
                          ), cycle_zero);
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        expect_byte(reg_at(dut, cycle_zero + 4, OFS_PMTSTAT), 8'h00,
                    "PMTSTAT after rst_ni in the self-test");
      end
      score_words(16'h0000, 2);
      score_words(CUT_ADDRESSES[index] - 16'd1, 3);
    end
  endtask

  task automatic run_test(input longint cycle_zero);
    foreach (pointer_expected[dut]) pointer_expected[dut] = 16'h0000;
    clear_busy_record();
    compare_on = 1'b1;
    wait_cycle(cycle_zero + 8);
    case (test_name)
      "pmem_reset_cycle0": t_reset_cycle0(cycle_zero);
      "pmem_reset": t_reset(cycle_zero);
      "pmem_reset_between_edges": t_reset_between_edges();
      "pmem_loader": t_loader();
      "pmem_fetch": t_fetch();
      "pmem_arbiter": t_arbiter();
      "pmem_selftest": t_selftest();
      "pmem_refusal": t_refusal();
      "pmem_random": t_random();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
  endtask

  initial begin : main
    longint cycle_zero;
    longint counts[7];
    cyc_req = '0;
    cyc_req.offset = IDLE_OFFSET;
    // No pins seen before the first falling edge: the first cycle's check reads no access.
    foreach (probe_pins[dut, bank]) probe_pins[dut][bank] = '0;
    fetch_bus = '0;
    fetch_bus.psen_n_q = 1'b1;
    fetch_bus.rd_n_q = 1'b1;
    fetch_bus.wr_n_q = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    // rst_ni starts high and falls before the first edge: from a random initial state only a
    // real falling edge resets every flop at once.
    #(0.5);
    por_n  = 1'b0;
    core_n = 1'b0;
    #(0.5);
    resolve_probes();
    power_on(cycle_zero);
    run_test(cycle_zero);
    if (checks == 0 || access_checks == 0 || fetch_checks == 0) fail("no check ran");
    if (model_errors() != 0) fail($sformatf("the model broke %0d arbiter bounds", model_errors()));
    model_counts(counts);
    $display("INFO checks: %0d register, %0d access, %0d fetch", checks, access_checks,
             fetch_checks);
    $display(
        "INFO model events: %0d fetch requests, %0d prefetches (%0d dropped), %0d host writes, %0d served reads, %0d refused starts, %0d tests ended; %0d drive cycles",
        counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], drive_cycles);
    if (!failed) $display("PASS %s", test_name);
    $finish;
  end

endmodule
