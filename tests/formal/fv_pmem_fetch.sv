// fv_pmem_fetch: formal harness of brio_pmem_fetch alone. Reset in the first cycle; after it
// the fetch bus, the enable, the SRAM read data and the reset are free, except that the PSEN
// rise marks a rise of PSEN's qualified level, as the bus front end's filter makes it. A
// reference of the chapter's fetch state machine, apart from the unit's, fixes its ports.
module fv_pmem_fetch #(
    parameter int unsigned PMEM_BANKS = 1,
    parameter int unsigned PMEM_BASE  = 0
) (
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions' disable iff also reads the reset
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  brio_pkg::brio_fetch_bus_t        fetch_bus_i,
    input  logic                             fetch_en_i,
    input  logic                      [ 7:0] sram_rdata_i,
    output logic                             fetch_req_o,
    output logic                      [15:0] fetch_addr_o,
    output brio_pkg::brio_fetch_rsp_t        fetch_rsp_o
);
  localparam brio_pkg::brio_pmem_cfg_t PMEM_CFG = '{base: 4'(PMEM_BASE), banks: PMEM_BANKS};
  localparam brio_pkg::brio_cfg_t CFG = '{
      page: brio_pkg::BRIO_CFG_DEFAULT.page,
      port_en: brio_pkg::BRIO_CFG_DEFAULT.port_en,
      has_t01: brio_pkg::BRIO_CFG_DEFAULT.has_t01,
      has_t2: brio_pkg::BRIO_CFG_DEFAULT.has_t2,
      has_uart: brio_pkg::BRIO_CFG_DEFAULT.has_uart,
      sync_stages: brio_pkg::BRIO_CFG_DEFAULT.sync_stages,
      min_strobe: brio_pkg::BRIO_CFG_DEFAULT.min_strobe,
      rstsup: brio_pkg::BRIO_CFG_DEFAULT.rstsup,
      portx: brio_pkg::BRIO_CFG_DEFAULT.portx,
      pmem: PMEM_CFG
  };
  localparam logic STROBE_N_IDLE = 1'b1;
  localparam logic [7:0] REF_DATA_RESET = 8'hFF;
  localparam int REF_WINDOW_FIRST = int'(PMEM_BASE);
  localparam int REF_WINDOW_END = int'(PMEM_BASE + PMEM_BANKS);

  // Program-memory emulator, Fetch path: WAIT1 is L + 1 (the read on the macro pins), WAIT2 its
  // idle cycle, WAIT3 L + 3, at whose end the fetch data register takes the bank's output.
  typedef enum logic [2:0] {
    REF_IDLE,
    REF_WAIT1,
    REF_WAIT2,
    REF_WAIT3,
    REF_READY,
    REF_DRIVE
  } ref_state_e;

  logic first_cycle;
  logic psen_n_prev_q;
  ref_state_e ref_state_q;
  logic [7:0] ref_data_q;
  logic ref_in_window;
  logic ref_request;
  logic ref_leave;

  fv_start u_start (
      .clk_i        (clk_i),
      .first_cycle_o(first_cycle)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psen_n_prev_q <= STROBE_N_IDLE;
    end else begin
      psen_n_prev_q <= fetch_bus_i.psen_n_q;
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (fetch_bus_i.psen_rise == (fetch_bus_i.psen_n_q && !psen_n_prev_q));
    end
  end

  // The reference, in the chapter's priority order: core reset, an address load (with or without
  // request), the leaving conditions, the forward steps.
  assign ref_in_window = (int'(fetch_bus_i.load_addr[15:12]) >= REF_WINDOW_FIRST) &&
      (int'(fetch_bus_i.load_addr[15:12]) < REF_WINDOW_END);
  assign ref_request = fetch_bus_i.addr_load && fetch_en_i && ref_in_window &&
      fetch_bus_i.psen_n_q && fetch_bus_i.rd_n_q && fetch_bus_i.wr_n_q;
  assign ref_leave = !fetch_bus_i.rd_n_q || !fetch_bus_i.wr_n_q || fetch_bus_i.psen_rise ||
      !fetch_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_state_q <= REF_IDLE;
      ref_data_q  <= REF_DATA_RESET;
    end else begin
      if (ref_state_q == REF_WAIT3) ref_data_q <= sram_rdata_i;
      if (fetch_bus_i.addr_load) begin
        ref_state_q <= ref_request ? REF_WAIT1 : REF_IDLE;
      end else if (ref_leave) begin
        ref_state_q <= REF_IDLE;
      end else begin
        case (ref_state_q)
          REF_WAIT1: ref_state_q <= REF_WAIT2;
          REF_WAIT2: ref_state_q <= REF_WAIT3;
          REF_WAIT3: ref_state_q <= REF_READY;
          REF_READY: if (!fetch_bus_i.psen_n_q) ref_state_q <= REF_DRIVE;
          default:   ;
        endcase
      end
    end
  end

  brio_pmem_fetch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fetch_bus_i (fetch_bus_i),
      .fetch_en_i  (fetch_en_i),
      .fetch_req_o (fetch_req_o),
      .fetch_addr_o(fetch_addr_o),
      .sram_rdata_i(sram_rdata_i),
      .fetch_rsp_o (fetch_rsp_o)
  );

  // The unit's ports are the reference's. Each property is one expression of the cycle, as the
  // formal flow reads it, and the same concurrent assertion in a simulator. The request and its
  // address in L; select in READY and DRIVE, from L + 4; drive exactly in DRIVE; the fetch data
  // register the bank's output of the last WAIT3 (FFh after reset).
  h_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_req_o == ref_request);
  h_request_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fetch_req_o || (fetch_addr_o == fetch_bus_i.load_addr));
  h_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_rsp_o.select == ((ref_state_q == REF_READY) || (ref_state_q == REF_DRIVE)));
  h_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_rsp_o.drive == (ref_state_q == REF_DRIVE));
  h_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_rsp_o.data == ref_data_q);
  // Reached: the drive, so that no proof above holds only in the idle states.
  h_cover_drive :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ref_state_q == REF_DRIVE);
endmodule
