// tb_sram_probe: bound into every brio_sram_1p_model of tb_pmem. It reports the macro pins of
// each cycle to the bench at the falling edge, when they have settled, and every change of them
// as it happens; it applies the bench's stuck-at faults to its own bank through the model's hook.
module tb_sram_probe (
    input logic        A_CLK,
    input logic        A_MEN,
    input logic        A_WEN,
    input logic        A_REN,
    input logic [11:0] A_ADDR,
    input logic [ 7:0] A_DIN
);

  int probe_id;

  initial begin
    probe_id = -1;
    #(0.1);
    probe_id = tb_pmem.register_probe($sformatf("%m"));
    tb_pmem.probe_change(probe_id, A_MEN, A_WEN, A_REN, A_ADDR, A_DIN);
  end

  always @(negedge A_CLK) begin
    if (probe_id >= 0) tb_pmem.probe_sample(probe_id, A_MEN, A_WEN, A_REN, A_ADDR, A_DIN);
  end

  // Every pin change, also between clk_i edges: a reset between edges must move none of them.
  always @(A_MEN or A_WEN or A_REN or A_ADDR or A_DIN) begin
    if (probe_id >= 0) tb_pmem.probe_change(probe_id, A_MEN, A_WEN, A_REN, A_ADDR, A_DIN);
  end

  always @(tb_pmem.fault_request) begin
    if (probe_id == tb_pmem.fault_probe) begin
      if (tb_pmem.fault_clear) brio_sram_1p_model.clear_faults();
      else
        brio_sram_1p_model.set_stuck_at(tb_pmem.fault_word, tb_pmem.fault_bit, tb_pmem.fault_value);
    end
  end

endmodule
