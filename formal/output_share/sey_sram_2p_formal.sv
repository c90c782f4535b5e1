module sey_sram_2p_formal #(
    parameter int AddrW = 9,
    parameter int Words = 32,
    parameter int Bits  = 32
) (
    input  logic             a_clk_i,
    input  logic             a_enable_i,
    input  logic             a_write_i,
    input  logic             a_read_i,
    input  logic [AddrW-1:0] a_addr_i,
    input  logic [ Bits-1:0] a_wdata_i,
    input  logic [ Bits-1:0] a_wmask_i,
    input  logic             a_delay_i,
    input  logic             a_bist_enable_i,
    input  logic             b_clk_i,
    input  logic             b_enable_i,
    input  logic             b_write_i,
    input  logic             b_read_i,
    input  logic [AddrW-1:0] b_addr_i,
    input  logic             b_delay_i,
    input  logic             b_bist_enable_i,
    output logic [ Bits-1:0] b_rdata_o
);

  localparam int WordAddrW = $clog2(Words);
  localparam int IndexW = $clog2(Bits);

  logic [  Bits-1:0] memory       [Words];
  logic [  Bits-1:0] rdata_q;

  // Up to two bits of a read may flip. The harness decides which upsets a word may take.
  (* anyseq *)logic              flip_a;
  (* anyseq *)logic              flip_b;
  (* anyseq *)logic [IndexW-1:0] flip_index_a;
  (* anyseq *)logic [IndexW-1:0] flip_index_b;
  logic [  Bits-1:0] flips;

  assign flips = (flip_a ? Bits'(1) << flip_index_a : '0) ^ (flip_b ? Bits'(1) << flip_index_b : '0);

  // port A writes whole words and port B reads
  always_ff @(posedge a_clk_i) begin
    if (a_enable_i && a_write_i) begin
      memory[a_addr_i[WordAddrW-1:0]] <= a_wdata_i;
    end
  end

  always_ff @(posedge b_clk_i) begin
    if (b_enable_i && b_read_i) begin
      rdata_q <= memory[b_addr_i[WordAddrW-1:0]] ^ flips;
    end
  end

  assign b_rdata_o = rdata_q;

  // A read of the word written at the same edge is undefined in the macro, so the ports must
  // never meet.
  always_comb begin
    assert (a_delay_i && b_delay_i);
    assert (!a_bist_enable_i && !b_bist_enable_i);
    assert (!(a_enable_i && a_read_i) && !(b_enable_i && b_write_i));
    assert (!(a_enable_i && a_write_i) || a_wmask_i == '1);
    assert (!(a_enable_i && a_write_i && b_enable_i && b_read_i && a_addr_i == b_addr_i));
  end

`ifdef VERILATOR
  // simulation draws the upsets that the harness allows
  int unsigned flip_percent;

  initial flip_percent = $urandom_range(20);

  always @(negedge b_clk_i) begin
    flip_a <= $urandom_range(99) < flip_percent;
    flip_b <= $urandom_range(99) < flip_percent;
    flip_index_a <= IndexW'($urandom_range(Bits - 1));
    flip_index_b <= IndexW'($urandom_range(Bits - 1));
  end

  delay_tied :
  assert property (@(posedge a_clk_i) a_delay_i && b_delay_i);
  bist_off :
  assert property (@(posedge a_clk_i) !a_bist_enable_i && !b_bist_enable_i);
  port_roles :
  assert property (@(posedge a_clk_i) !(a_enable_i && a_read_i) && !(b_enable_i && b_write_i));
  whole_words :
  assert property (@(posedge a_clk_i) !(a_enable_i && a_write_i) || a_wmask_i == '1);
  ports_apart :
  assert property (@(posedge a_clk_i)
      !(a_enable_i && a_write_i && b_enable_i && b_read_i && a_addr_i == b_addr_i));
`endif

endmodule
