module sey_monitor_chk
  import sey_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [NumMonEvents-1:0]               event_i,
    input logic [NumMonEvents-1:0][CounterW-1:0] counter_i,
    input logic [NumMonEvents-1:0]               counter_clear_i,
    input logic [      AlarmW-1:0]               source_i,
    input logic [      AlarmW-1:0]               alarm_i,
    input logic [      AlarmW-1:0]               irq_mask_i,
    input logic                                  irq_i
);

  assert property (@(posedge clk_i) !rst_ni |=> !irq_i)
  else $error("irq high after reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_i == $past(
      |(alarm_i & ~irq_mask_i)
  ))
  else $error("irq does not follow the unmasked alarms");

  for (genvar bit_index = 0; bit_index < AlarmW; bit_index++) begin : gen_alarm
    assert property (@(posedge clk_i) disable iff (!rst_ni) source_i[bit_index] |=> alarm_i[bit_index])
    else $error("alarm source lost");
  end

  // counters clear first and never wrap
  for (genvar index = 0; index < NumMonEvents; index++) begin : gen_counter
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        counter_clear_i[index] |=> counter_i[index] == '0)
    else $error("counter not cleared");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !counter_clear_i[index] && event_i[index] && counter_i[index] != '1 |=>
        counter_i[index] == $past(
        counter_i[index]
    ) + 1'b1)
    else $error("event not counted");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !counter_clear_i[index] && counter_i[index] == '1 |=> counter_i[index] == '1)
    else $error("counter wrapped");
  end

endmodule
