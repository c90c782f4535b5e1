module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  // The harness keeps fewer than 32 words in each FIFO, so the model keeps 32 words and drops the
  // high address bits.
  localparam int Words = 32;
  localparam int WordAddrW = $clog2(Words);
  localparam int Bits = 32;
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
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR[WordAddrW-1:0]] <= A_DIN;
    end
  end

  always_ff @(posedge B_CLK) begin
    if (B_MEN && B_REN) begin
      rdata_q <= memory[B_ADDR[WordAddrW-1:0]] ^ flips;
    end
  end

  assign A_DOUT = '0;
  assign B_DOUT = rdata_q;

  // A read of the word written at the same edge is undefined in the macro, so the ports must
  // never meet.
  always_comb begin
    assert (A_DLY && B_DLY);
    assert (!A_BIST_EN && !B_BIST_EN);
    assert (!(A_MEN && A_REN) && !(B_MEN && B_WEN));
    assert (!(A_MEN && A_WEN) || A_BM == '1);
    assert (!(A_MEN && A_WEN && B_MEN && B_REN && A_ADDR == B_ADDR));
  end

`ifdef VERILATOR
  // simulation draws the upsets that the harness allows
  int unsigned flip_percent;

  initial flip_percent = $urandom_range(20);

  always @(negedge B_CLK) begin
    flip_a <= $urandom_range(99) < flip_percent;
    flip_b <= $urandom_range(99) < flip_percent;
    flip_index_a <= IndexW'($urandom_range(Bits - 1));
    flip_index_b <= IndexW'($urandom_range(Bits - 1));
  end

  delay_tied :
  assert property (@(posedge A_CLK) A_DLY && B_DLY);
  bist_off :
  assert property (@(posedge A_CLK) !A_BIST_EN && !B_BIST_EN);
  port_roles :
  assert property (@(posedge A_CLK) !(A_MEN && A_REN) && !(B_MEN && B_WEN));
  whole_words :
  assert property (@(posedge A_CLK) !(A_MEN && A_WEN) || A_BM == '1);
  ports_apart :
  assert property (@(posedge A_CLK) !(A_MEN && A_WEN && B_MEN && B_REN && A_ADDR == B_ADDR));
`endif

endmodule
