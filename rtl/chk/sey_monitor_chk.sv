module sey_monitor_chk
  import sey_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [NumMonEvents-1:0]               event_pulse_i,
    input logic                                  alarm_seu_i,
    input logic [NumMonEvents-1:0][CounterW-1:0] counter_i,
    input logic [NumMonEvents-1:0]               counter_clear_i,
    input logic [      AlarmW-1:0]               alarm_i,
    input logic [      AlarmW-1:0]               alarm_clear_i,
    input logic [      AlarmW-1:0]               irq_mask_i,
    input logic                                  irq_i
);

  localparam int Memories = 6;

  // Event and alarm numbers are written out as the specification's tables give them, rather than
  // taken from the package names that the monitor uses, so a wrong mapping there shows up here.
  function automatic logic [NumMonEvents-1:0] alarm_events(input int alarm);
    logic [NumMonEvents-1:0] events;
    events = '0;
    case (alarm)
      0: events[0] = 1'b1;
      1: begin
        for (int memory = 0; memory < Memories; memory++) events[1+2*memory] = 1'b1;
        {events[34], events[36], events[38]} = 3'b111;
      end
      2: begin
        for (int memory = 0; memory < Memories; memory++) events[2+2*memory] = 1'b1;
        {events[35], events[37], events[39]} = 3'b111;
      end
      3: events[21] = 1'b1;
      4: {events[20], events[30]} = 2'b11;
      5: events[22] = 1'b1;
      6: events[23] = 1'b1;
      7: events[24] = 1'b1;
      8: {events[25], events[26]} = 2'b11;
      9: events[28] = 1'b1;
      10: events[29] = 1'b1;
      11: events[14] = 1'b1;
      12: events[15] = 1'b1;
      13: events[16] = 1'b1;
      14: events[17] = 1'b1;
      15: events[18] = 1'b1;
      16: {events[32], events[33]} = 2'b11;
      17: events[31] = 1'b1;
      default: ;
    endcase
    return events;
  endfunction

  // events of the cycle, with an upset of the alarm register as an SEU
  logic [NumMonEvents-1:0] events;
  logic [      AlarmW-1:0] sources;
  logic [      AlarmW-1:0] alarm_next;

  always_comb begin
    events = event_pulse_i;
    events[0] = event_pulse_i[0] | alarm_seu_i;
  end

  for (genvar alarm = 0; alarm < AlarmW; alarm++) begin : gen_source
    assign sources[alarm] = |(events & alarm_events(alarm));
  end

  assert property (@(posedge clk_i) !rst_ni |=> !irq_i)
  else $error("irq high after reset");

  assert property (@(posedge clk_i) !rst_ni |=> alarm_i == '0)
  else $error("alarm set after reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_i == $past(
      |(alarm_i & ~irq_mask_i)
  ))
  else $error("irq does not follow the unmasked alarms");

  // Sticky alarms, a source beats a clear. A cycle in which the alarm copies disagree is skipped,
  // because two upset copies win the vote and the register then holds the upset value.
  assign alarm_next = sources | (alarm_i & ~alarm_clear_i);

  for (genvar alarm = 0; alarm < AlarmW; alarm++) begin : gen_alarm
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ##1 alarm_seu_i || alarm_i[alarm] == $past(
        alarm_next[alarm]
    ))
    else $error("alarm %0d does not follow its sources", alarm);
  end

  // counters clear first and never wrap
  for (genvar index = 0; index < NumMonEvents; index++) begin : gen_counter
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        counter_clear_i[index] |=> counter_i[index] == '0)
    else $error("counter not cleared");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !counter_clear_i[index] && events[index] && counter_i[index] != '1 |=>
        counter_i[index] == $past(
        counter_i[index]
    ) + 1'b1)
    else $error("event not counted");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !counter_clear_i[index] && (!events[index] || counter_i[index] == '1) |=>
        counter_i[index] == $past(
        counter_i[index]
    ))
    else $error("counter moved without an event");
  end

endmodule
