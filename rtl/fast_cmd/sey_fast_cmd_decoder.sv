module sey_fast_cmd_decoder
  import sey_pkg::*;
(
    input  logic [   FcmdW-1:0] byte_i,
    output logic                l1a_o,
    output logic [CmdCodeW-1:0] code_o,
    output logic                single_o,
    output logic                double_o
);

  localparam int SyndromeW = 3;
  localparam int DataW = 4;

  // byte positions of d0 to d3
  localparam int DataPosition[DataW] = '{2, 4, 5, 6};

  logic [SyndromeW-1:0] syndrome;
  logic                 parity_odd;
  logic [    DataW-1:0] data;

  // syndrome names the position (index plus one) of a single error in bits 6:0
  assign syndrome[0] = byte_i[0] ^ byte_i[2] ^ byte_i[4] ^ byte_i[6];
  assign syndrome[1] = byte_i[1] ^ byte_i[2] ^ byte_i[5] ^ byte_i[6];
  assign syndrome[2] = byte_i[3] ^ byte_i[4] ^ byte_i[5] ^ byte_i[6];
  assign parity_odd  = ^byte_i;

  // a single error on a parity bit leaves the data as received
  always_comb begin
    for (int index = 0; index < DataW; index++) begin
      data[index] = byte_i[DataPosition[index]] ^
          (parity_odd && syndrome == SyndromeW'(DataPosition[index] + 1));
    end
  end

  assign l1a_o    = data[3];
  assign code_o   = data[2:0];
  assign single_o = parity_odd;
  assign double_o = !parity_odd && syndrome != '0;

endmodule
