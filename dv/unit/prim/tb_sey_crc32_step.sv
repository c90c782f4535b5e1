module tb_sey_crc32_step;

  import "DPI-C" function int unsigned zlib_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );

  localparam logic [31:0] Init = 32'hFFFF_FFFF;
  localparam logic [31:0] FinalXor = 32'hFFFF_FFFF;
  localparam int Steps = 20000;
  localparam int Streams = 2000;

  logic [31:0] crc_in;
  logic [31:0] data;
  logic [31:0] crc_out;

  int          passed = 0;
  int          failed = 0;
  int          errors;

  sey_crc32_step u_dut (
      .crc_i (crc_in),
      .data_i(data),
      .crc_o (crc_out)
  );

  task automatic note(string what);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches", what, errors);
    end
  endtask

  initial begin
    // one step from any register value
    errors = 0;
    for (int step = 0; step < Steps; step++) begin
      logic [31:0] expected;
      crc_in = $urandom();
      data   = $urandom();
      if (step < 32) data = 32'h1 << step;
      if (step == 32) data = '0;
      #1;
      expected = zlib_crc32_word(crc_in ^ FinalXor, data) ^ FinalXor;
      if (crc_out !== expected) begin
        errors++;
        if (errors <= 5) $display("  crc %h data %h: %h, zlib %h", crc_in, data, crc_out, expected);
      end
    end
    note($sformatf("%0d single steps against zlib", Steps));

    // whole streams from the initial value, final value after the xor
    errors = 0;
    for (int stream = 0; stream < Streams; stream++) begin
      int unsigned reference;
      int length;
      reference = 0;
      length = int'($urandom_range(141, 1));
      crc_in = Init;
      for (int word = 0; word < length; word++) begin
        data = $urandom();
        #1;
        reference = zlib_crc32_word(reference, data);
        crc_in = crc_out;
      end
      if ((crc_in ^ FinalXor) !== reference) begin
        errors++;
        if (errors <= 5)
          $display(
              "  stream %0d of %0d words: %h, zlib %h", stream, length, crc_in ^ FinalXor, reference
          );
      end
    end
    note($sformatf("%0d streams of 1 to 141 words against zlib", Streams));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
