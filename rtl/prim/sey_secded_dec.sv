module sey_secded_dec #(
    parameter int DataW  = 34,
    parameter int CheckW = 7
) (
    input  logic [DataW+CheckW-1:0] code_i,
    output logic [       DataW-1:0] data_o,
    output logic                    single_o,
    output logic                    double_o
);

  import sey_pkg::hsiao_column;

  localparam int ColumnW = 8;

  logic [CheckW-1:0] column    [DataW];
  logic [ DataW-1:0] data;
  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] flip;
  logic              check_hit;

  assign data = code_i[DataW-1:0];

  // parity-check matrix
  for (genvar index = 0; index < DataW; index++) begin : gen_column
    localparam logic [ColumnW-1:0] Column = hsiao_column(CheckW, index);
    assign column[index] = Column[CheckW-1:0];
  end

  // syndrome
  always_comb begin
    syndrome = code_i[DataW+CheckW-1:DataW];
    for (int index = 0; index < DataW; index++) begin
      syndrome ^= column[index] & {CheckW{data[index]}};
    end
  end

  // locate
  for (genvar index = 0; index < DataW; index++) begin : gen_flip
    assign flip[index] = (syndrome == column[index]);
  end
  assign check_hit = (|syndrome) & ~|(syndrome & (syndrome - 1'b1));

  // every column has odd weight, so an even nonzero syndrome never matches one
  assign data_o    = data ^ flip;
  assign single_o  = (|flip) | check_hit;
  assign double_o  = (|syndrome) & ~single_o;

endmodule
