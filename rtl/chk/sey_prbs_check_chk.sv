module sey_prbs_check_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic capture_i,
    input logic enable_i,
    input logic locked_i,
    input logic error_i,
    input logic lock_loss_i
);

  // lock moves only after a capture cycle, or drops after the checker stops
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      locked_i
  ) |-> $past(
      capture_i || !enable_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(locked_i) |-> $past(enable_i));

  // errors are counted only while locked, and a lock loss is one of them
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_i |-> locked_i && capture_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_loss_i |-> error_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_loss_i |=> !locked_i);

endmodule
