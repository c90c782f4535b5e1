module sey_sram_1p_model #(
    parameter int Words = 64,
    parameter int Bits  = 64
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic                     read_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [         Bits-1:0] wdata_i,
    input  logic [         Bits-1:0] wmask_i,
    input  logic                     delay_i,
    input  logic                     bist_enable_i,
    output logic [         Bits-1:0] rdata_o
);

  localparam int ChunkW = 32;

  logic [Bits-1:0] memory  [Words];
  logic [Bits-1:0] rdata_q;
  logic [Bits-1:0] merged;

  // one chunk wider than the word, to avoid a shift by the whole width of a 32-bit word
  function automatic logic [Bits-1:0] random_word();
    logic [Bits+ChunkW-1:0] word = '0;
    for (int low = 0; low < Bits; low += ChunkW) begin
      word = (word << ChunkW) | (Bits + ChunkW)'($urandom());
    end
    return word[Bits-1:0];
  endfunction

  task automatic flip_bit(input int addr, input int bit_index);
    if (addr < 0 || addr >= Words || bit_index < 0 || bit_index >= Bits) begin
      $fatal(1, "%m: flip_bit(%0d, %0d) outside %0d x %0d", addr, bit_index, Words, Bits);
    end
    memory[addr][bit_index] = ~memory[addr][bit_index];
  endtask

  int instance_id;

  // testbench requests to this instance
  always @(sey_sram_model_pkg::request) begin
    if (sey_sram_model_pkg::target == instance_id) begin
      if (sey_sram_model_pkg::operation == sey_sram_model_pkg::OpFlip) begin
        flip_bit(sey_sram_model_pkg::address, sey_sram_model_pkg::index);
      end else begin
        sey_sram_model_pkg::image = new[Words];
        foreach (sey_sram_model_pkg::image[address]) begin
          sey_sram_model_pkg::image[address] = 64'(memory[address]);
        end
      end
      sey_sram_model_pkg::served++;
    end
  end

  // power-up content is random
  initial begin
    instance_id = sey_sram_model_pkg::register($sformatf("%m"), Words, Bits);
    for (int addr = 0; addr < Words; addr++) begin
      memory[addr] = random_word();
    end
    rdata_q = random_word();
  end

  assign merged  = (memory[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
  assign rdata_o = rdata_q;

  // one port: read, bit-masked write, or write-through
  always @(posedge clk_i) begin
    if (bist_enable_i) begin
      $error("%m: BIST mode is not modelled");
    end else if (enable_i) begin
      if (!delay_i) begin
        $error("%m: A_DLY must be tied to 1");
      end
      if (write_i) begin
        memory[addr_i] <= merged;
        if (read_i) begin
          rdata_q <= merged;
        end
      end else if (read_i) begin
        rdata_q <= memory[addr_i];
      end
    end
  end

endmodule
