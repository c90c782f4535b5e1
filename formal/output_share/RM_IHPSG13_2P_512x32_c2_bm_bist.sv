`ifndef SEY_KEPT_WORDS
`define SEY_KEPT_WORDS 32
`endif

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  // port A is never read
  assign A_DOUT = '0;

  // The harness keeps at most SEY_KEPT_WORDS words in each FIFO, 32 unless a task sets it, so the
  // model keeps as many and drops the high address bits.
  sey_sram_2p_formal #(
      .AddrW(9),
      .Words(`SEY_KEPT_WORDS),
      .Bits (32)
  ) u_core (
      .a_clk_i        (A_CLK),
      .a_enable_i     (A_MEN),
      .a_write_i      (A_WEN),
      .a_read_i       (A_REN),
      .a_addr_i       (A_ADDR),
      .a_wdata_i      (A_DIN),
      .a_wmask_i      (A_BM),
      .a_delay_i      (A_DLY),
      .a_bist_enable_i(A_BIST_EN),
      .b_clk_i        (B_CLK),
      .b_enable_i     (B_MEN),
      .b_write_i      (B_WEN),
      .b_read_i       (B_REN),
      .b_addr_i       (B_ADDR),
      .b_delay_i      (B_DLY),
      .b_bist_enable_i(B_BIST_EN),
      .b_rdata_o      (B_DOUT)
  );

endmodule
