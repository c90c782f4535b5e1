module sey_crc32_step (
    input  logic [31:0] crc_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam int CrcW = 32;
  localparam logic [CrcW-1:0] PolyReflected = 32'hEDB8_8320;

  // bytes in order from data_i[7:0], each least significant bit first, so
  // the stream bits are simply data_i[0] to data_i[31]
  always_comb begin
    crc_o = crc_i;
    for (int index = 0; index < CrcW; index++) begin
      if (crc_o[0] ^ data_i[index]) begin
        crc_o = (crc_o >> 1) ^ PolyReflected;
      end else begin
        crc_o = crc_o >> 1;
      end
    end
  end

endmodule
