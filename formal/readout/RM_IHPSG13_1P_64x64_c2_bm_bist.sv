module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 5:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int Words = 64;
  localparam int Bits = 64;

  logic [Bits-1:0] memory     [Words];
  logic [Bits-1:0] rdata_q;

  // any read may come back with one bit flipped, which the code corrects
  (* anyseq *)logic            flip;
  (* anyseq *)logic [     5:0] flip_index;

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
      rdata_q <= memory[A_ADDR] ^ (flip ? Bits'(1) << flip_index : '0);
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

`ifdef VERILATOR
  // simulation draws the upsets, each read at a rate chosen once per seed
  int unsigned flip_percent;

  initial flip_percent = $urandom_range(30);

  always @(negedge A_CLK) begin
    flip <= $urandom_range(99) < flip_percent;
    flip_index <= 6'($urandom());
  end

  delay_tied :
  assert property (@(posedge A_CLK) A_DLY);
  bist_off :
  assert property (@(posedge A_CLK) !A_BIST_EN);
  whole_words :
  assert property (@(posedge A_CLK) !(A_MEN && A_WEN) || (A_DIN & ~A_BM) == '0);
`endif

endmodule
