module sey_regfile_chk
  import sey_pkg::*;
#(
    parameter int PlainW  = 1,
    parameter int ActiveW = 1,
    parameter int PulseW  = 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    phase_i,
    input logic                    apply_shadow_i,
    input logic                    write_i,
    input logic                    pending_i,
    input logic                    apply_i,
    input logic [      PlainW-1:0] plain_i,
    input logic [     ActiveW-1:0] active_i,
    input logic [      PulseW-1:0] pulse_i,
    input logic [             1:0] shadow_status_i,
    input logic [LatencyAddrW-1:0] depth_i,
    input logic [     WindowW-1:0] window_i,
    input logic [         BxW-1:0] orbit_i,
    input logic [             7:0] err_consecutive_i,
    input logic [             7:0] err_in_span_i,
    input logic [             3:0] order_slip_i,
    input logic [  StubCountW-1:0] trunc_limit_i
);

  // one write in flight, landed by the end of the crossing
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !pending_i)
  else $error("register write while another is pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_i && $past(pending_i) |-> apply_i)
  else $error("pending write outlived its crossing");

  // configuration moves only at a crossing boundary
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(plain_i) |-> $past(phase_i))
  else $error("configuration changed inside a crossing");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      active_i
  ) |-> $past(
      apply_shadow_i
  ))
  else $error("active timing configuration changed without apply");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (|pulse_i) |-> $past(phase_i))
  else $error("command pulse inside a crossing");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (|pulse_i) |=> !(|pulse_i))
  else $error("command pulse longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&shadow_status_i))
  else $error("shadow status both applied and pending");

  // values as the units see them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      depth_i >= LatencyAddrW'(DepthMin) && window_i >= WindowW'(1) &&
      window_i <= WindowW'(WindowMax) && orbit_i >= BxW'(OrbitMin))
  else $error("shadowed configuration outside its range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_consecutive_i != '0 && err_in_span_i != '0 && order_slip_i != '0 &&
      trunc_limit_i != '0 && trunc_limit_i <= StubCountW'(TruncMax))
  else $error("configuration outside its range");

endmodule
