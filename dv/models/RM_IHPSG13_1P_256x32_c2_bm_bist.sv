module RM_IHPSG13_1P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    // BIST port is not modelled beyond A_BIST_EN
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM
    /* verilator lint_on UNUSEDSIGNAL */
);

  sey_sram_1p_model #(
      .Words(256),
      .Bits (32)
  ) u_core (
      .clk_i        (A_CLK),
      .enable_i     (A_MEN),
      .write_i      (A_WEN),
      .read_i       (A_REN),
      .addr_i       (A_ADDR),
      .wdata_i      (A_DIN),
      .wmask_i      (A_BM),
      .delay_i      (A_DLY),
      .bist_enable_i(A_BIST_EN),
      .rdata_o      (A_DOUT)
  );

  task automatic flip_bit(input int addr, input int bit_index);
    u_core.flip_bit(addr, bit_index);
  endtask

endmodule
