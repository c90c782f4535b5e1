module sey_spy_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic xing_i,
    input logic phase_i,
    input logic strobe_i,
    input logic capture_i,
    input logic ram_read_i,
    input logic armed_i,
    input logic triggered_i,
    input logic done_i,
    input logic req_i,
    input logic ack_i
);

  // one capture write per row, never beside a read
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_i |-> strobe_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |-> xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(capture_i && ram_read_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read_i |-> done_i);

  // status: one state at a time, changing only at a crossing boundary
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({armed_i, triggered_i, done_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      {armed_i, triggered_i, done_i}
  ) |-> $past(
      phase_i
  ));

  // read handshake: request held until the one-cycle acknowledge two cycles later
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> req_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |=> !ack_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> $past(req_i, 2));

endmodule
