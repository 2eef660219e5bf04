// tests_pmem: top-level tests of the program-memory emulator: loading through the pointer and
// data port, fetch streams, MOVC reads and MOVX traffic at the window's edges, write-protect,
// host RST and rst_ni with code in the SRAM, the March C- self-test with and without an
// injected fault, and the chapter's bad input. Without the emulator every test checks that it
// is absent.
module tests_pmem #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT
) ();
  import brio_pkg::*;

`ifndef TB_PMEM_HOOKS
`ifdef TB_CFG_PMEM
  `define TB_PMEM_HOOKS
`elsif TB_CFG_PMEM_SLOW
  `define TB_PMEM_HOOKS
`endif
`endif

  // The SRAM model of bank n inside the DUT, for fault injection (bench hook). The PDK's model
  // of the macro has no stuck-at cells, so a build on it has no fault hooks.
  `define TB_PMEM_SRAM(bank) tb_top.u_dut.g_pmem.u_pmem.g_bank[bank].g_built.u_sram.u_model
`ifdef TB_PMEM_HOOKS
`ifndef BRIO_SRAM_PDK_MODEL
  `define TB_PMEM_FAULT_HOOKS
`endif
`endif

  localparam bit BUILT = CFG.pmem.banks != 0;
  localparam int BANKS = int'(CFG.pmem.banks);
  localparam int BANK_WORDS = int'(PMEM_BANK_WORDS);
  localparam int WORDS = BANKS * BANK_WORDS;  // N of the self-test
  localparam int W_FIRST = int'(CFG.pmem.base) * BANK_WORDS;
  localparam int W_LAST = W_FIRST + WORDS - 1;
  // BUSY high for 15N + 2 cycles (Memory self-test, End).
  localparam longint unsigned BUSY_CYCLES = 64'(15 * WORDS + 2);
  localparam real CLK_NS = 1000.0 / 96.0;
  localparam int MIN_STROBE = int'(CFG.min_strobe);
  localparam real SHORT_PULSE_NS = real'(MIN_STROBE - 1) * CLK_NS - 2.0;  // always ignored
  localparam real LONG_PULSE_NS = real'(MIN_STROBE + 1) * CLK_NS + 60.0;  // always accepted
  localparam real RAW_STROBE_NS = 400.0;
  localparam real RAW_PSEN_NS = 250.0;  // tPLPH at 12 MHz is 215 ns
  // PSEN high between two raw fetches: over (s + m + 1) T, the time its qualified rise needs,
  // as the host's own PSEN high (tLHLL + tLLPL, 185 ns at 12 MHz) is.
  localparam real RAW_GAP_NS = 200.0;
  localparam real SETTLE_NS = 0.001;
  localparam int HOST_RST_PERIODS = 30;
  localparam logic [7:0] OFS_P1_LATCH = 8'h14;
  localparam logic [7:0] OFF_PAGE = 8'h12;
  localparam logic [7:0] EN = 8'h01;
  localparam logic [7:0] WP = 8'h02;
  localparam int REGION_FAST = 16;
  localparam int REGION_SLOW = 8;
  localparam int SLOW_KHZ = 3000;
  localparam longint unsigned WATCHDOG_MARGIN = 64'd400_000;
  localparam int ELEMENT_M1 = 1;
  localparam int ELEMENT_M2 = 2;

  // ------------------------------------------------------------------------------------------
  // Reference model and SRAM hooks, present only where the emulator is built
  // ------------------------------------------------------------------------------------------
  function automatic logic [7:0] model_code_byte(input logic [15:0] address);
`ifdef TB_PMEM_HOOKS
    return tb_top.u_model.u_pmem.code_byte(address);
`else
    return 8'hXX;
`endif
  endfunction

  function automatic bit model_busy();
`ifdef TB_PMEM_HOOKS
    return tb_top.u_model.u_pmem.selftest_busy();
`else
    return 1'b0;
`endif
  endfunction

  // A stuck-at cell in the DUT's SRAM model and the same fault declared to the reference
  // model, which takes the window's word index.
  task automatic inject_fault(input int bank, input int word, input int bit_index,
                              input logic value);
`ifdef TB_PMEM_FAULT_HOOKS
    case (bank)
      0: `TB_PMEM_SRAM(0).set_stuck_at(word, bit_index, value);
`ifdef TB_CFG_PMEM
      3: `TB_PMEM_SRAM(3).set_stuck_at(word, bit_index, value);
`endif
      default: tb_top.fail($sformatf("no fault hook for bank %0d", bank));
    endcase
    tb_top.u_model.u_pmem.declare_stuck_at(bank * BANK_WORDS + word, bit_index, value);
`else
    tb_top.fail($sformatf(
                "no SRAM fault hook in this build (bank %0d word %03h bit %0d = %0b)",
                bank,
                word,
                bit_index,
                value
                ));
`endif
  endtask

  task automatic clear_faults();
`ifdef TB_PMEM_HOOKS
`ifdef TB_PMEM_FAULT_HOOKS
    `TB_PMEM_SRAM(0).clear_faults();
`ifdef TB_CFG_PMEM
    `TB_PMEM_SRAM(3).clear_faults();
`endif
`endif
    tb_top.u_model.u_pmem.clear_faults();
`endif
  endtask

  // The self-test's commit at the block's register interface (Bus front end, Writes).
  longint start_commit_cycle;
  longint model_busy_rise;
  longint model_busy_fall;
  bit prev_model_busy;

  initial begin
    start_commit_cycle = -1;
    model_busy_rise = -1;
    model_busy_fall = -1;
    prev_model_busy = 1'b0;
  end

  always @(negedge tb_top.clk) begin
    longint now;
    bit busy;
    now = longint'(tb_top.clk_cycles);
`ifndef TB_NETLIST
    if (BUILT && tb_top.u_dut.sfr_req.write === 1'b1 && tb_top.u_dut.sfr_req.offset == OFS_PMTCTL)
    begin
      start_commit_cycle = now;
    end
`endif
    busy = model_busy();
    if (busy && !prev_model_busy) model_busy_rise = now;
    if (!busy && prev_model_busy) model_busy_fall = now;
    prev_model_busy = busy;
  end

  // ------------------------------------------------------------------------------------------
  // Bus access through the Timer 2 program's MOVX server, and the test's own image
  // ------------------------------------------------------------------------------------------
  logic [7:0] image[int];  // bytes the test loaded, by code address
  logic [15:0] pointer;  // the pointer as the chapter moves it

  task automatic write_reg(input logic [7:0] offset, input logic [7:0] data);
    tb_top.u_tests_timer2.write_reg(offset, data);
  endtask

  task automatic read_reg(input logic [7:0] offset, output logic [7:0] data);
    tb_top.u_tests_timer2.read_reg(offset, data);
  endtask

  // A read scored against the model that must also equal the chapter's value under mask: tests_timer2's check.
  task automatic expect_reg(input logic [7:0] offset, input logic [7:0] mask,
                            input logic [7:0] expected, input string what);
    tb_top.u_tests_timer2.expect_reg(offset, mask, expected, what);
  endtask

  function automatic bit in_window(input int address);
    return address >= W_FIRST && address <= W_LAST;
  endfunction

  function automatic bit slow_host();
    return tb_top.u_xtal.khz < SLOW_KHZ;
  endfunction

  function automatic longint unsigned mc_cycles();
    return longint'(12.0 * tb_top.u_xtal.period_ns / CLK_NS) + 1;
  endfunction

  task automatic watchdog_mc(input int machine_cycles);
    tb_top.set_watchdog(longint'(machine_cycles) * mc_cycles() + WATCHDOG_MARGIN);
  endtask

  task automatic set_pointer(input logic [15:0] address);
    write_reg(OFS_PMPTRL, address[7:0]);
    write_reg(OFS_PMPTRH, address[15:8]);
    pointer = address;
  endtask

  task automatic expect_pointer(input string what);
    expect_reg(OFS_PMPTRL, 8'hFF, pointer[7:0], {what, ": PMPTRL"});
    expect_reg(OFS_PMPTRH, 8'hFF, pointer[15:8], {what, ": PMPTRH"});
  endtask

  // Data-port writes from address on; served ones post-increment (Loader).
  task automatic load_bytes(input int address, input int count);
    set_pointer(16'(address));
    for (int index = 0; index < count; index++) begin
      logic [7:0] data;
      data = 8'($urandom);
      write_reg(OFS_PMDATA, data);
      if (in_window(int'(pointer))) begin
        image[int'(pointer)] = data;
        pointer++;
      end
    end
  endtask

  // Data-port reads from address on against the image (and the model, by the bus monitor).
  task automatic read_back(input int address, input int count, input string what);
    logic [7:0] data;
    set_pointer(16'(address));
    for (int index = 0; index < count; index++) begin
      read_reg(OFS_PMDATA, data);
      if (!in_window(int'(pointer))) begin
        if (data !== READ_UNUSED) begin
          tb_top.fail($sformatf(
                      "%s: PMDATA read %02h with the pointer outside the window at %04h",
                      what,
                      data,
                      pointer
                      ));
        end
      end else begin
        if (image.exists(int'(pointer)) && data !== image[int'(pointer)]) begin
          tb_top.fail(
              $sformatf(
              "%s: PMDATA at %04h read %02h, loaded %02h", what, pointer, data, image[int'(pointer)]
              ));
        end
        pointer++;
      end
    end
  endtask

  function automatic int region_size();
    return slow_host() ? REGION_SLOW : REGION_FAST;
  endfunction

  // The regions the tests load: the window's first and last bytes and each bank boundary.
  int region_first[$];
  int region_last [$];

  function automatic void plan_regions();
    int size;
    size = region_size();
    region_first.delete();
    region_last.delete();
    region_first.push_back(W_FIRST);
    region_last.push_back(W_FIRST + size - 1);
    for (int bank = 1; bank < BANKS; bank++) begin
      region_first.push_back(W_FIRST + bank * BANK_WORDS - size / 2);
      region_last.push_back(W_FIRST + bank * BANK_WORDS + size / 2 - 1);
    end
    region_first.push_back(W_LAST - size + 1);
    region_last.push_back(W_LAST);
  endfunction

  task automatic load_regions();
    plan_regions();
    foreach (region_first[region]) begin
      load_bytes(region_first[region], region_last[region] - region_first[region] + 1);
    end
  endtask

  task automatic read_back_regions(input string what);
    foreach (region_first[region]) begin
      read_back(region_first[region], region_last[region] - region_first[region] + 1, what);
    end
  endtask

  // Free-running fetches stay in the first region, which is loaded.
  task automatic park_in_first_region();
    tb_top.u_host.pc_loop_first = 16'(W_FIRST);
    tb_top.u_host.pc_loop_last = 16'(W_FIRST + region_size() - 1);
    tb_top.u_host.pc_loop = 1'b1;
  endtask

  task automatic unpark();
    tb_top.u_host.pc_loop = 1'b0;
  endtask

  // MOVC of one byte: the loaded byte in the window with EN = 1, the bench's program memory
  // outside it, the pull-ups (FFh) in the window with EN = 0.
  task automatic movc_expect(input int address, input bit enabled, input string what);
    logic [7:0] data;
    logic [7:0] expected;
    tb_top.u_host.movc_read(16'(address), data);
    if (!in_window(address)) expected = tb_top.u_host.program_byte(16'(address));
    else if (!enabled) expected = 8'hFF;
    else if (image.exists(address)) expected = image[address];
    else expected = model_code_byte(16'(address));
    if (data !== expected) begin
      tb_top.fail($sformatf(
                  "%s: MOVC at %04h read %02h, expected %02h", what, address, data, expected));
    end
  endtask

  task automatic expect_progress(input longint unsigned count_before,
                                 input longint unsigned count_after, input string what);
    if (count_after <= count_before) tb_top.fail($sformatf("%s: none seen", what));
  endtask

  // The tests fetch only words they have written: a served fetch from any other word has no
  // defined byte to be scored against, so it fails the test.
  task automatic expect_written_words_only();
    if (tb_top.u_fmon.fetches_unknown != 0) begin
      tb_top.fail(
          $sformatf(
          "%0d served fetches from words not written since power-on", tb_top.u_fmon.fetches_unknown
          ));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------------------------------
  // Not built: 80h-8Fh read FFh and ignore writes; PSEN never makes the block drive.
  task automatic t_absent();
    longint unsigned samples_before;
    watchdog_mc(200);
    samples_before = tb_top.u_host.fetch_samples;
    for (int offset = 'h80; offset <= 'h8F; offset++) begin
      write_reg(8'(offset), 8'h03);
      expect_reg(8'(offset), 8'hFF, READ_UNUSED, "absent emulator");
    end
    tb_top.u_host.fetch_from(16'h0000, 16);
    tb_top.u_host.idle_mc(4);
    expect_progress(samples_before, tb_top.u_host.fetch_samples, "fetches sampled by the host");
    // The bench's program memory answers every fetch, MOVC and raw fetch.
    movc_expect(0, 1'b0, "MOVC without the emulator");
    movc_expect(16'h1FFF, 1'b0, "MOVC without the emulator");
    tb_top.u_host.bus_take();
    raw_fetch_expect(16'h0001, RAW_PSEN_NS, tb_top.u_host.program_byte(16'h0001),
                     "raw fetch without the emulator");
    for (int pulse = 0; pulse < 4; pulse++) begin
      logic [7:0] unused_data;
      tb_top.u_host.raw_fetch(16'(pulse), RAW_GAP_NS, SHORT_PULSE_NS, 1'b0, unused_data);
    end
    tb_top.u_host.bus_give();
    if (tb_top.u_fmon.drives_seen != 0) tb_top.fail("P0 driven under PSEN without the emulator");
  endtask

  // Loading through the pointer and data port, read back, enable, fetch streams and MOVC at
  // the regions, MOVX to the page and off it in between.
  task automatic t_load();
    longint unsigned served_before;
    longint unsigned not_served_before;
    watchdog_mc(slow_host() ? 3000 : 6000);
    park_in_first_region();
    expect_reg(OFS_PMCTL, 8'hFF, 8'h00, "PMCTL after reset");
    expect_reg(OFS_PMPTRL, 8'hFF, 8'h00, "PMPTRL after reset");
    expect_reg(OFS_PMPTRH, 8'hFF, 8'h00, "PMPTRH after reset");
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h00, "PMTSTAT after reset");
    not_served_before = tb_top.u_fmon.fetches_not_served;
    load_regions();
    expect_pointer("after loading");
    expect_progress(not_served_before, tb_top.u_fmon.fetches_not_served,
                    "window fetches with EN = 0");
    if (tb_top.u_fmon.fetches_served != 0) tb_top.fail("a fetch was served before EN = 1");
    read_back_regions("read back");
    expect_pointer("after the read back");
    // Pointer outside the window: reads FFh and nothing moves; writes are ignored.
    set_pointer(16'(W_LAST + 1));
    read_back(W_LAST + 1, 2, "outside the window");
    write_reg(OFS_PMDATA, 8'hA5);
    expect_pointer("write outside the window");
    // Enable and fetch.
    write_reg(OFS_PMCTL, EN);
    expect_reg(OFS_PMCTL, 8'hFF, EN, "PMCTL EN");
    served_before = tb_top.u_fmon.fetches_served;
    tb_top.u_host.idle_mc(4);
    foreach (region_first[region]) begin
      tb_top.u_host.fetch_from(16'(region_first[region]),
                               region_last[region] - region_first[region] + 1);
      write_reg(OFS_P1_LATCH, 8'($urandom));
      tb_top.check_read(OFS_P1_LATCH);
      tb_top.u_host.movx_write_page(OFF_PAGE, 8'($urandom), 8'($urandom));
      movc_expect(region_first[region] + int'($urandom_range(
                  region_last[region] - region_first[region], 0)), 1'b1, "MOVC in a region");
    end
    expect_progress(served_before, tb_top.u_fmon.fetches_served, "served fetches");
    // The pointer and data port go on working with EN = 1.
    read_back(region_first[0], 4, "read back with EN = 1");
    load_bytes(region_first[0], 4);
    tb_top.u_host.fetch_from(16'(region_first[0]), 4);
    movc_expect(region_first[0] + 1, 1'b1, "MOVC after reloading");
    tb_top.u_host.idle_mc(4);
  endtask

  // Streams across each edge of the window and of every bank, MOVC on both sides of the
  // window's edges, the same with EN = 0.
  task automatic t_edges();
    longint unsigned outside_before;
    longint unsigned served_before;
    longint unsigned not_served_before;
    int size;
    watchdog_mc(slow_host() ? 3000 : 6000);
    park_in_first_region();
    load_regions();
    size = region_size();
    for (int pass = 0; pass < 2; pass++) begin
      bit enabled;
      enabled = pass == 0;
      write_reg(OFS_PMCTL, enabled ? EN : 8'h00);
      outside_before = tb_top.u_fmon.fetches_outside;
      served_before = tb_top.u_fmon.fetches_served;
      not_served_before = tb_top.u_fmon.fetches_not_served;
      // From below the window into it, and from its top out of it.
      tb_top.u_host.fetch_from(16'(W_FIRST - size / 2), size);
      tb_top.u_host.fetch_from(16'(W_LAST - size / 2 + 1), size);
      for (int bank = 1; bank < BANKS; bank++) begin
        tb_top.u_host.fetch_from(16'(W_FIRST + bank * BANK_WORDS - size / 2), size);
      end
      movc_expect(W_FIRST - 1, enabled, "MOVC below the window");
      movc_expect(W_FIRST, enabled, "MOVC at the window's first byte");
      movc_expect(W_LAST, enabled, "MOVC at the window's last byte");
      movc_expect(W_LAST + 1, enabled, "MOVC above the window");
      tb_top.u_host.idle_mc(2);
      expect_progress(outside_before, tb_top.u_fmon.fetches_outside, "fetches outside the window");
      if (enabled) begin
        expect_progress(served_before, tb_top.u_fmon.fetches_served, "served fetches");
      end else begin
        expect_progress(not_served_before, tb_top.u_fmon.fetches_not_served,
                        "window fetches with EN = 0");
        if (tb_top.u_fmon.fetches_served != served_before) begin
          tb_top.fail("a fetch was served with EN = 0");
        end
      end
    end
  endtask

  // Random fetch streams, MOVC reads and MOVX traffic to the page (ports, the emulator's
  // registers) and off it, scored by the model and the fetch monitor.
  task automatic t_mix();
    int steps;
    steps = slow_host() ? 30 : 120;
    watchdog_mc(steps * 40 + 2000);
    park_in_first_region();
    load_regions();
    write_reg(OFS_PMCTL, EN);
    for (int step = 0; step < steps; step++) begin
      int region;
      int first;
      int room;
      region = int'($urandom_range(region_first.size() - 1, 0));
      first = region_first[region] +
          int'($urandom_range(region_last[region] - region_first[region] - 1, 0));
      room = (region_last[region] - first + 1) / 2;
      case ($urandom_range(
          7, 0
      ))
        0, 1: tb_top.u_host.fetch_from(16'(first), 2 * int'($urandom_range(room, 1)));
        2: movc_expect(first, 1'b1, "MOVC in the mix");
        3: write_reg(OFS_P1_LATCH, 8'($urandom));
        4: tb_top.check_read(OFS_P1_LATCH);
        5: tb_top.u_host.movx_write_page(OFF_PAGE, 8'($urandom), 8'($urandom));
        6: begin
          logic [7:0] unused_data;
          tb_top.u_host.movx_read_page(OFF_PAGE, 8'($urandom), unused_data);
        end
        default: begin
          logic [7:0] unused_data;
          read_reg(8'($urandom_range(int'(OFS_PMTFDAT), int'(OFS_PMCTL))), unused_data);
        end
      endcase
    end
    tb_top.u_host.idle_mc(4);
  endtask

  // WP = 1: data-port writes leave SRAM and pointer alone; reads and fetches go on.
  task automatic t_write_protect();
    watchdog_mc(slow_host() ? 3000 : 5000);
    park_in_first_region();
    load_regions();
    write_reg(OFS_PMCTL, WP | EN);
    expect_reg(OFS_PMCTL, 8'hFF, WP | EN, "PMCTL WP and EN");
    set_pointer(16'(region_first[0]));
    for (int index = 0; index < 4; index++) begin
      write_reg(OFS_PMDATA, ~image[region_first[0]]);
      expect_pointer("data-port write while WP = 1");
    end
    read_back(region_first[0], region_size(), "after writes under WP");
    tb_top.u_host.fetch_from(16'(region_first[0]), region_size());
    movc_expect(region_first[0], 1'b1, "MOVC under WP");
    // WP = 1 with EN = 0 too, then WP = 0: the port writes again.
    write_reg(OFS_PMCTL, WP);
    set_pointer(16'(region_last[0]));
    write_reg(OFS_PMDATA, 8'h3C);
    expect_pointer("data-port write while WP = 1, EN = 0");
    write_reg(OFS_PMCTL, 8'h00);
    load_bytes(region_last[0], 1);
    expect_pointer("data-port write after WP = 0");
    read_back(region_last[0], 1, "after WP = 0");
    write_reg(OFS_PMCTL, EN);
    tb_top.u_host.fetch_from(16'(region_first[0]), region_size());
    tb_top.u_host.idle_mc(2);
  endtask

  // Host RST with code in the SRAM: the core resets, PMCTL, the pointer and the SRAM stay, and
  // the first fetch after the reset is served. Then a board RST while the host keeps fetching:
  // the drive stops at once (tb_top's reset check) and fetches are served after it.
  task automatic t_host_rst();
    longint unsigned samples_before;
    longint unsigned served_before;
    watchdog_mc(slow_host() ? 3000 : 6000);
    park_in_first_region();
    load_regions();
    set_pointer(16'(region_first[region_first.size()-1]));
    write_reg(OFS_PMCTL, WP | EN);
    write_reg(OFS_P1_LATCH, 8'h5A);
    tb_top.u_host.pc_after_rst = 16'(W_FIRST);
    tb_top.u_host.pc_after_rst_set = 1'b1;
    tb_top.u_host.follow_host_rst = 1'b1;
    tb_top.u_host.host_reset(HOST_RST_PERIODS);
    samples_before = tb_top.u_host.fetch_samples;
    served_before  = tb_top.u_fmon.fetches_served;
    wait (tb_top.u_host.fetch_samples > samples_before);
    if (tb_top.u_fmon.fetches_served != served_before + 1 ||
        tb_top.u_fmon.last_served_address != 16'(W_FIRST)) begin
      tb_top.fail($sformatf(
                  "first fetch after the host RST not served at %04h (last served %04h)",
                  W_FIRST,
                  tb_top.u_fmon.last_served_address
                  ));
    end
    expect_reg(OFS_P1_LATCH, 8'hFF, 8'hFF, "P1 latch after the host RST");
    expect_reg(OFS_PMCTL, 8'hFF, WP | EN, "PMCTL after the host RST");
    expect_pointer("pointer after the host RST");
    write_reg(OFS_PMCTL, EN);
    read_back_regions("SRAM after the host RST");
    // RST while the host goes on fetching from the window.
    tb_top.u_host.follow_host_rst = 1'b0;
    served_before = tb_top.u_fmon.fetches_served;
    tb_top.u_host.host_reset(HOST_RST_PERIODS);
    tb_top.u_host.idle_mc(4);
    expect_progress(served_before, tb_top.u_fmon.fetches_served, "fetches served after the RST");
    tb_top.u_host.follow_host_rst  = 1'b1;
    tb_top.u_host.pc_after_rst_set = 1'b0;
    expect_reg(OFS_PMCTL, 8'hFF, EN, "PMCTL after the second host RST");
  endtask

  // rst_ni: PMCTL, the pointer and the self-test status clear, fetches are no longer served,
  // the SRAM keeps what was loaded.
  task automatic t_por();
    longint unsigned served_before;
    longint unsigned not_served_before;
    watchdog_mc(slow_host() ? 3000 : 6000);
    park_in_first_region();
    load_regions();
    set_pointer(16'(region_first[region_first.size()-1]));
    write_reg(OFS_PMCTL, WP | EN);
    tb_top.u_host.idle_mc(4);
    tb_top.reset_por();
    not_served_before = tb_top.u_fmon.fetches_not_served;
    served_before = tb_top.u_fmon.fetches_served;
    expect_reg(OFS_PMCTL, 8'hFF, 8'h00, "PMCTL after rst_ni");
    expect_reg(OFS_PMPTRL, 8'hFF, 8'h00, "PMPTRL after rst_ni");
    expect_reg(OFS_PMPTRH, 8'hFF, 8'h00, "PMPTRH after rst_ni");
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h00, "PMTSTAT after rst_ni");
    tb_top.u_host.idle_mc(4);
    expect_progress(not_served_before, tb_top.u_fmon.fetches_not_served,
                    "window fetches after rst_ni");
    if (tb_top.u_fmon.fetches_served != served_before) tb_top.fail("fetch served after rst_ni");
    read_back_regions("SRAM after rst_ni");
    write_reg(OFS_PMCTL, EN);
    tb_top.u_host.fetch_from(16'(region_first[0]), region_size());
  endtask

  // Starts the self-test with the bus held, keeps PMTSTAT on the latched offset and times BUSY
  // at the pins: p0_ad_o is the read-data register, one cycle behind the register it follows.
  task automatic timed_selftest(output longint dut_busy_fall);
    logic [7:0] unused_data;
    bit seen_busy;
    longint unsigned limit;
    tb_top.u_host.bus_take();
    tb_top.u_host.raw_ale(CFG.page, OFS_PMTCTL, LONG_PULSE_NS);
    tb_top.u_host.raw_write(8'h01, RAW_STROBE_NS, 1'b1);
    tb_top.u_host.raw_ale(CFG.page, OFS_PMTSTAT, LONG_PULSE_NS);
    tb_top.wait_cycles(4);
    seen_busy = 1'b0;
    dut_busy_fall = -1;
    limit = tb_top.clk_cycles + BUSY_CYCLES + 64'd1000;
    while (tb_top.clk_cycles < limit) begin
      @(negedge tb_top.clk);
      if (tb_top.p0_ad_o[PMTSTAT_BUSY] === 1'b1) seen_busy = 1'b1;
      else if (seen_busy) begin
        dut_busy_fall = longint'(tb_top.clk_cycles) - 1;
        break;
      end
    end
    if (!seen_busy) tb_top.fail("self-test: BUSY never seen on the latched PMTSTAT");
    tb_top.u_host.raw_read(RAW_STROBE_NS, unused_data);
    tb_top.u_host.bus_give();
  endtask

  task automatic check_busy_figure(input longint dut_busy_fall, input string what);
    longint dut_cycles;
    longint model_cycles;
    dut_cycles   = dut_busy_fall - (start_commit_cycle + 1);
    model_cycles = model_busy_fall - model_busy_rise;
    $display("TARGET pmem_selftest_busy config=%s banks=%0d cycles=%0d model=%0d expected=%0d",
             tb_top.TB_CFG_NAME, BANKS, dut_cycles, model_cycles, BUSY_CYCLES);
    if (start_commit_cycle < 0 || dut_cycles != longint'(BUSY_CYCLES)) begin
      tb_top.fail($sformatf(
                  "%s: BUSY high %0d cycles from the commit in cycle %0d, the chapter gives %0d",
                  what,
                  dut_cycles,
                  start_commit_cycle,
                  BUSY_CYCLES
                  ));
    end
    if (model_busy_rise != start_commit_cycle + 1 || model_busy_fall != dut_busy_fall) begin
      tb_top.fail($sformatf(
                  "%s: model BUSY cycles %0d..%0d, block %0d..%0d",
                  what,
                  model_busy_rise,
                  model_busy_fall - 1,
                  start_commit_cycle + 1,
                  dut_busy_fall - 1
                  ));
    end
  endtask

  // March C- passing: BUSY 15N + 2 cycles, then DONE, no FAIL, the array all 00h.
  task automatic t_selftest();
    longint dut_busy_fall;
    tb_top.set_watchdog(BUSY_CYCLES + WATCHDOG_MARGIN + 3000 * mc_cycles());
    park_in_first_region();
    load_bytes(W_FIRST, region_size());
    timed_selftest(dut_busy_fall);
    check_busy_figure(dut_busy_fall, "self-test");
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h02, "PMTSTAT after a passing test (DONE)");
    expect_reg(OFS_PMTFAL, 8'hFF, 8'h00, "PMTFAL after a passing test");
    expect_reg(OFS_PMTFAH, 8'hFF, 8'h00, "PMTFAH after a passing test");
    expect_reg(OFS_PMTFEL, 8'hFF, 8'h00, "PMTFEL after a passing test");
    expect_reg(OFS_PMTFDAT, 8'hFF, 8'h00, "PMTFDAT after a passing test");
    image.delete();
    for (int address = W_FIRST; address <= W_LAST; address += BANK_WORDS / 2) begin
      image[address]   = 8'h00;
      image[address+1] = 8'h00;
    end
    image[W_LAST] = 8'h00;
    foreach (image[address]) read_back(address, 1, "array after the self-test");
    plan_regions();
    foreach (region_first[region]) begin
      for (int address = region_first[region]; address <= region_last[region]; address++) begin
        image[address] = 8'h00;
      end
    end
    write_reg(OFS_PMCTL, EN);
    tb_top.u_host.fetch_from(16'(W_FIRST), 8);
    movc_expect(W_LAST, 1'b1, "MOVC after the self-test");
  endtask

  // One stuck-at cell: FAIL and the first failure at the chapter's element, word and byte.
  task automatic selftest_with_fault(input int bank, input int word, input int bit_index,
                                     input logic value);
    logic [7:0] status;
    int element;
    logic [7:0] data;
    int window_word;
    window_word = bank * BANK_WORDS + word;
    inject_fault(bank, word, bit_index, value);
    write_reg(OFS_PMTCTL, 8'h01);
    status = 8'h01;
    while (status[PMTSTAT_BUSY]) begin
      tb_top.u_host.idle_mc(200);
      read_reg(OFS_PMTSTAT, status);
    end
    // Stuck at 1: M1's r0 sees it; stuck at 0: M1 writes 1 and M2's r1 sees it.
    element = value ? ELEMENT_M1 : ELEMENT_M2;
    data = value ? 8'(1 << bit_index) : 8'hFF ^ 8'(1 << bit_index);
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h06, "PMTSTAT after a failing test (DONE, FAIL)");
    expect_reg(OFS_PMTFAL, 8'hFF, 8'(window_word % 256), "PMTFAL, first failing word");
    expect_reg(OFS_PMTFAH, 8'hFF, {2'b00, 2'(bank), 4'(word / 256)}, "PMTFAH, bank and word");
    expect_reg(OFS_PMTFEL, 8'hFF, 8'(element), "PMTFEL, element");
    expect_reg(OFS_PMTFDAT, 8'hFF, data, "PMTFDAT, byte read");
    image.delete();
    image[W_FIRST+window_word] = value ? 8'(1 << bit_index) : 8'h00;
    read_back(W_FIRST + window_word, 1, "faulty word after the test");
    clear_faults();
  endtask

  task automatic t_selftest_fault();
    int last_bank;
    tb_top.set_watchdog(2 * BUSY_CYCLES + WATCHDOG_MARGIN + 3000 * mc_cycles());
    last_bank = (BANKS == 4) ? 3 : 0;
    selftest_with_fault(last_bank, int'($urandom_range(BANK_WORDS - 1, 0)), int'($urandom_range(7, 0
                        )), 1'b1);
    selftest_with_fault(0, int'($urandom_range(BANK_WORDS - 1, 0)), int'($urandom_range(7, 0)),
                        1'b0);
  endtask

  // Self-test start while EN = 1, WP = 1 or BUSY: REFUSED; EN = 1 written while BUSY stays 0;
  // PMDATA reads FFh and ignores writes while BUSY.
  task automatic t_bad_selftest_start();
    logic [7:0] status;
    tb_top.set_watchdog(BUSY_CYCLES + WATCHDOG_MARGIN + 3000 * mc_cycles());
    park_in_first_region();
    load_bytes(W_FIRST, region_size());
    write_reg(OFS_PMCTL, EN);
    write_reg(OFS_PMTCTL, 8'h01);
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h08, "start with EN = 1: REFUSED");
    expect_reg(OFS_PMCTL, 8'hFF, EN, "PMCTL after the refused start");
    write_reg(OFS_PMCTL, WP);
    write_reg(OFS_PMTCTL, 8'h01);
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h08, "start with WP = 1: REFUSED");
    write_reg(OFS_PMTCTL, 8'h00);
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h08, "START = 0 does nothing");
    write_reg(OFS_PMCTL, 8'h00);
    write_reg(OFS_PMTCTL, 8'h01);
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h01, "accepted start: BUSY, REFUSED cleared");
    write_reg(OFS_PMCTL, WP | EN);
    expect_reg(OFS_PMCTL, 8'hFF, WP, "EN = 1 written while BUSY");
    write_reg(OFS_PMCTL, 8'h00);
    set_pointer(16'(W_FIRST));
    expect_reg(OFS_PMDATA, 8'hFF, READ_UNUSED, "PMDATA while BUSY");
    write_reg(OFS_PMDATA, 8'h77);
    expect_pointer("PMDATA write while BUSY");
    write_reg(OFS_PMTCTL, 8'h01);
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h09, "start while BUSY: REFUSED, still BUSY");
    status = 8'h01;
    while (status[PMTSTAT_BUSY]) begin
      tb_top.u_host.idle_mc(200);
      read_reg(OFS_PMTSTAT, status);
    end
    expect_reg(OFS_PMTSTAT, 8'hFF, 8'h0A, "after the test: DONE, REFUSED kept");
    image.delete();
    image[W_FIRST] = 8'h00;
    read_back(W_FIRST, 1, "array after the self-test");
  endtask

  // Held-bus fetch helpers.
  task automatic raw_fetch_expect(input int address, input real low_ns, input logic [7:0] expected,
                                  input string what);
    logic [7:0] data;
    tb_top.u_host.raw_fetch(16'(address), RAW_GAP_NS, low_ns, 1'b1, data);
    if (data !== expected) begin
      tb_top.fail(
          $sformatf(
          "%s: P0 %02h at the end of PSEN at %04h, expected %02h", what, data, address, expected));
    end
  endtask

  task automatic expect_no_fetch_drive(input longint unsigned drives_before, input string what);
    if (tb_top.u_fmon.drives_seen != drives_before) begin
      tb_top.fail($sformatf("%s: P0 driven under PSEN", what));
    end
  endtask

  // PSEN with RD or WR low, either order: no drive; a write under PSEN is dropped.
  task automatic psen_then_strobe(input int address, input bit use_rd, input string what);
    tb_top.u_host.raw_ale(8'(address >> 8), 8'(address), LONG_PULSE_NS);
    tb_top.u_host.set_psen(1'b0);
    #(RAW_PSEN_NS);
    if (tb_top.p0_oe_o !== 1'b1) begin
      tb_top.fail($sformatf("%s: the fetch before the strobe not driven", what));
    end
    if (use_rd) tb_top.u_host.set_rd(1'b0);
    else tb_top.u_host.set_wr(1'b0);
    #(SETTLE_NS);
    if (tb_top.p0_oe_o !== 1'b0) begin
      tb_top.fail($sformatf("%s: P0 still driven after the strobe fell", what));
    end
    #(RAW_STROBE_NS);
    tb_top.u_host.set_rd(1'b1);
    tb_top.u_host.set_wr(1'b1);
    #(RAW_PSEN_NS);
    if (tb_top.p0_oe_o !== 1'b0) begin
      tb_top.fail($sformatf("%s: P0 driven again after the strobe", what));
    end
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
  endtask

  task automatic t_bad_psen_rdwr();
    logic [7:0] data;
    longint unsigned drives_before;
    watchdog_mc(3000);
    park_in_first_region();
    load_regions();
    write_reg(OFS_P1_LATCH, 8'h3C);
    write_reg(OFS_PMCTL, EN);
    tb_top.u_host.bus_take();
    raw_fetch_expect(region_first[0], RAW_PSEN_NS, image[region_first[0]], "plain raw fetch");
    // PSEN first: the fetch drives, and stops at the strobe's fall for good.
    psen_then_strobe(region_first[0] + 1, 1'b1, "PSEN then RD");
    psen_then_strobe(region_first[0] + 2, 1'b0, "PSEN then WR");
    drives_before = tb_top.u_fmon.drives_seen;
    // RD first (a read of the P1 latch), then PSEN: the read drive stops at PSEN's fall.
    tb_top.u_host.raw_ale(CFG.page, OFS_P1_LATCH, LONG_PULSE_NS);
    tb_top.u_host.set_rd(1'b0);
    #(RAW_STROBE_NS / 2.0);
    tb_top.u_host.set_psen(1'b0);
    #(SETTLE_NS);
    if (tb_top.p0_oe_o !== 1'b0) tb_top.fail("RD then PSEN low: P0 still driven");
    #(RAW_STROBE_NS / 2.0);
    tb_top.u_host.set_rd(1'b1);
    #(RAW_GAP_NS);
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
    // WR first, then PSEN, in the window: no drive while WR is low nor after it rises.
    tb_top.u_host.raw_ale(8'(region_first[0] >> 8), 8'(region_first[0] + 3), LONG_PULSE_NS);
    tb_top.u_host.set_wr(1'b0);
    #(RAW_GAP_NS);
    tb_top.u_host.set_psen(1'b0);
    #(RAW_PSEN_NS);
    tb_top.u_host.set_wr(1'b1);
    #(RAW_PSEN_NS);
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
    // WR under PSEN at the page: the write is dropped.
    tb_top.u_host.raw_ale(CFG.page, OFS_P1_LATCH, LONG_PULSE_NS);
    tb_top.u_host.set_psen(1'b0);
    #(RAW_GAP_NS);
    tb_top.u_host.raw_write(8'hC3, RAW_STROBE_NS, 1'b0);
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
    expect_no_fetch_drive(drives_before, "PSEN after RD or WR");
    // The next plain fetch is served again.
    raw_fetch_expect(region_first[0] + 4, RAW_PSEN_NS, image[region_first[0]+4],
                     "raw fetch after the bad input");
    tb_top.u_host.bus_give();
    tb_top.check_read_data(OFS_P1_LATCH, data);
    if (data !== 8'h3C) tb_top.fail($sformatf("write under PSEN landed: P1 latch %02h", data));
  endtask

  // PSEN pulses shorter than min_strobe: no fetch starts; a short high glitch inside a served
  // PSEN low does not end it. Then the timing rows: PSEN already low at the address load, two
  // PSEN pulses after one ALE, an ALE falling during a fetch.
  task automatic t_bad_psen_short();
    logic [7:0] data;
    longint unsigned drives_before;
    longint unsigned served_before;
    int address;
    watchdog_mc(3000);
    park_in_first_region();
    load_regions();
    write_reg(OFS_PMCTL, EN);
    address = region_first[0];
    tb_top.u_host.bus_take();
    drives_before = tb_top.u_fmon.drives_seen;
    for (int pulse = 0; pulse < 4; pulse++) begin
      tb_top.u_host.raw_fetch(16'(address + pulse), RAW_GAP_NS, SHORT_PULSE_NS, 1'b0, data);
    end
    expect_no_fetch_drive(drives_before, "PSEN pulses shorter than min_strobe");
    // A served fetch with a short high glitch in its PSEN low.
    tb_top.u_host.raw_ale(8'(address >> 8), 8'(address + 4), LONG_PULSE_NS);
    tb_top.u_host.set_psen(1'b0);
    #(RAW_PSEN_NS / 2.0);
    tb_top.u_host.set_psen(1'b1);
    #(SHORT_PULSE_NS);
    tb_top.u_host.set_psen(1'b0);
    #(RAW_PSEN_NS / 2.0);
    if (tb_top.p0_oe_o !== 1'b1 || tb_top.p0_ad_o !== image[address+4]) begin
      tb_top.fail($sformatf(
                  "PSEN glitch ended the fetch at %04h: p0_oe_o %b p0_ad_o %02h",
                  address + 4,
                  tb_top.p0_oe_o,
                  tb_top.p0_ad_o
                  ));
    end
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
    // PSEN already low when the address loads: not served.
    drives_before = tb_top.u_fmon.drives_seen;
    tb_top.u_host.set_psen(1'b0);
    #(RAW_GAP_NS);
    tb_top.u_host.raw_ale(8'(address >> 8), 8'(address + 5), LONG_PULSE_NS);
    #(RAW_PSEN_NS);
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
    expect_no_fetch_drive(drives_before, "PSEN low at the address load");
    // Two PSEN pulses after one ALE: the first is served, the second is not.
    served_before = tb_top.u_fmon.fetches_served;
    raw_fetch_expect(address + 6, RAW_PSEN_NS, image[address+6], "first PSEN after one ALE");
    #(RAW_GAP_NS);
    drives_before = tb_top.u_fmon.drives_seen;
    tb_top.u_host.set_psen(1'b0);
    #(RAW_PSEN_NS);
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
    expect_no_fetch_drive(drives_before, "second PSEN after one ALE");
    // An ALE falling during a fetch ends it; the next PSEN serves the new address.
    tb_top.u_host.raw_ale(8'(address >> 8), 8'(address + 7), LONG_PULSE_NS);
    tb_top.u_host.set_psen(1'b0);
    #(RAW_PSEN_NS);
    tb_top.u_host.set_ale(1'b1);
    #(LONG_PULSE_NS);
    tb_top.u_host.set_ale(1'b0);
    #(RAW_PSEN_NS);
    tb_top.u_host.set_psen(1'b1);
    #(RAW_GAP_NS);
    raw_fetch_expect(address + 8, RAW_PSEN_NS, image[address+8], "fetch after the ALE in a fetch");
    expect_progress(served_before, tb_top.u_fmon.fetches_served, "served raw fetches");
    tb_top.u_host.bus_give();
  endtask

  // Fetches outside the window with EN = 1 and in it with EN = 0: no drive.
  task automatic t_bad_fetch_outside();
    longint unsigned drives_before;
    watchdog_mc(3000);
    park_in_first_region();
    load_regions();
    write_reg(OFS_PMCTL, EN);
    tb_top.u_host.bus_take();
    drives_before = tb_top.u_fmon.drives_seen;
    raw_fetch_expect(W_FIRST - 1, RAW_PSEN_NS, tb_top.u_host.program_byte(16'(W_FIRST - 1)),
                     "fetch below the window");
    raw_fetch_expect(W_LAST + 1, RAW_PSEN_NS, tb_top.u_host.program_byte(16'(W_LAST + 1)),
                     "fetch above the window");
    expect_no_fetch_drive(drives_before, "fetches outside the window");
    tb_top.u_host.bus_give();
    write_reg(OFS_PMCTL, 8'h00);
    tb_top.u_host.bus_take();
    drives_before = tb_top.u_fmon.drives_seen;
    raw_fetch_expect(W_FIRST, RAW_PSEN_NS, 8'hFF, "window fetch with EN = 0");
    raw_fetch_expect(W_LAST, RAW_PSEN_NS, 8'hFF, "window fetch with EN = 0");
    expect_no_fetch_drive(drives_before, "window fetches with EN = 0");
    tb_top.u_host.bus_give();
  endtask

  // ------------------------------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------------------------------
  task automatic run_built(input string name, output bit found);
    found   = 1'b1;
    pointer = 16'h0000;
    image.delete();
    case (name)
      "pmem_absent":
      fork
        tb_top.fail("pmem_absent needs a configuration without the emulator");
      join
      "pmem_load":
      fork
        t_load();
      join
      "pmem_edges":
      fork
        t_edges();
      join
      "pmem_mix":
      fork
        t_mix();
      join
      "pmem_write_protect":
      fork
        t_write_protect();
      join
      "pmem_host_rst":
      fork
        t_host_rst();
      join
      "pmem_por":
      fork
        t_por();
      join
      "pmem_selftest":
      fork
        t_selftest();
      join
      "pmem_selftest_fault":
      fork
        t_selftest_fault();
      join
      "pmem_bad_selftest_start":
      fork
        t_bad_selftest_start();
      join
      "pmem_bad_psen_rdwr":
      fork
        t_bad_psen_rdwr();
      join
      "pmem_bad_psen_short":
      fork
        t_bad_psen_short();
      join
      "pmem_bad_fetch_outside":
      fork
        t_bad_fetch_outside();
      join
      default: found = 1'b0;
    endcase
    expect_written_words_only();
  endtask

  function automatic bit known(input string name);
    return name inside {"pmem_absent", "pmem_load", "pmem_edges", "pmem_mix",
        "pmem_write_protect", "pmem_host_rst", "pmem_por", "pmem_selftest",
        "pmem_selftest_fault", "pmem_bad_selftest_start", "pmem_bad_psen_rdwr",
        "pmem_bad_psen_short", "pmem_bad_fetch_outside"};
  endfunction

  // Without the emulator every test of the list checks that it is absent.
  task automatic run(input string name, output bit found);
    found = 1'b0;
    if (!known(name)) return;
    if (BUILT) begin
      run_built(name, found);
    end else begin
      found = 1'b1;
      fork
        t_absent();
      join
    end
  endtask

endmodule
