// brio_pmem: program-memory emulator: registers 80h-89h, loader with its read buffer, March C-
// self-test, the one-port arbiter and the access register that drives the SRAM banks' pins
// (power-on domain), and the fetch path to the bus front end (core domain). An access presented
// in cycle c is on the pins in c + 1; a read's byte is taken at the second edge after that.
module brio_pmem #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT,
    parameter type sfr_req_t = brio_pkg::brio_sfr_req_t,
    parameter type sfr_rsp_t = brio_pkg::brio_sfr_rsp_t,
    parameter type fetch_bus_t = brio_pkg::brio_fetch_bus_t,
    parameter type fetch_rsp_t = brio_pkg::brio_fetch_rsp_t
) (
    input  logic       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions' disable iff also reads the reset
    input  logic       rst_ni,       // power-on reset: registers, loader, self-test
    /* verilator lint_on SYNCASYNCNET */
    input  logic       core_rst_ni,  // core reset: the fetch path
    input  sfr_req_t   sfr_req_i,
    output sfr_rsp_t   sfr_rsp_o,
    input  fetch_bus_t fetch_bus_i,
    output fetch_rsp_t fetch_rsp_o
);
  import brio_pkg::*;

  localparam int unsigned BANKS = CFG.pmem.banks;
  localparam int unsigned BASE = 32'(CFG.pmem.base);
  localparam int unsigned WORD_WIDTH = PMEM_BANK_ADDR_WIDTH;
  localparam int unsigned BANK_WIDTH = 2;  // PMTFAH's BANK field; enough for the largest window
  localparam logic [BANK_WIDTH-1:0] BANK_FIRST = '0;
  localparam logic [WORD_WIDTH-1:0] WORD_FIRST = '0;

  // Register reset values and read fields.
  localparam logic [15:0] POINTER_RESET = 16'h0000;
  localparam logic [15:0] POINTER_STEP = 16'h0001;
  localparam logic [7:0] BUFFER_RESET = 8'h00;
  localparam logic [7:0] DATA_NONE = 8'h00;
  localparam logic [7:0] READ_NONE = 8'h00;
  localparam int unsigned PMTFAH_BANK_LSB = 4;  // BANK above word address A11..8
  localparam int unsigned ELEMENT_WIDTH = PMTFEL_ELEMENT_WIDTH;

  // ---------------------------------------------------------------------------------------
  // Configuration checks
  // ---------------------------------------------------------------------------------------
  if (!(BANKS inside {0, 1, 2, 4})) begin : g_bad_banks
    $error("brio_pmem: CFG.pmem.banks is %0d, the legal values are 0, 1, 2 and 4", BANKS);
  end
  if (BANKS == 0) begin : g_no_banks
    $error("brio_pmem: CFG.pmem.banks is 0, which builds no emulator, so the top leaves it out");
  end
  if (BASE + BANKS > PMEM_WINDOWS) begin : g_bad_window
    $error(
        "brio_pmem: CFG.pmem.base + CFG.pmem.banks is %0d, the legal range is 1 to %0d",
        BASE + BANKS,
        PMEM_WINDOWS
    );
  end

  // The window as one bit per 4 KiB block of code space, the same constant as the fetch unit's.
  localparam logic [PMEM_WINDOWS-1:0] WINDOW_BLOCKS = pmem_window_blocks(CFG);

  // block is A15..12 of a code address.
  function automatic logic in_window(input logic [3:0] block);
    return WINDOW_BLOCKS[block];
  endfunction

  function automatic logic [BANK_WIDTH-1:0] bank_of(input logic [3:0] block);
    return BANK_WIDTH'(block - 4'(BASE));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Host access decode
  // ---------------------------------------------------------------------------------------
  logic write_pmctl;
  logic write_pmptrl;
  logic write_pmptrh;
  logic write_pmdata;
  logic write_pmtctl;
  logic read_done_pmdata;

  always_comb begin
    write_pmctl  = 1'b0;
    write_pmptrl = 1'b0;
    write_pmptrh = 1'b0;
    write_pmdata = 1'b0;
    write_pmtctl = 1'b0;
    if (sfr_req_i.write) begin
      case (sfr_req_i.offset)
        OFS_PMCTL:  write_pmctl = 1'b1;
        OFS_PMPTRL: write_pmptrl = 1'b1;
        OFS_PMPTRH: write_pmptrh = 1'b1;
        OFS_PMDATA: write_pmdata = 1'b1;
        OFS_PMTCTL: write_pmtctl = 1'b1;
        default:    ;
      endcase
    end
  end

  assign read_done_pmdata = sfr_req_i.read_done && (sfr_req_i.offset == OFS_PMDATA);

  // ---------------------------------------------------------------------------------------
  // PMCTL and the self-test start
  // ---------------------------------------------------------------------------------------
  logic en_q;
  logic wp_q;
  logic busy;
  logic en_write_one;
  logic start_write;
  logic start_accept;
  logic refused_q;

  // A write of EN = 1 while BUSY leaves EN at 0; the rest of the write takes effect.
  assign en_write_one = write_pmctl && sfr_req_i.write_data[PMCTL_EN] && !busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
      wp_q <= 1'b0;
    end else if (write_pmctl) begin
      en_q <= en_write_one;
      wp_q <= sfr_req_i.write_data[PMCTL_WP];
    end
  end

  assign start_write  = write_pmtctl && sfr_req_i.write_data[PMTCTL_START];
  assign start_accept = start_write && !en_q && !wp_q && !busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (start_write) begin
      refused_q <= !start_accept;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Loader: pointer and data port. An access is served with the pointer in the window and
  // BUSY = 0 (and WP = 0 for a write), as the registers hold them at write commit or at read
  // acceptance; the read's increment waits for its read done.
  // ---------------------------------------------------------------------------------------
  logic [15:0] pointer_q;
  logic        pointer_in_window;
  logic        rd_high_prev_q;
  logic        read_served_q;
  logic        data_write_served;
  logic        data_read_served;
  logic        pointer_increment;

  assign pointer_in_window = in_window(pointer_q[15:12]);

  // The bus front end's read-data register follows PMDATA until the cycle of the qualified RD
  // fall, so the served state is sampled up to that same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_high_prev_q <= 1'b1;
      read_served_q  <= 1'b0;
    end else begin
      rd_high_prev_q <= fetch_bus_i.rd_n_q;
      if (rd_high_prev_q) begin
        read_served_q <= pointer_in_window && !busy;
      end
    end
  end

  assign data_write_served = write_pmdata && pointer_in_window && !busy && !wp_q;
  assign data_read_served  = read_done_pmdata && read_served_q;
  assign pointer_increment = data_write_served || data_read_served;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= POINTER_RESET;
    end else if (write_pmptrl) begin
      pointer_q[7:0] <= sfr_req_i.write_data;
    end else if (write_pmptrh) begin
      pointer_q[15:8] <= sfr_req_i.write_data;
    end else if (pointer_increment) begin
      pointer_q <= pointer_q + POINTER_STEP;
    end
  end

  // A served data-port write waits here, with the old pointer's bank and word, until the
  // arbiter presents it.
  logic                  write_pending_q;
  logic [BANK_WIDTH-1:0] write_bank_q;
  logic [WORD_WIDTH-1:0] write_word_q;
  logic [           7:0] write_data_q;
  logic                  write_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pending_q <= 1'b0;
    end else if (data_write_served) begin
      write_pending_q <= 1'b1;
    end else if (write_grant) begin
      write_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_bank_q <= BANK_FIRST;
      write_word_q <= WORD_FIRST;
      write_data_q <= DATA_NONE;
    end else if (data_write_served) begin
      write_bank_q <= bank_of(pointer_q[15:12]);
      write_word_q <= pointer_q[WORD_WIDTH-1:0];
      write_data_q <= sfr_req_i.write_data;
    end
  end

  // The read buffer is refilled by a prefetch after every pointer change and after the
  // self-test (pending through BUSY); it resets pending, so it fills once after power-on. A
  // prefetch with the pointer outside the window is dropped. Every other requester is idle
  // in reset; the pending prefetch waits for the first cycle after it, so that it is on the
  // pins in cycle 2 and no bank sees an access while rst_ni holds or at its release edge.
  logic prefetch_pending_q;
  logic prefetch_grant;
  logic prefetch_set;
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign prefetch_set = write_pmptrl || write_pmptrh || pointer_increment || busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_pending_q <= 1'b1;
    end else begin
      prefetch_pending_q <= prefetch_set
                         || (prefetch_pending_q && pointer_in_window && !prefetch_grant);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fetch path (core domain)
  // ---------------------------------------------------------------------------------------
  logic        fetch_req;
  logic [15:0] fetch_addr;
  logic [ 7:0] sram_rdata;

  brio_pmem_fetch #(
      .CFG        (CFG),
      .fetch_bus_t(fetch_bus_t),
      .fetch_rsp_t(fetch_rsp_t)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_ni),
      .fetch_bus_i (fetch_bus_i),
      .fetch_en_i  (en_q),
      .fetch_req_o (fetch_req),
      .fetch_addr_o(fetch_addr),
      .sram_rdata_i(sram_rdata),
      .fetch_rsp_o (fetch_rsp_o)
  );

  // ---------------------------------------------------------------------------------------
  // Self-test
  // ---------------------------------------------------------------------------------------
  logic                     march_req;
  logic                     march_we;
  logic [   WORD_WIDTH+1:0] march_addr;
  logic [              7:0] march_wdata;
  logic                     test_done;
  logic                     test_fail;
  logic [   BANK_WIDTH-1:0] fail_bank;
  logic [   WORD_WIDTH-1:0] fail_word;
  logic [ELEMENT_WIDTH-1:0] fail_element;
  logic [              7:0] fail_data;

  brio_pmem_march #(
      .CFG(CFG)
  ) u_march (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_accept),
      .busy_o        (busy),
      .done_o        (test_done),
      .fail_o        (test_fail),
      .fail_bank_o   (fail_bank),
      .fail_word_o   (fail_word),
      .fail_element_o(fail_element),
      .fail_data_o   (fail_data),
      .req_o         (march_req),
      .we_o          (march_we),
      .addr_o        (march_addr),
      .wdata_o       (march_wdata),
      .rdata_i       (sram_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Port arbiter: fetch > self-test > host write > prefetch, one access presented a cycle
  // over all banks, and none in the cycle after a read is presented. A prefetch also keeps
  // out of the cycle before a possible fetch: with EN = 1 it goes only while ALE's qualified
  // level is low, since a qualified ALE fall in the next cycle needs that level high now.
  // Every rule is stated for the presenting cycle; the access register delays every access
  // by the same one cycle, so the rules hold at the pins too.
  // ---------------------------------------------------------------------------------------
  logic                  read_prev_q;
  logic                  access_valid;
  logic                  access_we;
  logic [BANK_WIDTH-1:0] access_bank;
  logic [WORD_WIDTH-1:0] access_word;
  logic [           7:0] access_wdata;
  logic [BANK_WIDTH-1:0] fetch_bank;

  assign fetch_bank = bank_of(fetch_addr[15:12]);

  // A start committing now makes M0 write in the next cycle, which must not be the idle
  // cycle of a read, so a start also holds the host write and the prefetch back.
  assign write_grant = write_pending_q && !busy && !start_accept && !fetch_req && !read_prev_q;
  assign prefetch_grant = prefetch_pending_q && out_of_reset_q && pointer_in_window && !busy
                       && !start_accept && !fetch_req && !read_prev_q && !write_pending_q
                       && ((!en_q && !en_write_one) || !fetch_bus_i.ale_q);

  always_comb begin
    access_valid = 1'b0;
    access_we    = 1'b0;
    access_bank  = BANK_FIRST;
    access_word  = WORD_FIRST;
    access_wdata = DATA_NONE;
    if (fetch_req) begin
      access_valid = 1'b1;
      access_bank  = fetch_bank;
      access_word  = fetch_addr[WORD_WIDTH-1:0];
    end else if (march_req) begin
      access_valid = 1'b1;
      access_we    = march_we;
      access_bank  = march_addr[WORD_WIDTH+:BANK_WIDTH];
      access_word  = march_addr[WORD_WIDTH-1:0];
      access_wdata = march_wdata;
    end else if (write_grant) begin
      access_valid = 1'b1;
      access_we    = 1'b1;
      access_bank  = write_bank_q;
      access_word  = write_word_q;
      access_wdata = write_data_q;
    end else if (prefetch_grant) begin
      access_valid = 1'b1;
      access_bank  = bank_of(pointer_q[15:12]);
      access_word  = pointer_q[WORD_WIDTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Access register: the only source of the macro pins
  // ---------------------------------------------------------------------------------------
  // The arbiter's choice is combinational from flops that rst_ni clears asynchronously, each
  // over its own untimed path; driven straight to the pins, it would pass through mixtures
  // of the requesters between two edges and could write a word of another bank or address.
  // The request flop takes the power-on reset. The write, bank, word and data fields have
  // no reset, the exception that the Program-memory emulator chapter states in its Access
  // register section, for this reason: a reset must not move a macro's address or data
  // between edges. They change only at an edge with a presented access and matter only while
  // the request flop is 1, which reset clears, so nothing relies on their initial value. A
  // reset asserting between edges can then only lower A_MEN, A_WEN and A_REN, and the only
  // access it can cut is the one on the pins in that cycle.
  logic                  access_req_q;
  logic                  access_we_q;
  logic [BANK_WIDTH-1:0] access_bank_q;
  logic [WORD_WIDTH-1:0] access_word_q;
  logic [           7:0] access_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_req_q <= 1'b0;
    end else begin
      access_req_q <= access_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_valid) begin
      access_we_q    <= access_we;
      access_bank_q  <= access_bank;
      access_word_q  <= access_word;
      access_wdata_q <= access_wdata;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Banks, the read bank register and the two-cycle capture of the read buffer
  // ---------------------------------------------------------------------------------------
  // A prefetch presented in c is on the pins in c + 1 (prefetch_pins_q), has its idle cycle
  // in c + 2 (prefetch_idle_q) and is captured at the end of c + 3 (prefetch_take_q).
  logic [PMEM_BANKS_MAX-1:0] bank_req;
  logic [               7:0] bank_rdata      [PMEM_BANKS_MAX];
  logic [    BANK_WIDTH-1:0] read_bank_q;
  logic                      prefetch_pins_q;
  logic                      prefetch_idle_q;
  logic                      prefetch_take_q;
  logic [               7:0] buffer_q;

  for (genvar bank = 0; bank < PMEM_BANKS_MAX; bank++) begin : g_bank
    assign bank_req[bank] = access_req_q && (access_bank_q == BANK_WIDTH'(bank));
    if (bank < BANKS) begin : g_built
      brio_sram_1p u_sram (
          .clk_i  (clk_i),
          .req_i  (bank_req[bank]),
          .we_i   (access_we_q),
          .addr_i (access_word_q),
          .wdata_i(access_wdata_q),
          .rdata_o(bank_rdata[bank])
      );
    end else begin : g_absent
      assign bank_rdata[bank] = DATA_NONE;
    end
  end

  // read_prev_q marks the cycle after a presented read, in which the arbiter presents nothing.
  // The read bank register loads at every read's access edge, from the access register; the
  // next read's access edge is two edges later at the earliest, so it still selects the right
  // A_DOUT at the capture.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_prev_q <= 1'b0;
      read_bank_q <= BANK_FIRST;
    end else begin
      read_prev_q <= access_valid && !access_we;
      if (access_req_q && !access_we_q) begin
        read_bank_q <= access_bank_q;
      end
    end
  end

  assign sram_rdata = bank_rdata[read_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_pins_q <= 1'b0;
      prefetch_idle_q <= 1'b0;
      prefetch_take_q <= 1'b0;
    end else begin
      prefetch_pins_q <= prefetch_grant;
      prefetch_idle_q <= prefetch_pins_q;
      prefetch_take_q <= prefetch_idle_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= BUFFER_RESET;
    end else if (prefetch_take_q) begin
      buffer_q <= sram_rdata;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------
  logic [7:0] pmctl_read;
  logic [7:0] pmdata_read;
  logic [7:0] pmtstat_read;
  logic [7:0] pmtfah_read;
  logic [7:0] pmtfel_read;

  always_comb begin
    pmctl_read                               = READ_NONE;
    pmctl_read[PMCTL_EN]                     = en_q;
    pmctl_read[PMCTL_WP]                     = wp_q;
    pmtstat_read                             = READ_NONE;
    pmtstat_read[PMTSTAT_BUSY]               = busy;
    pmtstat_read[PMTSTAT_DONE]               = test_done;
    pmtstat_read[PMTSTAT_FAIL]               = test_fail;
    pmtstat_read[PMTSTAT_REFUSED]            = refused_q;
    pmtfah_read                              = READ_NONE;
    pmtfah_read[PMTFAH_BANK_LSB+:BANK_WIDTH] = fail_bank;
    pmtfah_read[PMTFAH_BANK_LSB-1:0]         = fail_word[WORD_WIDTH-1:8];
    pmtfel_read                              = READ_NONE;
    pmtfel_read[ELEMENT_WIDTH-1:0]           = fail_element;
  end

  assign pmdata_read = (pointer_in_window && !busy) ? buffer_q : READ_UNUSED;

  always_comb begin
    sfr_rsp_o           = '0;
    sfr_rsp_o.hit       = 1'b1;
    sfr_rsp_o.read_data = READ_NONE;
    case (sfr_req_i.offset)
      OFS_PMCTL:   sfr_rsp_o.read_data = pmctl_read;
      OFS_PMPTRL:  sfr_rsp_o.read_data = pointer_q[7:0];
      OFS_PMPTRH:  sfr_rsp_o.read_data = pointer_q[15:8];
      OFS_PMDATA:  sfr_rsp_o.read_data = pmdata_read;
      OFS_PMTCTL:  sfr_rsp_o.read_data = READ_NONE;
      OFS_PMTSTAT: sfr_rsp_o.read_data = pmtstat_read;
      OFS_PMTFAL:  sfr_rsp_o.read_data = fail_word[7:0];
      OFS_PMTFAH:  sfr_rsp_o.read_data = pmtfah_read;
      OFS_PMTFEL:  sfr_rsp_o.read_data = pmtfel_read;
      OFS_PMTFDAT: sfr_rsp_o.read_data = fail_data;
      default:     sfr_rsp_o.hit = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Assertions: the port arbiter's bounds and the loader's invariants
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned WRITE_WAIT_MAX = 2;  // presented by W + 3: waiting 0, 1 or 2 cycles

  int unsigned write_wait_q;  // assertion-only: cycles a host write has waited so far
  logic        any_pointer_write;
  logic        fetch_in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q <= 0;
    end else if (!write_pending_q || write_grant) begin
      write_wait_q <= 0;
    end else begin
      write_wait_q <= write_wait_q + 1;
    end
  end

  assign any_pointer_write = write_pmptrl || write_pmptrh;
  assign fetch_in_window   = in_window(fetch_addr[15:12]);

  // A fetch read is presented in every cycle L with a request, never in a read's idle cycle,
  // and only with EN = 1 and an address in the window.
  a_fetch_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_req |-> access_valid && !access_we && (access_bank == fetch_bank)
    && (access_word == fetch_addr[WORD_WIDTH-1:0]));
  a_fetch_not_in_idle_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_req |-> !read_prev_q);
  a_fetch_enabled_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_req |-> en_q && fetch_in_window);

  // While BUSY only the self-test presents accesses, and no fetch is requested.
  a_busy_no_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> !fetch_req);
  a_busy_only_self_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy && access_valid |-> march_req);
  a_self_test_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) march_req |-> busy);

  // A host write is presented at most 3 cycles after its commit.
  a_write_presented_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_pending_q && (write_wait_q == WRITE_WAIT_MAX) |-> write_grant);
  a_write_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_pending_q |-> write_wait_q <= WRITE_WAIT_MAX);

  // A prefetch is presented as soon as no read, write, fetch or BUSY is in the way, and
  // waits further with EN = 1 only while ALE's qualified level is high.
  a_prefetch_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prefetch_pending_q && out_of_reset_q && pointer_in_window && !busy && !start_accept
    && !read_prev_q && !write_pending_q
    && !fetch_req && ((!en_q && !en_write_one) || !fetch_bus_i.ale_q) |-> prefetch_grant);
  a_prefetch_not_before_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prefetch_grant |=> !fetch_req);

  // At most one host write waits, and no new one commits while one waits.
  a_one_write_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_write_served |-> !write_pending_q);

  // At most one access presented a cycle, in a built bank, and none in the cycle after a
  // presented read; on the pins, at most one bank's request a cycle and a whole cycle with no
  // request on any bank after a read.
  a_one_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fetch_req, march_req, write_grant, prefetch_grant}
  ));
  a_access_in_built_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access_valid |-> 32'(access_bank) < BANKS);
  a_idle_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_prev_q |-> !access_valid);
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_req));
  a_idle_after_read_at_pins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access_req_q && !access_we_q |=> !access_req_q);

  // The macro pins are the access register's: a bank's request in cycle c + 1 is the access
  // presented for that bank in cycle c, with its write, word and data. The cycle after a
  // reset (out_of_reset_q low) has no request, whatever was presented before the reset.
  for (genvar bank = 0; bank < PMEM_BANKS_MAX; bank++) begin : g_pin_check
    a_pin_request_presented :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset_q |-> bank_req[bank] == $past(
        access_valid && (access_bank == BANK_WIDTH'(bank))
    ));
    a_pin_fields_presented :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_req[bank] |-> {access_we_q, access_word_q, access_wdata_q} == $past(
        {access_we, access_word, access_wdata}
    ));
  end
  // Nothing is presented in the first cycle out of reset, so no bank sees an access at the
  // release edge or in the cycle after it.
  a_no_access_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_of_reset_q |-> !access_valid);

  // The fields without reset change only at an edge with a presented access; no disable:
  // they hold through a reset as well.
  a_pin_fields_only_with_access :
  assert property (@(posedge clk_i) !access_valid |=> $stable(
      {access_we_q, access_bank_q, access_word_q, access_wdata_q}
  ));

  // The pointer changes only at a pointer write or a served data-port access.
  a_pointer_changes_by_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !any_pointer_write && !pointer_increment |=> $stable(
      pointer_q
  ));
  a_increment_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pointer_increment |-> pointer_in_window && !busy);

  // BUSY only while EN = 0.
  a_busy_en_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> !en_q);

  // The buffer loads only at the capture of its own prefetch.
  a_buffer_by_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !prefetch_take_q |=> $stable(buffer_q));
`endif

endmodule
