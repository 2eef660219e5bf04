// brio_sram_1p: one 4096 x 8 program-memory bank. Synthesis gets the IHP macro with its BIST
// port off and the functional port on fixed levels; simulation gets the project's model, or
// the PDK's own model of the macro with BRIO_SRAM_PDK_MODEL. No reset and no flop here.
module brio_sram_1p (
    input  logic        clk_i,
    input  logic        req_i,    // an access is on the macro pins in this cycle
    input  logic        we_i,     // 1 = write, 0 = read (with req_i)
    input  logic [11:0] addr_i,
    input  logic [ 7:0] wdata_i,
    output logic [ 7:0] rdata_o   // the last read's byte, valid at the second edge after it
);
  localparam logic [7:0] WRITE_WHOLE_BYTE = 8'hFF;
  localparam logic DLY_RECOMMENDED = 1'b1;  // the datasheet's recommended A_DLY level
  localparam logic BIST_OFF = 1'b0;
  localparam logic [11:0] BIST_ADDR_OFF = '0;
  localparam logic [7:0] BIST_DATA_OFF = '0;

  logic sram_men;
  logic sram_wen;
  logic sram_ren;

  // Write-through (A_WEN and A_REN together) is never used.
  assign sram_men = req_i;
  assign sram_wen = req_i && we_i;
  assign sram_ren = req_i && !we_i;

`ifdef SYNTHESIS
  `define BRIO_SRAM_MACRO
`elsif BRIO_SRAM_PDK_MODEL
  `define BRIO_SRAM_MACRO
`endif

`ifdef BRIO_SRAM_MACRO
  RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (sram_men),
      .A_WEN      (sram_wen),
      .A_REN      (sram_ren),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (DLY_RECOMMENDED),
      .A_DOUT     (rdata_o),
      .A_BM       (WRITE_WHOLE_BYTE),
      .A_BIST_CLK (BIST_OFF),
      .A_BIST_EN  (BIST_OFF),
      .A_BIST_MEN (BIST_OFF),
      .A_BIST_WEN (BIST_OFF),
      .A_BIST_REN (BIST_OFF),
      .A_BIST_ADDR(BIST_ADDR_OFF),
      .A_BIST_DIN (BIST_DATA_OFF),
      .A_BIST_BM  (BIST_DATA_OFF)
  );
`else
  brio_sram_1p_model u_model (
      .A_CLK      (clk_i),
      .A_MEN      (sram_men),
      .A_WEN      (sram_wen),
      .A_REN      (sram_ren),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (DLY_RECOMMENDED),
      .A_DOUT     (rdata_o),
      .A_BM       (WRITE_WHOLE_BYTE),
      .A_BIST_CLK (BIST_OFF),
      .A_BIST_EN  (BIST_OFF),
      .A_BIST_MEN (BIST_OFF),
      .A_BIST_WEN (BIST_OFF),
      .A_BIST_REN (BIST_OFF),
      .A_BIST_ADDR(BIST_ADDR_OFF),
      .A_BIST_DIN (BIST_DATA_OFF),
      .A_BIST_BM  (BIST_DATA_OFF)
  );
`endif

  `undef BRIO_SRAM_MACRO

  // ---------------------------------------------------------------------------------------
  // Assertions: also hold with the PDK's model, which checks none of them
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_idle_after_read :
  assert property (@(posedge clk_i) req_i && !we_i |=> !req_i);
  a_request_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i, wdata_i}));
`endif

endmodule
