// brio_pmem_march: March C- over the emulator's window (M0 up w0; M1 up r0,w1; M2 up r1,w0;
// M3 down r0,w1; M4 down r1,w0; M5 up r0), 15N cycles of accesses with an idle cycle after
// every read, a compare three cycles after each read is presented and the first failure's
// registers.
module brio_pmem_march #(
    parameter brio_pkg::brio_cfg_t CFG = brio_pkg::BRIO_CFG_DEFAULT
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertions' disable iff also reads the reset
    input logic rst_ni,  // power-on reset: a host RST leaves a running test alone
    /* verilator lint_on SYNCASYNCNET */
    input logic start_i,  // an accepted start commits this cycle (S)
    output logic busy_o,  // from S + 1 for exactly 15N + 2 cycles
    output logic done_o,
    output logic fail_o,
    output logic [1:0] fail_bank_o,  // first failing read: bank, word, element 1..5, byte
    output logic [brio_pkg::PMEM_BANK_ADDR_WIDTH-1:0] fail_word_o,
    output logic [brio_pkg::PMTFEL_ELEMENT_WIDTH-1:0] fail_element_o,
    output logic [7:0] fail_data_o,
    output logic req_o,  // an access presented in this cycle, never in the cycle after a read
    output logic we_o,
    output logic [brio_pkg::PMEM_BANK_ADDR_WIDTH+1:0] addr_o,  // bank and word of the window
    output logic [7:0] wdata_o,
    input logic [7:0] rdata_i  // the read bank's A_DOUT, taken at the end of c + 3 for a read in c
);
  import brio_pkg::*;

  localparam int unsigned BANKS = CFG.pmem.banks;
  localparam int unsigned WORD_WIDTH = PMEM_BANK_ADDR_WIDTH;
  // The address counter always spans four banks; a window of fewer banks uses its low part.
  localparam int unsigned ADDR_WIDTH = WORD_WIDTH + 2;
  localparam int unsigned WORDS = BANKS * PMEM_BANK_WORDS;
  localparam logic [ADDR_WIDTH-1:0] ADDR_FIRST = '0;
  localparam logic [ADDR_WIDTH-1:0] ADDR_LAST = ADDR_WIDTH'(WORDS - 1);
  localparam logic [ADDR_WIDTH-1:0] ADDR_STEP = ADDR_WIDTH'(1);
  localparam logic [7:0] BACKGROUND_0 = 8'h00;
  localparam logic [7:0] BACKGROUND_1 = 8'hFF;
  localparam logic [1:0] BANK_NONE = '0;
  localparam logic [WORD_WIDTH-1:0] WORD_NONE = '0;
  localparam logic [7:0] DATA_NONE = '0;

  // The encoding of M1 .. M5 is the ELEMENT field of PMTFEL. After M5 the tail waits out the
  // last read's pipeline with no access: its cycle c + 2, then its compare in c + 3.
  typedef enum logic [3:0] {
    MARCH_M0       = 4'd0,
    MARCH_M1       = 4'd1,
    MARCH_M2       = 4'd2,
    MARCH_M3       = 4'd3,
    MARCH_M4       = 4'd4,
    MARCH_M5       = 4'd5,
    MARCH_TAIL     = 4'd6,  // the last read's idle cycle on the pins, no access
    MARCH_TAIL_CMP = 4'd7,  // the last read's compare, no access
    MARCH_IDLE     = 4'd8
  } march_state_e;

  // Cycles of one word within an element: read, idle, write (M0 writes only, M5 has no write).
  typedef enum logic [1:0] {
    STEP_FIRST = 2'd0,
    STEP_IDLE  = 2'd1,
    STEP_WRITE = 2'd2
  } march_step_e;

  localparam int unsigned ELEMENT_WIDTH = PMTFEL_ELEMENT_WIDTH;
  localparam logic [ELEMENT_WIDTH-1:0] ELEMENT_NONE = '0;

  // A read in flight from the cycle it is presented in to its compare three cycles later.
  typedef struct packed {
    logic                  valid;
    march_state_e          element;
    logic [ADDR_WIDTH-1:0] addr;
  } march_read_t;

  localparam march_read_t READ_NONE = '{valid: 1'b0, element: MARCH_IDLE, addr: ADDR_FIRST};

  // The element after M1 .. M4.
  function automatic march_state_e next_element(input march_state_e element);
    march_state_e following;
    case (element)
      MARCH_M1: following = MARCH_M2;
      MARCH_M2: following = MARCH_M3;
      MARCH_M3: following = MARCH_M4;
      default:  following = MARCH_M5;
    endcase
    return following;
  endfunction

  march_state_e                  state_q;
  march_state_e                  state_next;
  march_step_e                   step_q;
  march_step_e                   step_next;
  logic         [ADDR_WIDTH-1:0] addr_q;
  logic         [ADDR_WIDTH-1:0] addr_next;
  logic                          word_last;
  logic                          element_down;

  // M3 and M4 run from the top address down; every other element runs up.
  assign element_down = (state_q == MARCH_M3) || (state_q == MARCH_M4);
  assign word_last = element_down ? (addr_q == ADDR_FIRST) : (addr_q == ADDR_LAST);

  always_comb begin
    state_next = state_q;
    step_next  = step_q;
    addr_next  = addr_q;
    case (state_q)
      MARCH_IDLE: begin
        if (start_i) begin
          state_next = MARCH_M0;
          step_next  = STEP_FIRST;
          addr_next  = ADDR_FIRST;
        end
      end
      MARCH_M0: begin
        if (word_last) begin
          state_next = MARCH_M1;
          addr_next  = ADDR_FIRST;
        end else begin
          addr_next = addr_q + ADDR_STEP;
        end
      end
      MARCH_M1, MARCH_M2, MARCH_M3, MARCH_M4: begin
        case (step_q)
          STEP_FIRST: step_next = STEP_IDLE;
          STEP_IDLE:  step_next = STEP_WRITE;
          default: begin
            step_next = STEP_FIRST;
            if (word_last) begin
              state_next = next_element(state_q);
              // M3 and M4 start at the top, M2 and M5 at the bottom.
              addr_next = ((state_q == MARCH_M2) || (state_q == MARCH_M3)) ? ADDR_LAST : ADDR_FIRST;
            end else if (element_down) begin
              addr_next = addr_q - ADDR_STEP;
            end else begin
              addr_next = addr_q + ADDR_STEP;
            end
          end
        endcase
      end
      MARCH_M5: begin
        if (step_q == STEP_FIRST) begin
          step_next = STEP_IDLE;
        end else begin
          step_next = STEP_FIRST;
          if (word_last) begin
            state_next = MARCH_TAIL;
          end else begin
            addr_next = addr_q + ADDR_STEP;
          end
        end
      end
      MARCH_TAIL: begin
        state_next = MARCH_TAIL_CMP;
      end
      MARCH_TAIL_CMP: begin
        state_next = MARCH_IDLE;
      end
      default: begin
        state_next = MARCH_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MARCH_IDLE;
      step_q  <= STEP_FIRST;
      addr_q  <= ADDR_FIRST;
    end else begin
      state_q <= state_next;
      step_q  <= step_next;
      addr_q  <= addr_next;
    end
  end

  assign busy_o = state_q != MARCH_IDLE;

  // ---------------------------------------------------------------------------------------
  // Accesses: the element's background is read, then its inverse is written
  // ---------------------------------------------------------------------------------------
  logic       element_access;
  logic       read_now;
  logic [7:0] read_expect;

  assign element_access = !(state_q inside {MARCH_IDLE, MARCH_TAIL, MARCH_TAIL_CMP});
  assign read_now = element_access && (state_q != MARCH_M0) && (step_q == STEP_FIRST);
  assign req_o = element_access && (step_q != STEP_IDLE);
  assign we_o = !read_now;
  assign addr_o = addr_q;
  // M0, M2 and M4 write 0; M1 and M3 write 1.
  assign wdata_o = ((state_q == MARCH_M1) || (state_q == MARCH_M3)) ? BACKGROUND_1 : BACKGROUND_0;

  // ---------------------------------------------------------------------------------------
  // Compare in c + 3 for a read presented in c (on the pins in c + 1, its byte settled two
  // edges after its access edge); the first mismatch of a test is kept
  // ---------------------------------------------------------------------------------------
  march_read_t                     read_q1;
  march_read_t                     read_q2;
  march_read_t                     read_q3;
  march_read_t                     read_now_info;
  logic                            mismatch;
  logic                            fail_q;
  logic                            done_q;
  logic        [              1:0] fail_bank_q;
  logic        [   WORD_WIDTH-1:0] fail_word_q;
  logic        [ELEMENT_WIDTH-1:0] fail_element_q;
  logic        [              7:0] fail_data_q;

  assign read_now_info = '{valid: read_now, element: state_q, addr: addr_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q1 <= READ_NONE;
      read_q2 <= READ_NONE;
      read_q3 <= READ_NONE;
    end else begin
      read_q1 <= read_now_info;
      read_q2 <= read_q1;
      read_q3 <= read_q2;
    end
  end

  // M2 and M4 read 1; M1, M3 and M5 read 0.
  assign read_expect = ((read_q3.element == MARCH_M2) || (read_q3.element == MARCH_M4))
                     ? BACKGROUND_1 : BACKGROUND_0;
  assign mismatch = read_q3.valid && (rdata_i != read_expect);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q         <= 1'b0;
      fail_bank_q    <= BANK_NONE;
      fail_word_q    <= WORD_NONE;
      fail_element_q <= ELEMENT_NONE;
      fail_data_q    <= DATA_NONE;
    end else if (start_i) begin
      fail_q         <= 1'b0;
      fail_bank_q    <= BANK_NONE;
      fail_word_q    <= WORD_NONE;
      fail_element_q <= ELEMENT_NONE;
      fail_data_q    <= DATA_NONE;
    end else if (mismatch && !fail_q) begin
      fail_q         <= 1'b1;
      fail_bank_q    <= read_q3.addr[ADDR_WIDTH-1:WORD_WIDTH];
      fail_word_q    <= read_q3.addr[WORD_WIDTH-1:0];
      fail_element_q <= ELEMENT_WIDTH'(read_q3.element);
      fail_data_q    <= rdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (start_i) begin
      done_q <= 1'b0;
    end else if (state_q == MARCH_TAIL_CMP) begin
      done_q <= 1'b1;
    end
  end

  assign done_o         = done_q;
  assign fail_o         = fail_q;
  assign fail_bank_o    = fail_bank_q;
  assign fail_word_o    = fail_word_q;
  assign fail_element_o = fail_element_q;
  assign fail_data_o    = fail_data_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned BUSY_CYCLES = 15 * WORDS + 2;

  int unsigned busy_cycles_q;  // assertion-only count of the current BUSY run

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles_q <= 0;
    end else if (!busy_o) begin
      busy_cycles_q <= 0;
    end else begin
      busy_cycles_q <= busy_cycles_q + 1;
    end
  end

  // BUSY lasts exactly 15N + 2 cycles from an accepted start.
  a_start_sets_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> busy_o);
  a_busy_not_too_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> busy_cycles_q < BUSY_CYCLES);
  a_busy_not_too_short :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_o && (busy_cycles_q < BUSY_CYCLES - 1) |=> busy_o);
  a_busy_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_cycles_q == BUSY_CYCLES - 1 |=> !busy_o && done_o);
  a_start_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  // The schedule holds its own idle cycle after every read and stays in the window.
  a_idle_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o && !we_o |=> !req_o);
  if (BANKS < PMEM_BANKS_MAX) begin : g_addr_check
    a_addr_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_o |-> addr_o <= ADDR_LAST);
  end
  a_access_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o |-> busy_o);
  a_compare_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q3.valid |-> busy_o);

  // A failure is found only by a read's compare and is never overwritten in a test.
  a_fail_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_o && !start_i |=> fail_o && $stable(
      fail_data_o
  ) && $stable(
      fail_word_o
  ) && $stable(
      fail_bank_o
  ) && $stable(
      fail_element_o
  ));
  a_fail_element_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fail_o |-> fail_element_o inside {[ELEMENT_WIDTH'(MARCH_M1) : ELEMENT_WIDTH'(MARCH_M5)]});
`endif

endmodule
