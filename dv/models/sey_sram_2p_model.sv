module sey_sram_2p_model #(
    parameter int Words = 512,
    parameter int Bits  = 32
) (
    input  logic                     a_clk_i,
    input  logic                     a_enable_i,
    input  logic                     a_write_i,
    input  logic                     a_read_i,
    input  logic [$clog2(Words)-1:0] a_addr_i,
    input  logic [         Bits-1:0] a_wdata_i,
    input  logic [         Bits-1:0] a_wmask_i,
    input  logic                     a_delay_i,
    input  logic                     a_bist_enable_i,
    input  logic                     b_clk_i,
    input  logic                     b_enable_i,
    input  logic                     b_write_i,
    input  logic                     b_read_i,
    input  logic [$clog2(Words)-1:0] b_addr_i,
    input  logic                     b_delay_i,
    input  logic                     b_bist_enable_i,
    output logic [         Bits-1:0] b_rdata_o
);

  localparam int ChunkW = 32;

  logic [Bits-1:0] memory   [Words];
  logic [Bits-1:0] rdata_q;
  logic [Bits-1:0] merged;
  logic            a_writes;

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

  assign merged    = (memory[a_addr_i] & ~a_wmask_i) | (a_wdata_i & a_wmask_i);
  assign a_writes  = a_enable_i && a_write_i && !a_bist_enable_i;
  assign b_rdata_o = rdata_q;

  // port A: bit-masked write
  always @(posedge a_clk_i) begin
    if (a_bist_enable_i) begin
      $error("%m: BIST mode is not modelled on port A");
    end else if (a_enable_i) begin
      if (!a_delay_i) begin
        $error("%m: A_DLY must be tied to 1");
      end
      if (a_read_i) begin
        $error("%m: reads on port A are not modelled");
      end
      if (a_write_i) begin
        memory[a_addr_i] <= merged;
      end
    end
  end

  // port B: one-cycle read
  always @(posedge b_clk_i) begin
    if (b_bist_enable_i) begin
      $error("%m: BIST mode is not modelled on port B");
    end else if (b_enable_i) begin
      if (!b_delay_i) begin
        $error("%m: B_DLY must be tied to 1");
      end
      if (b_write_i) begin
        $error("%m: writes on port B are not modelled");
      end
      // the macro has no conflict handling between its ports
      if (b_read_i && a_writes && a_addr_i == b_addr_i) begin
        $error("%m: port B reads address %0d while port A writes it", b_addr_i);
      end
      if (b_read_i) begin
        rdata_q <= memory[b_addr_i];
      end
    end
  end

endmodule
