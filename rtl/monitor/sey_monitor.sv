module sey_monitor
  import sey_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
           sey_mon_if.monitor mon,
    output logic              irq_o
);

  localparam logic [CounterW-1:0] CounterFull = '1;

  logic [NumMonEvents-1:0] event_hit;
  logic [NumMonEvents-1:0][CounterW-1:0] counter_q;
  logic [AlarmW-1:0] source;
  logic [AlarmW-1:0] alarm_q;
  logic [AlarmW-1:0] alarm_d;
  logic alarm_seu;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  logic irq_q;

  // an upset in the alarm register itself counts as an SEU here, because the
  // monitor has no SEU output of its own
  always_comb begin
    event_hit = mon.event_pulse;
    event_hit[MonSeu] = mon.event_pulse[MonSeu] | alarm_seu;
  end

  // event counters, clear before increment
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < NumMonEvents; index++) begin
        if (mon.counter_clear[index]) begin
          counter_q[index] <= '0;
        end else if (event_hit[index] && counter_q[index] != CounterFull) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
      end
    end
  end

  // alarm sources
  always_comb begin
    ecc_corrected = 1'b0;
    ecc_uncorrectable = 1'b0;
    for (int memory = 0; memory < NumMems; memory++) begin
      ecc_corrected |= event_hit[MonEccBase+2*memory];
      ecc_uncorrectable |= event_hit[MonEccBase+2*memory+1];
    end
    ecc_corrected |= event_hit[MonCoordCorrected] | event_hit[MonOutputCorrected] |
        event_hit[MonFramingCorrected];
    ecc_uncorrectable |= event_hit[MonCoordUncorrectable] | event_hit[MonOutputUncorrectable] |
        event_hit[MonFramingUncorrectable];

    source = '0;
    source[AlarmSeu] = event_hit[MonSeu];
    source[AlarmEccCorrected] = ecc_corrected;
    source[AlarmEccUncorrectable] = ecc_uncorrectable;
    source[AlarmLinkOutOfSync] = event_hit[MonOutOfSync];
    source[AlarmLinkError] = event_hit[MonLinkError] | event_hit[MonRxError];
    source[AlarmFcmdSingle] = event_hit[MonFcmdSingle];
    source[AlarmFcmdDouble] = event_hit[MonFcmdDouble];
    source[AlarmFcmdUnused] = event_hit[MonFcmdUnused];
    source[AlarmStrobe] = event_hit[MonStrobeMissing] | event_hit[MonStrobeMisplaced];
    source[AlarmBc0Mismatch] = event_hit[MonBc0Mismatch];
    source[AlarmAlignTimeout] = event_hit[MonAlignTimeout];
    source[AlarmEventLost] = event_hit[MonLost];
    source[AlarmTruncated] = event_hit[MonTruncated];
    source[AlarmDescError] = event_hit[MonDescError];
    source[AlarmEvtMismatch] = event_hit[MonEvtMismatch];
    source[AlarmThrottle] = event_hit[MonThrottle];
    source[AlarmPrbs] = event_hit[MonPrbsError] | event_hit[MonPrbsLockLoss];
    source[AlarmOutOfRange] = event_hit[MonOutOfRange];
  end

  // sticky alarms, a source beats a clear in the same cycle
  assign alarm_d = (alarm_q & ~mon.alarm_clear) | source;

  sey_tmr_reg #(
      .Width(AlarmW)
  ) u_alarm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (alarm_d),
      .q_o       (alarm_q),
      .mismatch_o(alarm_seu)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(alarm_q & ~mon.irq_mask);
    end
  end

  assign mon.alarm = alarm_q;
  assign mon.counter = counter_q;
  assign irq_o = irq_q;

endmodule
