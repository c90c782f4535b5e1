module sey_ram_2p #(
    parameter int Depth = 512,
    parameter int Width = 48
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int MacroDepth = 512;
  localparam int MacroAddrW = $clog2(MacroDepth);
  localparam int WideW = 32;
  localparam int NarrowW = 16;
  localparam int WideTiles = Width / WideW;
  localparam int RestW = Width - WideTiles * WideW;
  localparam int NarrowTiles = (RestW > 0 && RestW <= NarrowW) ? 1 : 0;
  localparam int Tiles = WideTiles + ((RestW > NarrowW) ? 1 : 0);
  localparam int PaddedW = Tiles * WideW + NarrowTiles * NarrowW;

  logic [MacroAddrW-1:0] waddr;
  logic [MacroAddrW-1:0] raddr;
  logic [   PaddedW-1:0] wdata;
  // the pad bits of the last tile are written but never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedW-1:0] rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  if (Depth > MacroDepth) begin : gen_depth_check
    $error("sey_ram_2p has no macro of depth %0d", Depth);
  end

  // a shallower RAM uses the low addresses of the macros
  assign waddr = MacroAddrW'(waddr_i);
  assign raddr = MacroAddrW'(raddr_i);
  assign wdata = PaddedW'(wdata_i);

  // 32-bit tiles, port A writes and port B reads
  for (genvar tile = 0; tile < Tiles; tile++) begin : gen_wide
    localparam int Low = tile * WideW;

    // port A is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WideW-1:0] write_side;
    /* verilator lint_on UNUSEDSIGNAL */

    RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (we_i),
        .A_WEN      (we_i),
        .A_REN      (1'b0),
        .A_ADDR     (waddr),
        .A_DIN      (wdata[Low+:WideW]),
        .A_DLY      (1'b1),
        .A_DOUT     (write_side),
        .A_BM       ({WideW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk_i),
        .B_MEN      (re_i),
        .B_WEN      (1'b0),
        .B_REN      (re_i),
        .B_ADDR     (raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rdata[Low+:WideW]),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end

  // 16-bit tile for the top bits
  for (genvar tile = 0; tile < NarrowTiles; tile++) begin : gen_narrow
    localparam int Low = Tiles * WideW + tile * NarrowW;

    // port A is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NarrowW-1:0] write_side;
    /* verilator lint_on UNUSEDSIGNAL */

    RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (we_i),
        .A_WEN      (we_i),
        .A_REN      (1'b0),
        .A_ADDR     (waddr),
        .A_DIN      (wdata[Low+:NarrowW]),
        .A_DLY      (1'b1),
        .A_DOUT     (write_side),
        .A_BM       ({NarrowW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk_i),
        .B_MEN      (re_i),
        .B_WEN      (1'b0),
        .B_REN      (re_i),
        .B_ADDR     (raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rdata[Low+:NarrowW]),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end

  assign rdata_o = rdata[Width-1:0];

endmodule
