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

  function automatic logic [Bits-1:0] random_word();
    logic [Bits-1:0] word = '0;
    for (int low = 0; low < Bits; low += ChunkW) begin
      word = (word << ChunkW) | Bits'($urandom());
    end
    return word;
  endfunction

  task automatic flip_bit(input int addr, input int bit_index);
    if (addr < 0 || addr >= Words || bit_index < 0 || bit_index >= Bits) begin
      $fatal(1, "%m: flip_bit(%0d, %0d) outside %0d x %0d", addr, bit_index, Words, Bits);
    end
    memory[addr][bit_index] = ~memory[addr][bit_index];
  endtask

  // testbench access by instance, so that tests need no hierarchical path
  /* verilator lint_off DECLFILENAME */
  class access extends sey_sram_model_pkg::sram_handle;
    function new(string instance_path);
      super.new(instance_path, Words, Bits);
    endfunction

    virtual task flip(int address, int index);
      flip_bit(address, index);
    endtask

    virtual function logic [63:0] peek(int address);
      if (address < 0 || address >= Words) begin
        $fatal(1, "%s: peek(%0d) outside %0d words", path, address, Words);
      end
      return 64'(memory[address]);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  access handle;

  // power-up content is random
  initial begin
    handle = new($sformatf("%m"));
    sey_sram_model_pkg::register(handle);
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
