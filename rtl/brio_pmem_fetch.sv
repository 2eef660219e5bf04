// brio_pmem_fetch: the emulator's fetch path, core domain. An address load in the window raises
// the fetch request; the state machine waits out the access register's cycle and the two-cycle
// SRAM read, holds the code byte in the fetch data register, and drives P0 from the qualified
// PSEN fall to its rise.
module brio_pmem_fetch #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT,
    parameter type fetch_bus_t = brio_pkg::brio_fetch_bus_t,
    parameter type fetch_rsp_t = brio_pkg::brio_fetch_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,  // core reset
    input fetch_bus_t fetch_bus_i,
    input logic fetch_en_i,  // PMCTL.EN as the registers hold it this cycle
    output logic fetch_req_o,  // cycle L with a request: present a read now
    output logic [15:0] fetch_addr_o,  // the code address of that read (load_addr)
    input logic [7:0] sram_rdata_i,  // the selected bank's A_DOUT; valid at the end of L + 3
    output fetch_rsp_t fetch_rsp_o
);

  localparam int unsigned ADDR_WIDTH = 16;
  localparam int unsigned WINDOW_SHIFT = ADDR_WIDTH - $clog2(brio_pkg::PMEM_WINDOWS);
  localparam logic [7:0] FETCH_DATA_RESET = 8'hFF;

  // The window as one bit per 4 KiB of code space, so the compare is a lookup of A15..12 in a
  // constant; brio_pmem's loader uses the same one.
  localparam logic [brio_pkg::PMEM_WINDOWS-1:0] WINDOW_MASK = brio_pkg::pmem_window_blocks(CFG);

  // WAIT1 is the read's cycle on the macro pins (it ends at the access edge), WAIT2 its idle
  // cycle and WAIT3 the capture; READY holds the byte until PSEN qualifies low; DRIVE lasts
  // until it rises.
  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_WAIT1,
    FETCH_WAIT2,
    FETCH_WAIT3,
    FETCH_READY,
    FETCH_DRIVE
  } fetch_state_e;

  fetch_state_e       state_q;
  fetch_state_e       state_next;
  logic               window_hit;
  logic               strobes_high;
  logic               fetch_req;
  logic               fetch_leave;
  logic               drive_q;
  logic               select_q;
  logic         [7:0] fetch_data_q;

  // ---------------------------------------------------------------------------------------
  // Fetch request
  // ---------------------------------------------------------------------------------------
  // Every request input is a flop or a constant lookup, so the arbiter presents the read in
  // cycle L itself and the access register puts it on the macro pins in L + 1. A PSEN already
  // low at the load is not served: its byte could not be ready.
  assign window_hit = WINDOW_MASK[fetch_bus_i.load_addr[ADDR_WIDTH-1:WINDOW_SHIFT]];
  assign strobes_high = fetch_bus_i.psen_n_q && fetch_bus_i.rd_n_q && fetch_bus_i.wr_n_q;
  assign fetch_req = fetch_bus_i.addr_load && fetch_en_i && window_hit && strobes_high;

  assign fetch_req_o = fetch_req;
  assign fetch_addr_o = fetch_bus_i.load_addr;

  // ---------------------------------------------------------------------------------------
  // Fetch state machine
  // ---------------------------------------------------------------------------------------
  // Priority: an address load, with or without request, then the leaving conditions, then the
  // forward steps. RD or WR low makes the fetch void; the PSEN rise ends it, so one address
  // load serves at most one PSEN low interval.
  assign fetch_leave = !fetch_bus_i.rd_n_q || !fetch_bus_i.wr_n_q || fetch_bus_i.psen_rise ||
      !fetch_en_i;

  always_comb begin
    state_next = state_q;
    if (fetch_bus_i.addr_load) begin
      state_next = fetch_req ? FETCH_WAIT1 : FETCH_IDLE;
    end else if (fetch_leave) begin
      state_next = FETCH_IDLE;
    end else begin
      case (state_q)
        FETCH_IDLE: begin
          state_next = FETCH_IDLE;
        end
        FETCH_WAIT1: begin
          state_next = FETCH_WAIT2;
        end
        FETCH_WAIT2: begin
          state_next = FETCH_WAIT3;
        end
        FETCH_WAIT3: begin
          state_next = FETCH_READY;
        end
        FETCH_READY: begin
          if (!fetch_bus_i.psen_n_q) begin
            state_next = FETCH_DRIVE;
          end
        end
        FETCH_DRIVE: begin
          state_next = FETCH_DRIVE;
        end
        // Unreachable: the six states are the only values the register takes.
        default: state_next = FETCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Drive and select are flops of their own, next to the P0 enable gate and data multiplexer.
  // Select leads drive by at least a cycle, so the byte is on p0_ad_o before p0_oe_o rises.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_q  <= 1'b0;
      select_q <= 1'b0;
    end else begin
      drive_q  <= state_next == FETCH_DRIVE;
      select_q <= (state_next == FETCH_READY) || (state_next == FETCH_DRIVE);
    end
  end

  // The read presented in L is on the pins in L + 1 and captured at the end of L + 3, two
  // cycles after its access edge, as the two-cycle path through A_DOUT allows; also when WAIT3
  // is left in that cycle, as a byte taken for a cut fetch is never driven.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_data_q <= FETCH_DATA_RESET;
    end else if (state_q == FETCH_WAIT3) begin
      fetch_data_q <= sram_rdata_i;
    end
  end

  always_comb begin
    fetch_rsp_o = '0;
    fetch_rsp_o.drive = drive_q;
    fetch_rsp_o.select = select_q;
    fetch_rsp_o.data = fetch_data_q;
  end

  // ALE's qualified level serves the port arbiter in brio_pmem, not the fetch path.
  logic unused_fetch_bus;
  assign unused_fetch_bus = fetch_bus_i.ale_q;

`ifndef SYNTHESIS
  // The window written out as a range, apart from the constant mask the request uses. Signed,
  // so that a window at base 0 compares without a constant-result warning.
  localparam int WINDOW_FIRST = int'(CFG.pmem.base);
  localparam int WINDOW_END = WINDOW_FIRST + int'(CFG.pmem.banks);  // one past the last

  logic [3:0] load_window;
  logic       load_in_range;

  assign load_window   = fetch_bus_i.load_addr[ADDR_WIDTH-1:WINDOW_SHIFT];
  assign load_in_range = (int'(load_window) >= WINDOW_FIRST) && (int'(load_window) < WINDOW_END);

`ifdef FORMAL
  // Formal build: the assertions below, each as one expression; flops hold the previous
  // cycle's values that $past, $rose, $changed and |=> read there.
  fetch_state_e       state_prev_q;
  logic               fetch_req_prev_q;
  logic               drive_prev_q;
  logic               psen_low_prev_q;
  logic               rd_wr_low_prev_q;
  logic               psen_rise_prev_q;
  logic               en_low_prev_q;
  logic               addr_load_prev_q;
  logic         [7:0] fetch_data_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q      <= FETCH_IDLE;
      fetch_req_prev_q  <= 1'b0;
      drive_prev_q      <= 1'b0;
      psen_low_prev_q   <= 1'b0;
      rd_wr_low_prev_q  <= 1'b0;
      psen_rise_prev_q  <= 1'b0;
      en_low_prev_q     <= 1'b0;
      addr_load_prev_q  <= 1'b0;
      fetch_data_prev_q <= FETCH_DATA_RESET;
    end else begin
      state_prev_q      <= state_q;
      fetch_req_prev_q  <= fetch_req;
      drive_prev_q      <= drive_q;
      psen_low_prev_q   <= !fetch_bus_i.psen_n_q;
      rd_wr_low_prev_q  <= !fetch_bus_i.rd_n_q || !fetch_bus_i.wr_n_q;
      psen_rise_prev_q  <= fetch_bus_i.psen_rise;
      en_low_prev_q     <= !fetch_en_i;
      addr_load_prev_q  <= fetch_bus_i.addr_load;
      fetch_data_prev_q <= fetch_data_q;
    end
  end

  f_drive_only_in_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q == (state_q == FETCH_DRIVE));
  f_select_in_ready_or_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_q == ((state_q == FETCH_READY) || (state_q == FETCH_DRIVE)));
  f_drive_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drive_q || select_q);
  f_drive_entered_from_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drive_q || drive_prev_q || ((state_prev_q == FETCH_READY) && psen_low_prev_q &&
    !rd_wr_low_prev_q));
  f_drive_needs_psen_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drive_q || psen_low_prev_q);
  f_no_drive_with_rd_or_wr_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_wr_low_prev_q && drive_q));
  f_no_drive_after_psen_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(psen_rise_prev_q && drive_q));
  f_no_drive_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(en_low_prev_q && drive_q));
  f_data_only_after_wait3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fetch_data_q == fetch_data_prev_q) || (state_prev_q == FETCH_WAIT3));
  f_wait1_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == FETCH_WAIT1) == fetch_req_prev_q);
  f_wait2_follows_wait1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != FETCH_WAIT2) || (state_prev_q == FETCH_WAIT1));
  f_wait3_follows_wait2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != FETCH_WAIT3) || (state_prev_q == FETCH_WAIT2));
  f_ready_follows_wait3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != FETCH_READY) || (state_prev_q == FETCH_WAIT3) || (state_prev_q == FETCH_READY));
  f_request_conditions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_req == (fetch_bus_i.addr_load && fetch_en_i && load_in_range &&
    fetch_bus_i.psen_n_q && fetch_bus_i.rd_n_q && fetch_bus_i.wr_n_q));
  f_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == FETCH_IDLE) || (state_q == FETCH_WAIT1) || (state_q == FETCH_WAIT2) ||
    (state_q == FETCH_WAIT3) || (state_q == FETCH_READY) || (state_q == FETCH_DRIVE));

  // The triggers, so that no proof above holds vacuously.
  c_fetch_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fetch_req);
  c_drive :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drive_q && !drive_prev_q);
  c_drive_ends_at_psen_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drive_prev_q && psen_rise_prev_q);
  c_drive_cut_by_address_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drive_prev_q && addr_load_prev_q);
  c_drive_cut_by_rd_or_wr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drive_prev_q && rd_wr_low_prev_q);
  // PSEN qualified low before the byte is ready (d < 4): READY is entered with it low.
  c_psen_low_before_ready :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == FETCH_READY) && (state_prev_q == FETCH_WAIT3) && psen_low_prev_q);
  c_data_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fetch_data_q != fetch_data_prev_q);
`else
  // Drive exactly in DRIVE and only with select; select in READY and DRIVE.
  a_drive_only_in_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q == (state_q == FETCH_DRIVE));
  a_select_in_ready_or_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_q == (state_q inside {FETCH_READY, FETCH_DRIVE}));
  a_drive_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q |-> select_q);
  // DRIVE is entered only from READY with PSEN qualified low and RD and WR high, and left at
  // once when RD or WR goes low, PSEN rises or EN clears.
  a_drive_entered_from_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      drive_q
  ) |-> $past(
      state_q == FETCH_READY && !fetch_bus_i.psen_n_q && fetch_bus_i.rd_n_q && fetch_bus_i.wr_n_q
  ));
  a_drive_needs_psen_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q |-> $past(!fetch_bus_i.psen_n_q));
  a_no_drive_with_rd_or_wr_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fetch_bus_i.rd_n_q || !fetch_bus_i.wr_n_q |=> !drive_q);
  a_no_drive_after_psen_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_bus_i.psen_rise |=> !drive_q);
  a_no_drive_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fetch_en_i |=> !drive_q);
  // The fetch data register changes only at the end of WAIT3.
  a_data_only_after_wait3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      fetch_data_q
  ) |-> $past(
      state_q == FETCH_WAIT3
  ));
  // The wait states follow a request one by one: one address load, one read, one byte.
  a_wait1_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == FETCH_WAIT1) == $past(
      fetch_req
  ));
  a_wait2_follows_wait1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == FETCH_WAIT2 |-> $past(
      state_q == FETCH_WAIT1
  ));
  a_wait3_follows_wait2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == FETCH_WAIT3 |-> $past(
      state_q == FETCH_WAIT2
  ));
  a_ready_follows_wait3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == FETCH_READY |-> $past(
      state_q inside {FETCH_WAIT3, FETCH_READY}
  ));
  // A request exactly at an address load in the window, enabled, with every strobe high.
  a_request_conditions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_req == (fetch_bus_i.addr_load && fetch_en_i && load_in_range &&
    fetch_bus_i.psen_n_q && fetch_bus_i.rd_n_q && fetch_bus_i.wr_n_q));
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {FETCH_IDLE, FETCH_WAIT1, FETCH_WAIT2, FETCH_WAIT3, FETCH_READY, FETCH_DRIVE});
`endif
`endif

endmodule
