module sey_secded_enc #(
    parameter int DataW  = 34,
    parameter int CheckW = 7
) (
    input  logic [       DataW-1:0] data_i,
    output logic [DataW+CheckW-1:0] code_o
);

  import sey_pkg::hsiao_column;

  localparam int ColumnW = 8;

  logic [CheckW-1:0] column[DataW];
  logic [CheckW-1:0] check;

  // parity-check matrix
  for (genvar index = 0; index < DataW; index++) begin : gen_column
    localparam logic [ColumnW-1:0] Column = hsiao_column(CheckW, index);
    assign column[index] = Column[CheckW-1:0];
  end

  always_comb begin
    check = '0;
    for (int index = 0; index < DataW; index++) begin
      check ^= column[index] & {CheckW{data_i[index]}};
    end
  end

  assign code_o = {check, data_i};

endmodule
