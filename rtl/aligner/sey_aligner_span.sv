module sey_aligner_span
  import sey_pkg::*;
#(
    parameter int Links = NumLinks
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  load_i,
    input  logic [    $clog2(Links)-1:0]          link_i,
    input  logic [            Links-1:0][BxW-1:0] arrival_i,
    input  logic [            Links-1:0]          participating_i,
    input  logic [              BxW-1:0]          orbit_i,
    output logic [            Links-1:0]          span_o,
    output logic [      $clog2(Links):0]          count_o,
    output logic [$clog2(AlignSpan)-1:0]          extent_o
);

  localparam int ExtentW = $clog2(AlignSpan);
  localparam int Levels = $clog2(Links);

  // stage one: offsets of every link from link_i, modulo the orbit
  logic [Links-1:0]              member;
  logic [Links-1:0][ExtentW-1:0] offset;
  logic [Links-1:0]              span_q;
  logic [Links-1:0][ExtentW-1:0] offset_q;
  logic [  BxW-1:0]              base;

  assign base = arrival_i[link_i];

  for (genvar link = 0; link < Links; link++) begin : gen_offset
    logic [BxW:0] difference;
    logic [BxW:0] wrapped;

    assign difference = {1'b0, arrival_i[link]} - {1'b0, base};
    assign wrapped = difference[BxW] ? difference + {1'b0, orbit_i} : difference;
    assign member[link] = participating_i[link] & (wrapped < (BxW + 1)'(AlignSpan));
    assign offset[link] = wrapped[ExtentW-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      span_q   <= '0;
      offset_q <= '0;
    end else if (load_i) begin
      span_q   <= member;
      offset_q <= offset;
    end
  end

  // stage two: size and extent of the registered span
  logic [Levels:0][Links-1:0][ExtentW-1:0] largest;

  always_comb begin
    count_o = '0;
    for (int link = 0; link < Links; link++) begin
      count_o += ($clog2(Links) + 1)'(span_q[link]);
    end
  end

  // balanced tree of maxima
  always_comb begin
    largest = '0;
    for (int link = 0; link < Links; link++) begin
      largest[0][link] = span_q[link] ? offset_q[link] : '0;
    end
    for (int level = 1; level <= Levels; level++) begin
      for (int node = 0; node < (Links >> level); node++) begin
        if (largest[level-1][2*node] > largest[level-1][2*node+1]) begin
          largest[level][node] = largest[level-1][2*node];
        end else begin
          largest[level][node] = largest[level-1][2*node+1];
        end
      end
    end
  end

  assign extent_o = largest[Levels][0];
  assign span_o   = span_q;

endmodule
