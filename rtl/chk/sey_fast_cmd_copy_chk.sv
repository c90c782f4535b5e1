module sey_fast_cmd_copy_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic source_xing_i,
    input logic source_phase_i,
    input logic xing_i,
    input logic phase_i
);

  // same as the flywheel in every cycle
  a_xing_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_i == source_xing_i);

  a_phase_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_i == source_phase_i);

endmodule
