module sey_ram_1p #(
    parameter int Depth = 1024,
    parameter int Width = 656
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic [        Width-1:0] wmask_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int MacroW = (Depth == 256 && Width <= 32) ? 32 : (Depth == 256 && Width <= 48) ? 48 : 64;
  localparam int Tiles = (Width + MacroW - 1) / MacroW;
  localparam int PaddedW = Tiles * MacroW;

  logic               enable;
  logic               write;
  logic               read;
  logic [PaddedW-1:0] wdata;
  logic [PaddedW-1:0] wmask;
  // the pad bits of the last tile are never written and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedW-1:0] rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  if (Depth != 64 && Depth != 256 && Depth != 512 && Depth != 1024) begin : gen_depth_check
    $error("sey_ram_1p has no macro of depth %0d", Depth);
  end

  assign enable = req_i;
  assign write  = req_i & we_i;
  assign read   = req_i & ~we_i;
  assign wdata  = PaddedW'(wdata_i);
  assign wmask  = PaddedW'(wmask_i);

  // macro tiles side by side
  for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
    localparam int Low = tile * MacroW;

    if (Depth == 64) begin : gen_macro
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata[Low+:MacroW]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata[Low+:MacroW]),
          .A_BM       (wmask[Low+:MacroW]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Depth == 256 && MacroW == 32) begin : gen_macro
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata[Low+:MacroW]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata[Low+:MacroW]),
          .A_BM       (wmask[Low+:MacroW]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Depth == 256 && MacroW == 48) begin : gen_macro
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata[Low+:MacroW]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata[Low+:MacroW]),
          .A_BM       (wmask[Low+:MacroW]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Depth == 256) begin : gen_macro
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata[Low+:MacroW]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata[Low+:MacroW]),
          .A_BM       (wmask[Low+:MacroW]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Depth == 512) begin : gen_macro
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata[Low+:MacroW]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata[Low+:MacroW]),
          .A_BM       (wmask[Low+:MacroW]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Depth == 1024) begin : gen_macro
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (enable),
          .A_WEN      (write),
          .A_REN      (read),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata[Low+:MacroW]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata[Low+:MacroW]),
          .A_BM       (wmask[Low+:MacroW]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end

  assign rdata_o = rdata[Width-1:0];

endmodule
