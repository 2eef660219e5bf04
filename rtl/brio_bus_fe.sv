// brio_bus_fe: the MOVX bus front end. It qualifies ALE, RD and WR (and PSEN with the
// program-memory emulator), latches the address on each qualified ALE fall, sequences one read
// or write per qualified strobe inside the page, drives P0 from a read snapshot or the
// emulator's code byte, and turns a write or a finished read into a one-cycle register request.
module brio_bus_fe #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT,
    parameter type sfr_req_t = brio_pkg::brio_sfr_req_t,
    parameter type sfr_rsp_t = brio_pkg::brio_sfr_rsp_t,
    parameter type fetch_bus_t = brio_pkg::brio_fetch_bus_t,
    parameter type fetch_rsp_t = brio_pkg::brio_fetch_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,  // core reset
    input logic ale_sync_i,
    input logic rd_n_sync_i,
    input logic wr_n_sync_i,
    input logic psen_n_sync_i,  // 1 when the emulator is not built
    input logic [7:0] ad_sync_i,  // synchronized p0_ad_i
    input logic [7:0] addr_hi_sync_i,  // synchronized p2_a_i
    input logic rd_n_raw_i,  // raw pins, only for the p0_oe_o gate
    input logic wr_n_raw_i,
    input logic psen_n_raw_i,
    output sfr_req_t sfr_req_o,
    input sfr_rsp_t sfr_rsp_i,  // combined answer (top ORs the units, FFh if none hit)
    output fetch_bus_t fetch_bus_o,  // to the program-memory emulator
    input fetch_rsp_t fetch_rsp_i,  // its fetch drive, select and data; all 0 when not built
    output logic [7:0] p0_ad_o,
    output logic p0_oe_o
);

  localparam int unsigned MIN_STROBE = CFG.min_strobe;
  localparam logic PMEM_BUILT = brio_pkg::pmem_built(CFG);
  localparam int unsigned ADDR_WIDTH = 16;
  localparam logic [ADDR_WIDTH-1:0] ADDR_RESET = '0;
  localparam logic [7:0] READ_DATA_RESET = brio_pkg::READ_UNUSED;
  localparam logic [7:0] WRITE_DATA_RESET = '0;
  localparam logic ALE_IDLE = 1'b0;
  localparam logic STROBE_N_IDLE = 1'b1;

  // One access at a time. A void read or write returns to idle at once: a new access needs
  // a new qualified fall, which needs the strobe to rise first.
  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_READ,
    ACC_WRITE
  } access_state_e;

  // ---------------------------------------------------------------------------------------
  // Strobe qualification
  // ---------------------------------------------------------------------------------------
  logic ale_q;
  logic ale_rise;
  logic ale_fall;
  logic rd_n_q;
  logic rd_rise;
  logic rd_fall;
  logic wr_n_q;
  logic wr_rise;
  logic wr_fall;
  logic psen_n_q;
  logic psen_rise;

  brio_strobe_filter #(
      .MIN_STROBE(MIN_STROBE),
      .IDLE_LEVEL(ALE_IDLE)
  ) u_ale_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .strobe_sync_i(ale_sync_i),
      .strobe_q_o   (ale_q),
      .rise_o       (ale_rise),
      .fall_o       (ale_fall)
  );

  brio_strobe_filter #(
      .MIN_STROBE(MIN_STROBE),
      .IDLE_LEVEL(STROBE_N_IDLE)
  ) u_rd_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .strobe_sync_i(rd_n_sync_i),
      .strobe_q_o   (rd_n_q),
      .rise_o       (rd_rise),
      .fall_o       (rd_fall)
  );

  brio_strobe_filter #(
      .MIN_STROBE(MIN_STROBE),
      .IDLE_LEVEL(STROBE_N_IDLE)
  ) u_wr_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .strobe_sync_i(wr_n_sync_i),
      .strobe_q_o   (wr_n_q),
      .rise_o       (wr_rise),
      .fall_o       (wr_fall)
  );

  // Without the emulator PSEN sits at its idle level, and every term below that reads it
  // reduces to the release-1 logic.
  if (PMEM_BUILT) begin : g_psen_filter
    logic psen_fall;

    brio_strobe_filter #(
        .MIN_STROBE(MIN_STROBE),
        .IDLE_LEVEL(STROBE_N_IDLE)
    ) u_psen_filter (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .strobe_sync_i(psen_n_sync_i),
        .strobe_q_o   (psen_n_q),
        .rise_o       (psen_rise),
        .fall_o       (psen_fall)
    );

    // The fetch state machine acts on PSEN's qualified level, not on its fall.
    logic unused_psen_fall;
    assign unused_psen_fall = psen_fall;
  end else begin : g_no_psen_filter
    assign psen_n_q  = STROBE_N_IDLE;
    assign psen_rise = 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Address capture
  // ---------------------------------------------------------------------------------------
  // The qualified ALE fall comes MIN_STROBE - 1 cycles after ALE's first low sample, later
  // than the host holds the address at 12 MHz. The history line delays the AD/A samples by
  // the same amount, so its last entry is the sample taken with ALE's first low sample.
  logic [MIN_STROBE-1:0][ADDR_WIDTH-1:0] addr_hist_q;
  logic [ADDR_WIDTH-1:0]                 addr_q;
  logic                                  addr_valid_q;
  logic                                  page_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_hist_q <= {MIN_STROBE{ADDR_RESET}};
    end else begin
      addr_hist_q <= {addr_hist_q[MIN_STROBE-2:0], addr_hi_sync_i, ad_sync_i};
    end
  end

  // Every qualified ALE latches, code fetches included: the MOVX address survives because
  // the host skips the ALE pulse that would follow it. Until the first one after reset the
  // address is invalid, so a strobe already low at the release cannot reach a stale address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q       <= ADDR_RESET;
      addr_valid_q <= 1'b0;
    end else if (ale_fall) begin
      addr_q       <= addr_hist_q[MIN_STROBE-1];
      addr_valid_q <= 1'b1;
    end
  end

  assign page_hit = addr_valid_q && (addr_q[ADDR_WIDTH-1:8] == CFG.page);

  // ---------------------------------------------------------------------------------------
  // Access sequencing
  // ---------------------------------------------------------------------------------------
  // Read latency: counting as edge 0 the first clk_i edge that samples rd_ni low, the
  // synchronized low reaches the filter at edge sync_stages, the qualified fall is taken at
  // edge sync_stages + min_strobe - 1 and the drive flop sets at edge
  // sync_stages + min_strobe, with the snapshot already loaded. From the pin that is at least
  // sync_stages + min_strobe and under sync_stages + min_strobe + 1 clk_i periods: under 7 at
  // the slowest legal pairs, which leaves the target's eighth period to the port paths.
  access_state_e       state_q;
  access_state_e       state_next;
  logic                read_accept;
  logic                write_accept;
  logic                read_end;
  logic                write_void;
  logic                write_commit;
  logic                read_void;
  logic                read_finish;
  logic                drive_q;
  logic          [7:0] read_data_q;
  logic          [7:0] write_data_q;
  logic                write_q;
  logic                read_done_q;

  // An access is accepted when its strobe's qualified fall is seen with the other strobes'
  // qualified levels high, and becomes void if one of them goes low before the access's own
  // qualified rise: RD and WR (or either with PSEN) low together make no access. A glitch on
  // another strobe shorter than min_strobe samples never reaches its qualified level. With
  // the other strobes' levels high, the only access that can still be in progress is one
  // whose qualified rise is seen in this same cycle, so acceptance needs no idle state.
  assign read_accept = rd_fall && page_hit && wr_n_q && psen_n_q;
  assign write_accept = wr_fall && page_hit && rd_n_q && psen_n_q;
  // P0 has already been released by the raw gate when a read becomes void.
  assign read_void = (state_q == ACC_READ) && !rd_rise && (!wr_n_q || !psen_n_q);
  assign read_finish = (state_q == ACC_READ) && rd_rise;
  assign read_end = read_finish || read_void;
  assign write_void = (state_q == ACC_WRITE) && !wr_rise && (!rd_n_q || !psen_n_q);
  assign write_commit = (state_q == ACC_WRITE) && wr_rise;

  always_comb begin
    state_next = state_q;
    case (state_q)
      ACC_IDLE: begin
        if (read_accept) begin
          state_next = ACC_READ;
        end else if (write_accept) begin
          state_next = ACC_WRITE;
        end
      end
      ACC_READ: begin
        if (write_accept) begin
          state_next = ACC_WRITE;
        end else if (read_end) begin
          state_next = ACC_IDLE;
        end
      end
      ACC_WRITE: begin
        if (read_accept) begin
          state_next = ACC_READ;
        end else if (write_void || write_commit) begin
          state_next = ACC_IDLE;
        end
      end
      default: begin
        state_next = ACC_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ACC_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // The drive flop mirrors the read state in a flop of its own, next to the P0 enable gate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_q <= 1'b0;
    end else begin
      drive_q <= state_next == ACC_READ;
    end
  end

  // The read-data register follows the answer for the latched offset until a read is
  // accepted, then holds it: a running timer cannot change P0 under the host's sampling edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= READ_DATA_RESET;
    end else if (state_q != ACC_READ) begin
      read_data_q <= sfr_rsp_i.read_data;
    end
  end

  // Write data is sampled at acceptance, mid-strobe, where the host holds it stable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_data_q <= WRITE_DATA_RESET;
    end else if (write_accept) begin
      write_data_q <= ad_sync_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_commit;
    end
  end

  // Read done has the timing of a write commit: the cycle after the qualified RD rise of a
  // read that stayed valid, so a data port can advance after the host has taken the byte.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= read_finish;
    end
  end

  always_comb begin
    sfr_req_o = '0;
    sfr_req_o.offset = addr_q[7:0];
    sfr_req_o.write = write_q;
    sfr_req_o.write_data = write_data_q;
    sfr_req_o.read_done = read_done_q;
  end

  // The emulator sees every address load with the word the latch takes, and the qualified
  // strobe levels; without it the PSEN fields sit at their idle values and nothing reads them.
  always_comb begin
    fetch_bus_o = '0;
    fetch_bus_o.addr_load = ale_fall;
    fetch_bus_o.load_addr = addr_hist_q[MIN_STROBE-1];
    fetch_bus_o.ale_q = ale_q;
    fetch_bus_o.psen_n_q = psen_n_q;
    fetch_bus_o.psen_rise = psen_rise;
    fetch_bus_o.rd_n_q = rd_n_q;
    fetch_bus_o.wr_n_q = wr_n_q;
  end

  // P0 is released within a gate delay of RD rising or WR falling (and, with the emulator, of
  // PSEN rising or falling), whatever the synchronizer latency: the block's only combinational
  // path from an input to an output. Every other input of the gate and of the data multiplexer
  // is a flop.
  if (PMEM_BUILT) begin : g_oe_fetch
    logic read_term;
    logic fetch_term;

    assign read_term = drive_q && !rd_n_raw_i && wr_n_raw_i && psen_n_raw_i;
    assign fetch_term = fetch_rsp_i.drive && !psen_n_raw_i && rd_n_raw_i && wr_n_raw_i;
    assign p0_oe_o = read_term || fetch_term;
    assign p0_ad_o = fetch_rsp_i.select ? fetch_rsp_i.data : read_data_q;
  end else begin : g_oe_read
    assign p0_oe_o = drive_q && !rd_n_raw_i && wr_n_raw_i;
    assign p0_ad_o = read_data_q;

    // Without the emulator PSEN is not sampled and the fetch response is all 0.
    logic unused_fetch_inputs;
    assign unused_fetch_inputs = ^{psen_n_sync_i, psen_n_raw_i, fetch_rsp_i};
  end

  // Only ALE's fall matters here, the filters alone read the synchronized strobes, and the
  // combined answer already reads FFh where nothing hits.
  logic unused_inputs;
  assign unused_inputs = ^{ale_rise, sfr_rsp_i.hit};

`ifndef SYNTHESIS
`ifdef FORMAL
  // Formal build: the assertions below, each as one expression; flops hold the previous
  // cycle's values that $past and |=> read there.
  logic                  wr_rise_prev_q;
  logic                  write_state_prev_q;
  logic                  write_void_prev_q;
  logic                  write_prev_q;
  logic                  rd_low_prev_q;
  logic                  wr_low_prev_q;
  logic                  drive_prev_q;
  logic                  read_accept_prev_q;
  logic                  ale_fall_prev_q;
  logic [           7:0] read_data_prev_q;
  logic [ADDR_WIDTH-1:0] addr_prev_q;
  logic                  read_done_prev_q;
  logic                  read_state_prev_q;
  logic                  rd_rise_prev_q;
  logic                  read_void_prev_q;
  logic [ADDR_WIDTH-1:0] load_addr_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rise_prev_q     <= 1'b0;
      write_state_prev_q <= 1'b0;
      write_void_prev_q  <= 1'b0;
      write_prev_q       <= 1'b0;
      rd_low_prev_q      <= 1'b0;
      wr_low_prev_q      <= 1'b0;
      drive_prev_q       <= 1'b0;
      read_accept_prev_q <= 1'b0;
      ale_fall_prev_q    <= 1'b0;
      read_data_prev_q   <= READ_DATA_RESET;
      addr_prev_q        <= ADDR_RESET;
      read_done_prev_q   <= 1'b0;
      read_state_prev_q  <= 1'b0;
      rd_rise_prev_q     <= 1'b0;
      read_void_prev_q   <= 1'b0;
      load_addr_prev_q   <= ADDR_RESET;
    end else begin
      wr_rise_prev_q     <= wr_rise;
      write_state_prev_q <= state_q == ACC_WRITE;
      write_void_prev_q  <= write_void;
      write_prev_q       <= write_q;
      rd_low_prev_q      <= !rd_n_q;
      wr_low_prev_q      <= !wr_n_q;
      drive_prev_q       <= drive_q;
      read_accept_prev_q <= read_accept;
      ale_fall_prev_q    <= ale_fall;
      read_data_prev_q   <= read_data_q;
      addr_prev_q        <= addr_q;
      read_done_prev_q   <= read_done_q;
      read_state_prev_q  <= state_q == ACC_READ;
      rd_rise_prev_q     <= rd_rise;
      read_void_prev_q   <= read_void;
      load_addr_prev_q   <= fetch_bus_o.load_addr;
    end
  end

  f_no_commit_without_wr_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_q || wr_rise_prev_q);
  f_commit_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_q && write_prev_q));
  f_commit_needs_accepted_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_q || write_state_prev_q);
  f_void_write_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_void_prev_q && write_q));
  f_drive_is_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q == (state_q == ACC_READ));
  f_accept_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_accept && write_accept));
  f_read_write_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((state_q == ACC_WRITE) && drive_q));
  f_no_write_while_rd_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_low_prev_q && (state_q == ACC_WRITE)));
  f_read_starts_on_qualified_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drive_q || drive_prev_q || read_accept_prev_q);
  f_no_drive_with_wr_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_low_prev_q && drive_q));
  f_snapshot_frozen_while_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drive_prev_q || (read_data_q == read_data_prev_q));
  f_address_only_on_ale_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (addr_q == addr_prev_q) || ale_fall_prev_q);
  f_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ACC_IDLE) || (state_q == ACC_READ) || (state_q == ACC_WRITE));
  f_read_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_done_q && read_done_prev_q));
  f_read_done_needs_rd_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_done_q || rd_rise_prev_q);
  f_read_done_needs_accepted_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_done_q || read_state_prev_q);
  f_void_read_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_void_prev_q && read_done_q));
  f_read_done_write_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_done_q && write_q));
  f_fetch_addr_is_latched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ale_fall_prev_q || (addr_q == load_addr_prev_q));

  if (PMEM_BUILT) begin : g_fetch_checks
    logic psen_low_prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        psen_low_prev_q <= 1'b0;
      end else begin
        psen_low_prev_q <= !psen_n_q;
      end
    end

    f_oe_one_strobe_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !p0_oe_o || (wr_n_raw_i && (rd_n_raw_i != psen_n_raw_i)));
    f_no_drive_with_psen_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(psen_low_prev_q && drive_q));
    f_no_write_while_psen_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(psen_low_prev_q && (state_q == ACC_WRITE)));
    f_read_fetch_drive_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(drive_q && fetch_rsp_i.drive));
    f_p0_data_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      p0_ad_o == (fetch_rsp_i.select ? fetch_rsp_i.data : read_data_q));
    c_fetch_driven :
    cover property (@(posedge clk_i) disable iff (!rst_ni) p0_oe_o && !psen_n_raw_i);
    c_read_void_by_psen :
    cover property (@(posedge clk_i) disable iff (!rst_ni) read_void && wr_n_q && !psen_n_q);
    c_write_void_by_psen :
    cover property (@(posedge clk_i) disable iff (!rst_ni) write_void && rd_n_q && !psen_n_q);
  end else begin : g_read_checks
    f_oe_needs_rd_low_wr_high :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !p0_oe_o || (!rd_n_raw_i && wr_n_raw_i));
  end

  // The triggers, so that no proof above holds vacuously.
  c_p0_driven :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p0_oe_o);
  c_write_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_q);
  c_write_void :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_void);
  c_read_void :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == ACC_READ) && !wr_n_q);
  c_address_changed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) addr_q != addr_prev_q);
  c_snapshot_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    drive_prev_q && (sfr_rsp_i.read_data != read_data_q));
  c_read_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_done_q);
`else
  a_no_commit_without_wr_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |-> $past(wr_rise));
  a_commit_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |=> !write_q);
  a_commit_needs_accepted_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |-> $past(state_q == ACC_WRITE));
  a_void_write_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_void |=> !write_q);
  a_drive_is_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q == (state_q == ACC_READ));
  // One access at a time, and no write while RD is qualified low.
  a_accept_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_accept && write_accept));
  a_read_write_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == ACC_WRITE) |-> !drive_q);
  a_no_write_while_rd_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_n_q |=> state_q != ACC_WRITE);
  a_read_starts_on_qualified_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !drive_q && !(rd_fall && page_hit && wr_n_q) |=> !drive_q);
  a_no_drive_with_wr_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_n_q |=> !drive_q);
  a_snapshot_frozen_while_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q |=> $stable(read_data_q));
  a_address_only_on_ale_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(addr_q) |-> $past(ale_fall));
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {ACC_IDLE, ACC_READ, ACC_WRITE});
  // Read done: one cycle, after the qualified RD rise of a read that was accepted and stayed
  // valid, never with a write commit.
  a_read_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_done_q |=> !read_done_q);
  a_read_done_needs_rd_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_done_q |-> $past(rd_rise));
  a_read_done_needs_accepted_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_done_q |-> $past(
      state_q == ACC_READ
  ));
  a_void_read_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_void |=> !read_done_q);
  a_read_done_write_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_done_q && write_q));
  // The emulator reads the word that the address latch takes.
  a_fetch_addr_is_latched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_bus_o.addr_load |=> addr_q == $past(
      fetch_bus_o.load_addr
  ));

  if (PMEM_BUILT) begin : g_fetch_checks
    // P0 drives with WR high and exactly one of RD and PSEN low; a read is neither accepted
    // nor kept, and no write, while PSEN is qualified low; the two drive sources never meet.
    a_oe_one_strobe_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      p0_oe_o |-> wr_n_raw_i && (rd_n_raw_i != psen_n_raw_i));
    a_no_drive_with_psen_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !psen_n_q |=> !drive_q);
    a_no_write_while_psen_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !psen_n_q |=> state_q != ACC_WRITE);
    a_read_fetch_drive_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(drive_q && fetch_rsp_i.drive));
    a_p0_data_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      p0_ad_o == (fetch_rsp_i.select ? fetch_rsp_i.data : read_data_q));
  end else begin : g_read_checks
    a_oe_needs_rd_low_wr_high :
    assert property (@(posedge clk_i) disable iff (!rst_ni) p0_oe_o |-> !rd_n_raw_i && wr_n_raw_i);
  end
`endif
`endif

endmodule
