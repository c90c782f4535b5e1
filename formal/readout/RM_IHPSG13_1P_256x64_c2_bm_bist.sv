module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int Words = 256;
  localparam int Bits = 64;

  // Up to two bits of a read may flip, both within bits 18 to 40 of the macro. In the two-link
  // ring those are bits of the first link's code word in the first macro and padding in the
  // second, so only the first link sees upsets, and it may see uncorrectable ones.
  localparam int FlipLow = 18;
  localparam int FlipHigh = 40;

  logic [Bits-1:0] memory       [Words];
  logic [Bits-1:0] rdata_q;

  (* anyseq *)logic            flip_a;
  (* anyseq *)logic            flip_b;
  (* anyseq *)logic [     5:0] flip_index_a;
  (* anyseq *)logic [     5:0] flip_index_b;
  logic [Bits-1:0] flips;

  assign flips = (flip_a ? Bits'(1) << flip_index_a : '0) ^ (flip_b ? Bits'(1) << flip_index_b : '0);

  always_comb begin
    assume (flip_index_a >= 6'(FlipLow) && flip_index_a <= 6'(FlipHigh));
    assume (flip_index_b >= 6'(FlipLow) && flip_index_b <= 6'(FlipHigh));
  end

`ifdef VERILATOR
  // simulation draws the upsets, each read at a rate chosen once per seed
  localparam int unsigned FlipPercents[4] = '{0, 20, 50, 80};

  int unsigned flip_percent;

  initial begin
    flip_percent = FlipPercents[$urandom_range(3)];
    flip_index_a = 6'(FlipLow);
    flip_index_b = 6'(FlipLow);
  end

  always @(negedge A_CLK) begin
    flip_a <= $urandom_range(99) < flip_percent;
    flip_b <= $urandom_range(99) < flip_percent;
    flip_index_a <= 6'($urandom_range(FlipHigh, FlipLow));
    flip_index_b <= 6'($urandom_range(FlipHigh, FlipLow));
  end

  flip_range_a :
  assume property (@(posedge A_CLK) flip_index_a >= 6'(FlipLow) && flip_index_a <= 6'(FlipHigh));
  flip_range_b :
  assume property (@(posedge A_CLK) flip_index_b >= 6'(FlipLow) && flip_index_b <= 6'(FlipHigh));
  delay_tied :
  assert property (@(posedge A_CLK) A_DLY);
  whole_words :
  assert property (@(posedge A_CLK) !(A_MEN && A_WEN) || (A_DIN & ~A_BM) == '0);
`endif

`ifdef SEY_FREE_RAM
  // Proofs that do not follow the data leave the read port free in every cycle. That covers every
  // content and every upset, and keeps the array out of the induction.
  (* anyseq *) logic [Bits-1:0] free_data;

  assign A_DOUT = free_data;
`else
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= A_DIN;
    end else if (A_MEN && A_REN) begin
      rdata_q <= memory[A_ADDR] ^ flips;
    end
  end

  assign A_DOUT = rdata_q;
`endif

  // Whole words are written, which keeps one write port on the model. The wrapper masks only the
  // padding of its last macro, which it fills with zeros and never reads back.
  always_comb begin
    assert (A_DLY);
    assert (!A_BIST_EN);
    assert (!(A_MEN && A_WEN) || (A_DIN & ~A_BM) == '0);
  end

endmodule
