// ref_pmem: reference of the program-memory emulator and the identification registers, written
// from the Program-memory emulator chapter. The caller applies one clk_i cycle with step(): the
// SFR request and fetch bus of that cycle as the unit sees them; the registers, loader, port
// arbiter, access register, self-test, SRAM image and fetch state machine then hold their values
// for the next. An access presented in cycle c is on the macro pins in c + 1.
module ref_pmem #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT
);
  import brio_pkg::*;

  localparam bit BUILT = pmem_built(CFG);
  localparam bit IDENT = ident_built(CFG);
  localparam int BANKS = int'(CFG.pmem.banks);
  localparam int BASE = int'(CFG.pmem.base);
  localparam int BANK_WORDS = int'(PMEM_BANK_WORDS);
  localparam int WORDS = BANKS * BANK_WORDS;  // N of the March C- schedule
  localparam int TEST_CYCLES = 15 * WORDS + 2;  // BUSY high: S + 1 .. S + 15N + 2
  // A read presented in c is on the pins in c + 1, taken at its end, and captured (a prefetch)
  // or compared (the self-test) in c + 3.
  localparam int COMPARE_DELAY = 3;
  localparam logic [7:0] BACKGROUND_0 = 8'h00;
  localparam logic [7:0] BACKGROUND_1 = 8'hFF;
  localparam logic [7:0] FETCH_DATA_RESET = 8'hFF;
  localparam logic [7:0] OFS_PMEM_LAST = OFS_PMTFDAT;

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_WAIT1,
    FETCH_WAIT2,
    FETCH_WAIT3,
    FETCH_READY,
    FETCH_DRIVE
  } fetch_state_t;

  typedef enum logic [1:0] {
    ACCESS_FETCH,
    ACCESS_SELFTEST,
    ACCESS_HOST_WRITE,
    ACCESS_PREFETCH
  } access_kind_t;

  // One SRAM access presented in a cycle: the window word a = bank x 4096 + word.
  typedef struct {
    bit           valid;
    bit           write;
    int           word;
    logic [7:0]   data;   // write data, or the byte a read takes at its access edge
    bit           known;  // a read's byte is defined (written since power-on)
    access_kind_t kind;
  } access_t;

  localparam access_t ACCESS_NONE = '{
      valid: 1'b0,
      write: 1'b0,
      word: 0,
      data: '0,
      known: 1'b0,
      kind: ACCESS_FETCH
  };

  // A self-test read waiting for its compare.
  typedef struct {
    longint     compare_cycle;
    int         word;
    logic [7:0] expected;
    logic [2:0] element;
    logic [7:0] data;
  } test_read_t;

  // ------------------------------------------------------------------------------------------
  // State. Power-on domain: registers, loader, arbiter, self-test. Core domain: the fetch path.
  // The SRAM image keeps its contents across both resets; a word is undefined until written.
  // ------------------------------------------------------------------------------------------
  bit en;
  bit wp;
  logic [15:0] pointer;
  logic [7:0] buffer;
  bit buffer_known;
  bit prefetch_pending;
  longint capture_cycle[$];  // prefetch captures in flight, at the end of these cycles
  logic [7:0] capture_data[$];
  bit capture_known[$];
  bit write_waiting;
  int write_word;
  logic [7:0] write_data;
  longint write_commit_cycle;
  bit read_previous;  // a read was presented in the previous cycle
  bit read_accept_served;  // the latest accepted read would be served
  bit rd_q_previous;
  bit busy;
  bit done;
  bit fail;
  bit refused;
  logic [7:0] fail_word_low;
  logic [7:0] fail_word_high;  // {00, BANK[1:0], word A11..8}
  logic [2:0] fail_element;
  logic [7:0] fail_data;
  longint test_start_cycle;  // S of the running or last test
  test_read_t test_reads[$];
  logic [7:0] image[int];  // window word -> byte, present once written

  fetch_state_t fetch_state;
  logic [7:0] fetch_data;
  bit fetch_data_known;
  logic [7:0] fetch_byte;  // the byte the fetch read of cycle L took
  bit fetch_byte_known;

  // Stuck-at faults declared by the bench (the SRAM model's hook holds the same ones).
  int fault_word[$];
  int fault_bit[$];
  logic fault_value[$];

  // Observations for the benches, in cycles counted from the first cycle out of power-on reset.
  longint cycle;
  bit por_active;
  access_t last_access;  // the access presented in the cycle step() applied last
  longint last_access_cycle;
  // The access register: the access on the macro pins in the cycle after the latest step(), the
  // one presented in the cycle that step() applied. rst_ni clears its request at once.
  access_t pin_access;
  longint last_write_presented;  // the latest host write: commit and presentation
  longint last_write_commit;
  longint tests_started;
  longint tests_refused;
  longint tests_ended;
  longint fetch_requests;
  longint prefetches;
  longint prefetches_dropped;
  longint host_writes;
  longint served_reads;
  longint model_errors;  // an arbiter bound the model itself broke

  // ------------------------------------------------------------------------------------------
  // Window and image
  // ------------------------------------------------------------------------------------------
  function automatic bit in_window(input logic [15:0] address);
    int window;
    window = int'(address[15:12]);
    return BUILT && window >= BASE && window < BASE + BANKS;
  endfunction

  // The window word of a code address in the window: bank A15..12 - base, word A11..0.
  function automatic int window_word(input logic [15:0] address);
    return (int'(address[15:12]) - BASE) * BANK_WORDS + int'(address[11:0]);
  endfunction

  // The byte a read of window word takes, stuck-at faults applied; known = 0 where the word
  // has not been written since power-on.
  function automatic logic [7:0] word_byte(input int word, output bit known);
    logic [7:0] data;
    known = image.exists(word);
    data  = known ? image[word] : 8'h00;
    foreach (fault_word[fault_index]) begin
      if (fault_word[fault_index] == word) data[fault_bit[fault_index]] = fault_value[fault_index];
    end
    return data;
  endfunction

  // The model's SRAM copy at a code address; FFh outside the window.
  function automatic logic [7:0] code_byte(input logic [15:0] address);
    bit known;
    if (!in_window(address)) return READ_UNUSED;
    return word_byte(window_word(address), known);
  endfunction

  // 1 where code_byte(address) is defined: in the window and written since power-on.
  function automatic bit code_known(input logic [15:0] address);
    bit known;
    if (!in_window(address)) return 1'b0;
    void'(word_byte(window_word(address), known));
    return known;
  endfunction

  function automatic bit fetch_enabled();
    return en;
  endfunction

  function automatic bit selftest_busy();
    return busy;
  endfunction

  // A stuck-at fault at window word `word` (bank word / 4096, word mod 4096), bit bit_index.
  task automatic declare_stuck_at(input int word, input int bit_index, input logic value);
    fault_word.push_back(word);
    fault_bit.push_back(bit_index);
    fault_value.push_back(value);
  endtask

  task automatic clear_faults();
    fault_word.delete();
    fault_bit.delete();
    fault_value.delete();
  endtask

  // ------------------------------------------------------------------------------------------
  // Register interface: 80h-89h with the emulator built, F8h-FFh with the identification
  // registers built. Returns 0 (data FFh) for every other offset.
  // ------------------------------------------------------------------------------------------
  function automatic bit takes(input logic [7:0] offset);
    if (BUILT && offset >= OFS_PMCTL && offset <= OFS_PMEM_LAST) return 1'b1;
    return IDENT && offset >= OFS_IDBLK;
  endfunction

  function automatic logic [7:0] ident_value(input logic [7:0] offset);
    case (offset)
      OFS_IDBLK: return ID_BLOCK;
      OFS_IDREL: return ID_RELEASE;
      OFS_IDCORE: return {1'b0, CFG.has_uart, CFG.has_t2, CFG.has_t01, CFG.port_en[3:0]};
      OFS_IDEXT: return {4'd0, CFG.portx.pcint, CFG.portx.modes, BUILT, CFG.rstsup.built};
      OFS_IDPMEM: return {CFG.pmem.base, 4'(CFG.pmem.banks)};
      OFS_IDBUS: return {4'(CFG.min_strobe), 4'(CFG.sync_stages)};
      OFS_IDPORT: return {4'd0, CFG.port_en[7:4]};
      default: return 8'h00;  // FFh: reserved
    endcase
  endfunction

  // PMDATA: the buffer, FFh while BUSY or with the pointer outside the window. data_known = 0
  // where the buffer holds a byte never written since power-on.
  function automatic bit read_full(input logic [7:0] offset, output logic [7:0] data,
                                   output bit data_known);
    data = READ_UNUSED;
    data_known = 1'b1;
    if (!takes(offset)) return 1'b0;
    case (offset)
      OFS_PMCTL: data = {6'd0, wp, en};
      OFS_PMPTRL: data = pointer[7:0];
      OFS_PMPTRH: data = pointer[15:8];
      OFS_PMDATA: begin
        if (busy || !in_window(pointer)) begin
          data = READ_UNUSED;
        end else begin
          data = buffer;
          data_known = buffer_known;
        end
      end
      OFS_PMTCTL: data = 8'h00;
      OFS_PMTSTAT: data = {4'd0, refused, fail, done, busy};
      OFS_PMTFAL: data = fail_word_low;
      OFS_PMTFAH: data = fail_word_high;
      OFS_PMTFEL: data = {5'd0, fail_element};
      OFS_PMTFDAT: data = fail_data;
      default: data = ident_value(offset);
    endcase
    return 1'b1;
  endfunction

  function automatic bit read(input logic [7:0] offset, output logic [7:0] data);
    bit data_known;
    return read_full(offset, data, data_known);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------
  // Core reset: the fetch path only; a fetch is cut at once.
  task automatic core_reset();
    fetch_state = FETCH_IDLE;
    fetch_data = FETCH_DATA_RESET;
    fetch_data_known = 1'b1;
  endtask

  // The self-test's access of step k (k = cycle - S), none where the schedule holds an idle
  // cycle: M0 w0 up; M1 r0,w1 up; M2 r1,w0 up; M3 r0,w1 down; M4 r1,w0 down; M5 r0 up.
  function automatic bit test_access(input int step, output bit write, output int word,
                                     output logic [7:0] data, output logic [2:0] element);
    int element_step;
    int index;
    int slot;
    write = 1'b0;
    word = 0;
    data = BACKGROUND_0;
    element = 3'd0;
    if (step >= 1 && step <= WORDS) begin
      write = 1'b1;
      word  = step - 1;
      return 1'b1;
    end
    if (step > WORDS && step <= 13 * WORDS) begin
      element = 3'(1 + (step - WORDS - 1) / (3 * WORDS));
      element_step = (step - WORDS - 1) % (3 * WORDS);
      index = element_step / 3;
      slot = element_step % 3;
      word = (element >= 3'd3) ? WORDS - 1 - index : index;
      // r0 in M1 and M3, r1 in M2 and M4; each element writes the complement of what it reads
      data = element[0] ? BACKGROUND_0 : BACKGROUND_1;
      if (slot == 0) return 1'b1;
      if (slot == 2) begin
        write = 1'b1;
        data  = ~data;
        return 1'b1;
      end
      return 1'b0;
    end
    if (step > 13 * WORDS && step <= 15 * WORDS) begin
      element = 3'd5;
      element_step = step - 13 * WORDS - 1;
      word = element_step / 2;
      return element_step % 2 == 0;
    end
    return 1'b0;
  endfunction

  // Power-on reset, asynchronous: the registers at once. A write on the macro pins in this cycle
  // (presented in the previous one) may or may not reach the array: its word becomes undefined.
  // No other word can change: a write still waiting or presented in this cycle never reaches the
  // pins (Reset domains; Access register).
  task automatic por_reset();
    if (pin_access.valid && pin_access.write) image.delete(pin_access.word);
    en = 1'b0;
    wp = 1'b0;
    pointer = '0;
    buffer = 8'h00;
    buffer_known = 1'b1;
    prefetch_pending = 1'b1;
    capture_cycle.delete();
    capture_data.delete();
    capture_known.delete();
    write_waiting = 1'b0;
    write_word = 0;
    write_data = '0;
    write_commit_cycle = -1;
    read_previous = 1'b0;
    read_accept_served = 1'b0;
    rd_q_previous = 1'b1;
    busy = 1'b0;
    done = 1'b0;
    fail = 1'b0;
    refused = 1'b0;
    fail_word_low = '0;
    fail_word_high = '0;
    fail_element = '0;
    fail_data = '0;
    test_start_cycle = -1;
    test_reads.delete();
    cycle = 0;
    por_active = 1'b1;
    last_access = ACCESS_NONE;
    last_access_cycle = -1;
    pin_access = last_access;
    core_reset();
  endtask

  initial begin
    pin_access = ACCESS_NONE;
    image.delete();
    clear_faults();
    tests_started = 0;
    tests_refused = 0;
    tests_ended = 0;
    fetch_requests = 0;
    prefetches = 0;
    prefetches_dropped = 0;
    host_writes = 0;
    served_reads = 0;
    model_errors = 0;
    last_write_presented = -1;
    last_write_commit = -1;
    write_waiting = 1'b0;
    busy = 1'b0;
    por_reset();
  end

  function automatic void model_error(input string what);
    model_errors++;
    $error("ref_pmem: cycle %0d: %s", cycle, what);
  endfunction

  // ------------------------------------------------------------------------------------------
  // One clk_i cycle. por_n and core_n are the unit's resets in this cycle (1 = out of reset);
  // req and fetch are its inputs. Every rule reads the state of this cycle; what it changes
  // holds from the next cycle.
  // ------------------------------------------------------------------------------------------
  task automatic step(input bit por_n, input bit core_n, input brio_sfr_req_t req,
                      input brio_fetch_bus_t fetch);
    access_t access;
    bit fetch_request;
    bit en_next;
    bit write_served;
    bit test_write;
    int test_word;
    logic [7:0] test_data;
    logic [2:0] test_element;
    int test_step;
    bit start_now;
    bit host_port_free;
    fetch_state_t fetch_next;

    if (!por_n) begin
      if (!por_active) por_reset();
      if (!core_n) core_reset();
      return;
    end
    por_active = 1'b0;
    if (!core_n) core_reset();

    access  = ACCESS_NONE;
    en_next = en;
    if (req.write && req.offset == OFS_PMCTL && BUILT) en_next = !busy && req.write_data[PMCTL_EN];
    // Host writes and prefetches keep out of cycle 0 (no access in the cycle after the power-on
    // reset's release edge: the reset-pending prefetch goes in cycle 1) and out of the cycle in
    // which an accepted self-test start commits, whose M0 write follows at once.
    start_now = BUILT && req.write && req.offset == OFS_PMTCTL && req.write_data[PMTCTL_START] &&
        !en && !wp && !busy;
    host_port_free = cycle != 0 && !start_now;

    // Port arbiter: fetch, self-test, host write, prefetch (Port arbiter).
    fetch_request = BUILT && core_n && fetch.addr_load && en && in_window(fetch.load_addr) &&
        fetch.psen_n_q && fetch.rd_n_q && fetch.wr_n_q;
    test_step = int'(cycle - test_start_cycle);
    if (fetch_request) begin
      if (read_previous) model_error("fetch read in a read's idle cycle");
      if (busy) model_error("fetch request while BUSY");
      access.valid = 1'b1;
      access.word  = window_word(fetch.load_addr);
      access.data  = word_byte(access.word, access.known);
      access.kind  = ACCESS_FETCH;
      fetch_requests++;
    end else if (busy) begin
      if (test_access(test_step, test_write, test_word, test_data, test_element)) begin
        access.valid = 1'b1;
        access.write = test_write;
        access.word  = test_word;
        access.kind  = ACCESS_SELFTEST;
        if (test_write) begin
          access.data = test_data;
        end else begin
          access.data = word_byte(test_word, access.known);
          test_reads.push_back('{compare_cycle: cycle + longint'(COMPARE_DELAY), word: test_word,
                               expected: test_data, element: test_element, data: access.data});
        end
      end
    end else if (write_waiting && !read_previous && host_port_free) begin
      access.valid  = 1'b1;
      access.write  = 1'b1;
      access.word   = write_word;
      access.data   = write_data;
      access.kind   = ACCESS_HOST_WRITE;
      write_waiting = 1'b0;
      host_writes++;
      last_write_presented = cycle;
      last_write_commit = write_commit_cycle;
      if (cycle - write_commit_cycle > 3) model_error("host write presented over 3 cycles late");
    end else if (prefetch_pending && !in_window(pointer)) begin
      prefetch_pending = 1'b0;
      prefetches_dropped++;
    end else if (prefetch_pending && !read_previous && !write_waiting && host_port_free &&
                 ((!en && !en_next) || !fetch.ale_q)) begin
      access.valid = 1'b1;
      access.word = window_word(pointer);
      access.data = word_byte(access.word, access.known);
      access.kind = ACCESS_PREFETCH;
      prefetch_pending = 1'b0;
      capture_cycle.push_back(cycle + longint'(COMPARE_DELAY));
      capture_data.push_back(access.data);
      capture_known.push_back(access.known);
      prefetches++;
    end
    if (access.valid && read_previous) model_error("an access in a read's idle cycle");

    // The access register takes the access at the end of this cycle; its access edge ends the
    // next. The image takes a write here already: the next cycle's access reaches the array one
    // edge after it, so the order of accesses is kept, and a read takes the byte of every earlier
    // write. A reset in the next cycle undoes it (por_reset).
    if (access.valid && access.write) image[access.word] = access.data;
    last_access = access;
    last_access_cycle = cycle;
    pin_access = access;

    // Fetch state machine (core domain). WAIT1 is L + 1 (the read on the pins), WAIT2 its idle
    // cycle, WAIT3 L + 3, at whose end the fetch data register takes the byte, also when WAIT3 is
    // left in that cycle.
    if (core_n) begin
      fetch_next = fetch_state;
      if (fetch_state == FETCH_WAIT3) begin
        fetch_data = fetch_byte;
        fetch_data_known = fetch_byte_known;
      end
      if (fetch.addr_load) begin
        fetch_next = fetch_request ? FETCH_WAIT1 : FETCH_IDLE;
      end else if (!fetch.rd_n_q || !fetch.wr_n_q || fetch.psen_rise || !en) begin
        fetch_next = FETCH_IDLE;
      end else begin
        case (fetch_state)
          FETCH_WAIT1: fetch_next = FETCH_WAIT2;
          FETCH_WAIT2: fetch_next = FETCH_WAIT3;
          FETCH_WAIT3: fetch_next = FETCH_READY;
          FETCH_READY: if (!fetch.psen_n_q) fetch_next = FETCH_DRIVE;
          default: ;
        endcase
      end
      if (fetch_request) begin
        fetch_byte = access.data;
        fetch_byte_known = access.known;
      end
      fetch_state = fetch_next;
    end

    // Prefetch captures landing at the end of this cycle.
    while (capture_cycle.size() > 0 && capture_cycle[0] <= cycle) begin
      void'(capture_cycle.pop_front());
      buffer = capture_data.pop_front();
      buffer_known = capture_known.pop_front();
    end

    // Self-test compares and end.
    if (busy) begin
      while (test_reads.size() > 0 && test_reads[0].compare_cycle <= cycle) begin
        test_read_t entry;
        entry = test_reads.pop_front();
        if (entry.data != entry.expected && !fail) begin
          fail = 1'b1;
          fail_word_low = 8'(entry.word % BANK_WORDS);
          fail_word_high = {2'b00, 2'(entry.word / BANK_WORDS), 4'((entry.word % BANK_WORDS) >> 8)};
          fail_element = entry.element;
          fail_data = entry.data;
        end
      end
      if (test_step >= TEST_CYCLES) begin
        busy = 1'b0;
        done = 1'b1;
        prefetch_pending = 1'b1;
        tests_ended++;
      end
    end

    // Read acceptance (qualified RD fall with WR and PSEN high) and read done.
    if (!fetch.rd_n_q && rd_q_previous && fetch.wr_n_q && fetch.psen_n_q) begin
      read_accept_served = in_window(pointer) && !busy;
    end
    rd_q_previous = fetch.rd_n_q;
    if (BUILT && req.read_done && req.offset == OFS_PMDATA && read_accept_served) begin
      pointer++;
      prefetch_pending = 1'b1;
      served_reads++;
      read_accept_served = 1'b0;
    end

    // The write that commits in this cycle (W, or S for a start).
    if (BUILT && req.write) begin
      case (req.offset)
        OFS_PMCTL: begin
          wp = req.write_data[PMCTL_WP];
          en = en_next;
        end
        OFS_PMPTRL: begin
          pointer[7:0] = req.write_data;
          prefetch_pending = 1'b1;
        end
        OFS_PMPTRH: begin
          pointer[15:8] = req.write_data;
          prefetch_pending = 1'b1;
        end
        OFS_PMDATA: begin
          write_served = in_window(pointer) && !busy && !wp;
          if (write_served) begin
            if (write_waiting) model_error("a data-port write commits while one waits");
            write_waiting = 1'b1;
            write_word = window_word(pointer);
            write_data = req.write_data;
            write_commit_cycle = cycle;
            pointer++;
            prefetch_pending = 1'b1;
          end
        end
        OFS_PMTCTL: begin
          if (req.write_data[PMTCTL_START]) begin
            if (!en && !wp && !busy) begin
              busy = 1'b1;
              done = 1'b0;
              fail = 1'b0;
              refused = 1'b0;
              fail_word_low = '0;
              fail_word_high = '0;
              fail_element = '0;
              fail_data = '0;
              test_start_cycle = cycle;
              test_reads.delete();
              tests_started++;
            end else begin
              refused = 1'b1;
              tests_refused++;
            end
          end
        end
        default: ;
      endcase
    end

    read_previous = access.valid && !access.write;
    cycle++;
  endtask

  // ------------------------------------------------------------------------------------------
  // Expected fetch response, for the cycle after the latest step()
  // ------------------------------------------------------------------------------------------
  function automatic bit fetch_drive();
    return fetch_state == FETCH_DRIVE;
  endfunction

  function automatic bit fetch_select();
    return fetch_state == FETCH_READY || fetch_state == FETCH_DRIVE;
  endfunction

endmodule
