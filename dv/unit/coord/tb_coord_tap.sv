module tb_coord_tap (
    input logic        A_CLK,
    input logic        A_MEN,
    input logic        A_WEN,
    input logic        A_REN,
    input logic [ 7:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic [31:0] A_BM
);

  int tap_id;

  initial tap_id = tb_coord_pkg::register($sformatf("%m"));

  always @(posedge A_CLK) begin
    tb_coord_pkg::enable[tap_id]  = A_MEN;
    tb_coord_pkg::write[tap_id]   = A_WEN;
    tb_coord_pkg::read[tap_id]    = A_REN;
    tb_coord_pkg::address[tap_id] = A_ADDR;
    tb_coord_pkg::wdata[tap_id]   = A_DIN;
    tb_coord_pkg::wmask[tap_id]   = A_BM;
  end

endmodule
