module sey_regfile
  import sey_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic              [   RegAddrW-1:0]                        addr_i,
    output logic                                                       mapped_o,
    input  logic                                                       write_i,
    input  logic              [       RegW-1:0]                        wdata_i,
    output logic              [       RegW-1:0]                        rdata_o,
           sey_timing_if.unit                                          timing,
           sey_cfg_if.ctrl                                             cfg,
           sey_status_if.ctrl                                          status,
    input  logic              [            1:0]                        align_state_i,
    input  logic                                                       align_timeout_i,
    input  logic                                                       align_done_i,
    input  logic              [        BxW-1:0]                        align_reference_i,
    input  logic              [        BxW-1:0]                        align_reference_bx_i,
    input  logic              [   NumLinks-1:0]                        link_masked_i,
    input  logic              [   NumLinks-1:0]                        link_out_of_range_i,
    input  logic              [   NumLinks-1:0][           DelayW-1:0] link_delay_i,
    input  logic              [   NumLinks-1:0][                  1:0] link_state_i,
    input  logic              [   NumLinks-1:0][              BxW-1:0] link_arrival_i,
    input  logic              [   NumLinks-1:0][RxCountersPerLink-1:0] latched_i,
    output logic              [   NumLinks-1:0][RxCountersPerLink-1:0] latched_clear_o,
    input  logic              [     AlarmW-1:0]                        alarm_i,
    output logic              [     AlarmW-1:0]                        alarm_clear_o,
    output logic              [     AlarmW-1:0]                        irq_mask_o,
    input  logic              [   CounterW-1:0]                        seu_count_i,
    output logic              [CounterSelW-1:0]                        counter_select_o,
    output logic                                                       counter_clear_all_o,
    output logic                                                       counter_clear_one_o,
    output logic              [CounterSelW-1:0]                        counter_clear_index_o,
    input  logic              [   CounterW-1:0]                        counter_data_i,
    output logic                                                       pattern_addr_write_o,
    output logic                                                       pattern_data_write_o,
    output logic              [       RegW-1:0]                        access_wdata_o,
    input  logic              [       RegW-1:0]                        pattern_addr_i,
    input  logic              [       RegW-1:0]                        pattern_data_i,
    input  logic              [   NumLinks-1:0]                        prbs_locked_i,
    input  logic                                                       spy_armed_i,
    input  logic                                                       spy_triggered_i,
    input  logic                                                       spy_done_i,
    input  logic              [        BxW-1:0]                        spy_trigger_bx_i,
    output logic                                                       spy_addr_write_o,
    input  logic              [       RegW-1:0]                        spy_addr_i,
    input  logic              [       RegW-1:0]                        spy_data_i,
    output logic                                                       coord_addr_write_o,
    output logic                                                       coord_data_write_o,
    output logic                                                       coord_status_clear_o,
    input  logic              [       RegW-1:0]                        coord_addr_i,
    input  logic              [       RegW-1:0]                        coord_data_i,
    input  logic              [       RegW-1:0]                        coord_status_i,
    input  logic              [ NumOutputs-1:0][                RegW-1:0] output_status_i,
    output logic                                                       seu_o
);

  // field widths
  localparam int EnableW = NumLinks;
  localparam int DepthW = LatencyAddrW;
  localparam int OrbitW = BxW;
  localparam int ErrCountW = 8;
  localparam int SyncControlW = 2 * ErrCountW;
  localparam int OrderSlipW = 4;
  localparam int TruncW = StubCountW;
  localparam int ThrottleW = 7;
  localparam int ThrottleLowLo = 8;
  localparam int PatternLastW = 8;
  localparam int PatternControlW = PatternLastW + 2;
  localparam int TimeoutW = 16;
  localparam int SpyControlW = 14;
  localparam int SpyLinkLo = 0;
  localparam int SpySourceLo = 4;
  localparam int SpyPretriggerLo = 8;
  localparam int SpyBxLo = 16;
  localparam int AlignStateLo = 0;
  localparam int AlignStateW = 2;
  localparam int AlignTimeoutBit = 2;
  localparam int AlignDoneBit = 3;
  localparam int AlignReferenceBxLo = 16;
  localparam int ReadoutInUseLo = 0;
  localparam int ReadoutInUseW = 7;
  localparam int ReadoutThrottleBit = 8;
  localparam int ReadoutQuietBit = 9;
  localparam int ReadoutPatternBit = 10;
  localparam int LinkStateLo = 8;
  localparam int LinkStateW = 2;
  localparam int LinkArrivalLo = 12;
  localparam logic [SpyControlW-1:0] SpyControlMask = 14'h3F7F;
  localparam int CommandW = CmdBitFlushBase + NumOutputs;
  localparam int ShadowStatusW = 2;
  localparam int CoordStatusClearBit = 31;
  localparam int NumVoters = 20;
  localparam int LatchedW = NumLinks * RxCountersPerLink;
  localparam int LatchedIndexW = $clog2(LatchedW);

  // reset values
  localparam logic [EnableW-1:0] LinkEnableReset = '1;
  localparam logic [SyncControlW-1:0] SyncControlReset = 16'h1008;
  localparam logic [OrderSlipW-1:0] OrderSlipReset = 4'd4;
  localparam logic [TruncW-1:0] TruncReset = TruncW'(TruncMax);
  localparam logic [ThrottleW-1:0] ThrottleHighReset = 7'h30;
  localparam logic [ThrottleW-1:0] ThrottleLowReset = 7'h20;
  localparam logic [TimeoutW-1:0] AlignTimeoutReset = 16'h4000;
  localparam logic [AlarmW-1:0] IrqMaskReset = '1;
  localparam logic [NumOutputs-1:0] OutputEnableReset = NumOutputs'(1);

  typedef struct packed {
    logic                valid;
    logic [RegAddrW-1:0] addr;
  } pending_t;

  typedef struct packed {
    logic [CommandW-1:0]          command;
    logic                         clear_one;
    logic [CounterSelW-1:0]       clear_index;
    logic                         latched_clear;
    logic [LinkIdxW-1:0]          latched_link;
    logic [RxCountersPerLink-1:0] latched_bits;
    logic [AlarmW-1:0]            alarm_clear;
    logic                         coord_status_clear;
  } pulse_t;

  typedef struct packed {
    logic                   clear_all;
    logic                   clear_one;
    logic [CounterSelW-1:0] clear_index;
  } counter_clear_t;

  logic [NumVoters-1:0] mismatch;

  pending_t pending_q;
  pending_t pending_d;
  logic [RegW-1:0] pending_data_q;
  logic write_valid;
  logic [RegAddrW-1:0] write_addr;
  logic [RegW-1:0] write_data;
  logic apply;

  pulse_t pulse_q;
  pulse_t pulse_d;
  counter_clear_t counter_clear_q;
  counter_clear_t counter_clear_d;
  logic [LatchedIndexW-1:0] latched_offset;
  logic [LatchedW-1:0] latched_one;

  logic [EnableW-1:0] link_enable_q;
  logic [EnableW-1:0] pattern_enable_q;
  logic [DepthW-1:0] depth_shadow_q;
  logic [DepthW-1:0] depth_active_q;
  logic [WindowW-1:0] window_shadow_q;
  logic [WindowW-1:0] window_active_q;
  logic [OrbitW-1:0] orbit_shadow_q;
  logic [OrbitW-1:0] orbit_active_q;
  logic [GlobalOffsetW-1:0] offset_shadow_q;
  logic [GlobalOffsetW-1:0] offset_active_q;
  logic [SyncControlW-1:0] sync_control_q;
  logic [OrderSlipW-1:0] order_slip_q;
  logic [TruncW-1:0] trunc_limit_q;
  logic [ThrottleW-1:0] throttle_high_q;
  logic [ThrottleW-1:0] throttle_low_q;
  logic [PatternControlW-1:0] pattern_control_q;
  logic [TimeoutW-1:0] align_timeout_q;
  logic [AlignGuardW-1:0] guard_q;
  logic [EnableW-1:0] prbs_enable_q;
  logic [EnableW-1:0] coord_enable_q;
  logic [NumOutputs-1:0] output_enable_q;
  logic [SpyControlW-1:0] spy_control_q;
  logic [AlarmW-1:0] irq_mask_q;
  logic [CounterSelW-1:0] counter_select_q;
  logic [ShadowStatusW-1:0] shadow_status_q;

  logic [RegW-1:0] read_value;
  logic [RegW-1:0] rdata_q;
  logic mapped_q;
  logic [LinkIdxW-1:0] link_sel;

  function automatic logic is_link_page(logic [RegAddrW-1:0] addr, logic [RegAddrW-1:0] base);
    return addr inside {[base : base + RegAddrW'(NumLinks - 1)]};
  endfunction

  function automatic logic is_output_page(logic [RegAddrW-1:0] addr);
    return addr inside {[RegOutputStatusBase : RegOutputStatusBase + RegAddrW'(NumOutputs - 1)]};
  endfunction

  function automatic logic reg_mapped(logic [RegAddrW-1:0] addr);
    return (addr inside {[RegId : RegAlignControl]}) ||
        (addr inside {[RegShadowStatus : RegSeuCount]}) ||
        (addr inside {[RegPatternAddr : RegCounterClear]}) ||
        (addr inside {[RegPrbsEnable : RegPrbsStatus]}) ||
        (addr inside {[RegSpyControl : RegSpyData]}) ||
        (addr inside {[RegCoordEnable : RegOutputEnable]}) ||
        is_output_page(addr) ||
        is_link_page(addr, RegLinkStatusBase) || is_link_page(addr, RegLinkLatchedBase);
  endfunction

  // write staging: a write lands at the end of the last cycle (phase 1) of the
  // crossing in which its last bit was sampled, so it acts from the next crossing
  assign write_valid = write_i | pending_q.valid;
  assign write_addr = write_i ? addr_i : pending_q.addr;
  assign write_data = write_i ? wdata_i : pending_data_q;
  assign apply = write_valid & timing.phase;
  assign pending_d = '{valid: write_valid & !apply, addr: write_addr};

  sey_tmr_reg #(
      .Width($bits(pending_t))
  ) u_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (pending_d),
      .q_o       (pending_q),
      .mismatch_o(mismatch[0])
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_data_q <= '0;
    end else if (write_i) begin
      pending_data_q <= wdata_i;
    end
  end

  function automatic logic hit(logic [RegAddrW-1:0] reg_addr);
    return apply && (write_addr == reg_addr);
  endfunction

  // plain configuration
  sey_tmr_reg #(
      .Width     (EnableW),
      .ResetValue(LinkEnableReset)
  ) u_link_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegLinkEnable)),
      .d_i       (write_data[EnableW-1:0]),
      .q_o       (link_enable_q),
      .mismatch_o(mismatch[1])
  );

  sey_tmr_reg #(
      .Width(EnableW)
  ) u_pattern_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegPatternEnable)),
      .d_i       (write_data[EnableW-1:0]),
      .q_o       (pattern_enable_q),
      .mismatch_o(mismatch[2])
  );

  sey_tmr_reg #(
      .Width     (SyncControlW),
      .ResetValue(SyncControlReset)
  ) u_sync_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegSyncControl)),
      .d_i       (write_data[SyncControlW-1:0]),
      .q_o       (sync_control_q),
      .mismatch_o(mismatch[3])
  );

  sey_tmr_reg #(
      .Width     (OrderSlipW),
      .ResetValue(OrderSlipReset)
  ) u_order_slip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegRxControl)),
      .d_i       (write_data[OrderSlipW-1:0]),
      .q_o       (order_slip_q),
      .mismatch_o(mismatch[4])
  );

  sey_tmr_reg #(
      .Width     (TruncW),
      .ResetValue(TruncReset)
  ) u_trunc_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegTruncLimit)),
      .d_i       (write_data[TruncW-1:0]),
      .q_o       (trunc_limit_q),
      .mismatch_o(mismatch[5])
  );

  sey_tmr_reg #(
      .Width     (ThrottleW),
      .ResetValue(ThrottleHighReset)
  ) u_throttle_high (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegThrottle)),
      .d_i       (write_data[ThrottleW-1:0]),
      .q_o       (throttle_high_q),
      .mismatch_o(mismatch[6])
  );

  sey_tmr_reg #(
      .Width     (ThrottleW),
      .ResetValue(ThrottleLowReset)
  ) u_throttle_low (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegThrottle)),
      .d_i       (write_data[ThrottleLowLo+:ThrottleW]),
      .q_o       (throttle_low_q),
      .mismatch_o(mismatch[7])
  );

  sey_tmr_reg #(
      .Width(PatternControlW)
  ) u_pattern_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegPatternControl)),
      .d_i       (write_data[PatternControlW-1:0]),
      .q_o       (pattern_control_q),
      .mismatch_o(mismatch[8])
  );

  sey_tmr_reg #(
      .Width     (TimeoutW),
      .ResetValue(AlignTimeoutReset)
  ) u_align_timeout (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegAlignTimeout)),
      .d_i       (write_data[TimeoutW-1:0]),
      .q_o       (align_timeout_q),
      .mismatch_o(mismatch[9])
  );

  sey_tmr_reg #(
      .Width(AlignGuardW)
  ) u_guard (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegAlignControl)),
      .d_i       (write_data[AlignGuardW-1:0]),
      .q_o       (guard_q),
      .mismatch_o(mismatch[14])
  );

  sey_tmr_reg #(
      .Width(EnableW)
  ) u_prbs_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegPrbsEnable)),
      .d_i       (write_data[EnableW-1:0]),
      .q_o       (prbs_enable_q),
      .mismatch_o(mismatch[15])
  );

  sey_tmr_reg #(
      .Width(EnableW)
  ) u_coord_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegCoordEnable)),
      .d_i       (write_data[EnableW-1:0]),
      .q_o       (coord_enable_q),
      .mismatch_o(mismatch[18])
  );

  sey_tmr_reg #(
      .Width     (NumOutputs),
      .ResetValue(OutputEnableReset)
  ) u_output_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegOutputEnable)),
      .d_i       (write_data[NumOutputs-1:0]),
      .q_o       (output_enable_q),
      .mismatch_o(mismatch[19])
  );

  sey_tmr_reg #(
      .Width(SpyControlW)
  ) u_spy_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegSpyControl)),
      .d_i       (write_data[SpyControlW-1:0] & SpyControlMask),
      .q_o       (spy_control_q),
      .mismatch_o(mismatch[16])
  );

  sey_tmr_reg #(
      .Width     (AlarmW),
      .ResetValue(IrqMaskReset)
  ) u_irq_mask (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegIrqMask)),
      .d_i       (write_data[AlarmW-1:0]),
      .q_o       (irq_mask_q),
      .mismatch_o(mismatch[10])
  );

  sey_tmr_reg #(
      .Width(CounterSelW)
  ) u_counter_select (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegCounterSelect)),
      .d_i       (write_data[CounterSelW-1:0]),
      .q_o       (counter_select_q),
      .mismatch_o(mismatch[11])
  );

  // shadowed timing configuration
  sey_shadow_regs u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apply_shadow_i (timing.apply_shadow),
      .write_i        (apply),
      .write_addr_i   (write_addr),
      .write_data_i   (write_data[BxW-1:0]),
      .depth_shadow_o (depth_shadow_q),
      .depth_active_o (depth_active_q),
      .window_shadow_o(window_shadow_q),
      .window_active_o(window_active_q),
      .orbit_shadow_o (orbit_shadow_q),
      .orbit_active_o (orbit_active_q),
      .offset_shadow_o(offset_shadow_q),
      .offset_active_o(offset_active_q),
      .status_o       (shadow_status_q),
      .seu_o          (mismatch[12])
  );

  // command and write-one-to-clear pulses, one cycle at the start of a crossing
  always_comb begin
    pulse_d = '0;
    if (apply) begin
      if (write_addr == RegCommand) begin
        pulse_d.command = write_data[CommandW-1:0];
      end
      if (write_addr == RegCounterClear) begin
        pulse_d.clear_one   = 1'b1;
        pulse_d.clear_index = write_data[CounterSelW-1:0];
      end
      if (write_addr == RegAlarm) begin
        pulse_d.alarm_clear = write_data[AlarmW-1:0];
      end
      if (write_addr == RegCoordStatus) begin
        pulse_d.coord_status_clear = write_data[CoordStatusClearBit];
      end
      if (is_link_page(write_addr, RegLinkLatchedBase)) begin
        pulse_d.latched_clear = 1'b1;
        pulse_d.latched_link  = write_addr[LinkIdxW-1:0];
        pulse_d.latched_bits  = write_data[RxCountersPerLink-1:0];
      end
    end
  end

  sey_tmr_reg #(
      .Width($bits(pulse_t))
  ) u_pulse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (pulse_d),
      .q_o       (pulse_q),
      .mismatch_o(mismatch[13])
  );

  // one link's write-one-to-clear bits, or every bit on the command
  assign latched_offset = LatchedIndexW'(pulse_q.latched_link) * LatchedIndexW'(RxCountersPerLink);
  assign latched_one = pulse_q.latched_clear ?
      (LatchedW'(pulse_q.latched_bits) << latched_offset) : '0;
  assign latched_clear_o = pulse_q.command[CmdBitClearLatched] ? '1 : latched_one;

  assign alarm_clear_o = pulse_q.alarm_clear;
  assign irq_mask_o = irq_mask_q;
  assign counter_select_o = counter_select_q;

  // Counter clears hold to the end of their crossing, a stretched one included, so
  // that every counter starts with the events of the next crossing whichever cycle
  // its unit signals them in.
  always_comb begin
    counter_clear_d = counter_clear_q;
    if (timing.phase) begin
      counter_clear_d = '0;
    end else if (pulse_q.command[CmdBitClearCounters] || pulse_q.clear_one) begin
      counter_clear_d = '{
          clear_all: pulse_q.command[CmdBitClearCounters],
          clear_one: pulse_q.clear_one,
          clear_index: pulse_q.clear_index
      };
    end
  end

  sey_tmr_reg #(
      .Width($bits(counter_clear_t))
  ) u_counter_clear (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (counter_clear_d),
      .q_o       (counter_clear_q),
      .mismatch_o(mismatch[17])
  );

  assign counter_clear_all_o = pulse_q.command[CmdBitClearCounters] | counter_clear_q.clear_all;
  assign counter_clear_one_o = pulse_q.clear_one | counter_clear_q.clear_one;
  assign counter_clear_index_o = pulse_q.clear_one ? pulse_q.clear_index :
      counter_clear_q.clear_index;

  // pattern and spy access registers live beside their access ports
  assign pattern_addr_write_o = hit(RegPatternAddr);
  assign pattern_data_write_o = hit(RegPatternData);
  assign spy_addr_write_o = hit(RegSpyAddr);
  assign coord_addr_write_o = hit(RegCoordAddr);
  assign coord_data_write_o = hit(RegCoordData);
  assign coord_status_clear_o = pulse_q.coord_status_clear;
  assign access_wdata_o = write_data;

  // configuration to the units, with the out-of-range values mapped
  always_comb begin
    cfg.link_enable = link_enable_q;
    cfg.pattern_enable = pattern_enable_q;

    cfg.depth = (depth_active_q < DepthW'(DepthMin)) ? DepthW'(DepthMin) : depth_active_q;

    if (window_active_q == '0) begin
      cfg.window = WindowW'(1);
    end else if (window_active_q > WindowW'(WindowMax)) begin
      cfg.window = WindowW'(WindowMax);
    end else begin
      cfg.window = window_active_q;
    end

    cfg.orbit = (orbit_active_q < OrbitW'(OrbitMin)) ? OrbitW'(OrbitMin) : orbit_active_q;
    cfg.global_offset = offset_active_q;

    cfg.err_consecutive = sync_control_q[ErrCountW-1:0];
    if (sync_control_q[ErrCountW-1:0] == '0) begin
      cfg.err_consecutive = ErrCountW'(1);
    end
    cfg.err_in_span = sync_control_q[ErrCountW+:ErrCountW];
    if (sync_control_q[ErrCountW+:ErrCountW] == '0) begin
      cfg.err_in_span = ErrCountW'(1);
    end

    cfg.order_slip = (order_slip_q == '0) ? OrderSlipW'(1) : order_slip_q;

    if (trunc_limit_q == '0) begin
      cfg.trunc_limit = TruncW'(1);
    end else if (trunc_limit_q > TruncW'(TruncMax)) begin
      cfg.trunc_limit = TruncW'(TruncMax);
    end else begin
      cfg.trunc_limit = trunc_limit_q;
    end

    cfg.throttle_high = throttle_high_q;
    cfg.throttle_low = throttle_low_q;
    cfg.pattern_last = pattern_control_q[PatternLastW-1:0];
    cfg.pattern_loop = pattern_control_q[PatternLastW];
    cfg.pattern_on_test_pulse = pattern_control_q[PatternLastW+1];
    cfg.align_timeout = align_timeout_q;

    cfg.realign = pulse_q.command[CmdBitRealign];
    cfg.pattern_start = pulse_q.command[CmdBitPatternStart];
    cfg.pattern_stop = pulse_q.command[CmdBitPatternStop];
    cfg.clear_counters = pulse_q.command[CmdBitClearCounters];
    cfg.spy_arm = pulse_q.command[CmdBitSpyArm];
    cfg.spy_trigger = pulse_q.command[CmdBitSpyTrigger];
    cfg.output_flush = pulse_q.command[CmdBitFlushBase+:NumOutputs];

    cfg.guard = guard_q;
    cfg.prbs_enable = prbs_enable_q;
    cfg.coord_enable = coord_enable_q;
    cfg.output_enable = output_enable_q;
    cfg.spy_link = spy_control_q[SpyLinkLo+:LinkIdxW];
    cfg.spy_source = spy_source_e'(spy_control_q[SpySourceLo+:SpySourceW]);
    cfg.spy_pretrigger = spy_control_q[SpyPretriggerLo+:SpyAddrW];
  end

  // read multiplexer, registered; the target samples it long after the pointer settles
  assign link_sel = addr_i[LinkIdxW-1:0];

  always_comb begin
    read_value = '0;
    unique case (addr_i)
      RegId: read_value = ChipId;
      RegLinkEnable: read_value[EnableW-1:0] = link_enable_q;
      RegPatternEnable: read_value[EnableW-1:0] = pattern_enable_q;
      RegLatencyDepth: read_value[DepthW-1:0] = depth_shadow_q;
      RegWindowSize: read_value[WindowW-1:0] = window_shadow_q;
      RegOrbitLength: read_value[OrbitW-1:0] = orbit_shadow_q;
      RegGlobalOffset: read_value[GlobalOffsetW-1:0] = offset_shadow_q;
      RegSyncControl: read_value[SyncControlW-1:0] = sync_control_q;
      RegRxControl: read_value[OrderSlipW-1:0] = order_slip_q;
      RegTruncLimit: read_value[TruncW-1:0] = trunc_limit_q;
      RegThrottle: begin
        read_value[ThrottleW-1:0] = throttle_high_q;
        read_value[ThrottleLowLo+:ThrottleW] = throttle_low_q;
      end
      RegPatternControl: read_value[PatternControlW-1:0] = pattern_control_q;
      RegAlignTimeout: read_value[TimeoutW-1:0] = align_timeout_q;
      RegAlignControl: read_value[AlignGuardW-1:0] = guard_q;
      RegShadowStatus: read_value[ShadowStatusW-1:0] = shadow_status_q;
      RegAlignStatus: begin
        read_value[AlignStateLo+:AlignStateW] = align_state_i;
        read_value[AlignTimeoutBit] = align_timeout_i;
        read_value[AlignDoneBit] = align_done_i;
      end
      RegAlignReference: begin
        read_value[BxW-1:0] = align_reference_i;
        read_value[AlignReferenceBxLo+:BxW] = align_reference_bx_i;
      end
      RegLinkMasked: read_value[NumLinks-1:0] = link_masked_i;
      RegLinkOutOfRange: read_value[NumLinks-1:0] = link_out_of_range_i;
      RegCrossing: read_value[BxW-1:0] = status.bx;
      RegEventCounter: read_value[EvtW-1:0] = status.evt;
      RegReadoutStatus: begin
        read_value[ReadoutInUseLo+:ReadoutInUseW] = status.in_use;
        read_value[ReadoutThrottleBit] = status.throttle;
        read_value[ReadoutQuietBit] = status.quiet;
        read_value[ReadoutPatternBit] = status.pattern_playing;
      end
      RegAlarm: read_value[AlarmW-1:0] = alarm_i;
      RegIrqMask: read_value[AlarmW-1:0] = irq_mask_q;
      RegSeuCount: read_value[CounterW-1:0] = seu_count_i;
      RegPatternAddr: read_value = pattern_addr_i;
      RegPatternData: read_value = pattern_data_i;
      RegCounterSelect: read_value[CounterSelW-1:0] = counter_select_q;
      RegCounterData: read_value[CounterW-1:0] = counter_data_i;
      RegPrbsEnable: read_value[EnableW-1:0] = prbs_enable_q;
      RegPrbsStatus: read_value[NumLinks-1:0] = prbs_locked_i;
      RegSpyControl: read_value[SpyControlW-1:0] = spy_control_q;
      RegSpyStatus: begin
        read_value[2:0] = {spy_done_i, spy_triggered_i, spy_armed_i};
        read_value[SpyBxLo+:BxW] = spy_trigger_bx_i;
      end
      RegSpyAddr: read_value = spy_addr_i;
      RegSpyData: read_value = spy_data_i;
      RegCoordEnable: read_value[EnableW-1:0] = coord_enable_q;
      RegCoordAddr: read_value = coord_addr_i;
      RegCoordData: read_value = coord_data_i;
      RegCoordStatus: read_value = coord_status_i;
      RegOutputEnable: read_value[NumOutputs-1:0] = output_enable_q;
      default: begin
        if (is_link_page(addr_i, RegLinkStatusBase)) begin
          read_value[DelayW-1:0] = link_delay_i[link_sel];
          read_value[LinkStateLo+:LinkStateW] = link_state_i[link_sel];
          read_value[LinkArrivalLo+:BxW] = link_arrival_i[link_sel];
        end else if (is_link_page(addr_i, RegLinkLatchedBase)) begin
          read_value[RxCountersPerLink-1:0] = latched_i[link_sel];
        end else if (is_output_page(addr_i)) begin
          read_value = output_status_i[OutputIdxW'(addr_i - RegOutputStatusBase)];
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      mapped_q <= 1'b0;
    end else begin
      rdata_q  <= read_value;
      mapped_q <= reg_mapped(addr_i);
    end
  end

  assign rdata_o  = rdata_q;
  assign mapped_o = mapped_q;
  assign seu_o    = |mismatch;

endmodule
