package tb_top_pkg;

  localparam int Links = 16;
  localparam longint CorePeriodPs = 12500;
  localparam longint CrossingPs = 25000;

  // an I2C bit is taken at the seventh core edge after the first edge that sees the SCL rise
  localparam longint I2cSampleEdges = 7;

  // receiver word status as the model counts it
  localparam int RxNormal = 0;
  localparam int RxLossOfSignal = 1;
  localparam int RxIdle = 2;
  localparam int RxCarrierExtend = 3;
  localparam int RxErrorProp = 4;

  // model link states
  localparam int LsUnknown = 0;
  localparam int LsAligned = 1;
  localparam int LsSearch = 2;
  localparam int LsRestart = 3;
  localparam int LsDisabled = 4;
  localparam int LsOutOfRange = 5;

  // model statistics
  localparam int StatFrames = 0;
  localparam int StatFramesExact = 1;
  localparam int StatFragments = 2;
  localparam int StatFragmentsExact = 3;
  localparam int StatLost = 4;
  localparam int StatTruncated = 5;
  localparam int StatStale = 6;
  localparam int StatAccepts = 7;
  localparam int StatErroredWords = 8;
  localparam int StatThrottleCrossings = 9;
  localparam int StatCrossings = 10;
  localparam int StatOutOfSync = 11;
  localparam int StatReadmit = 12;
  localparam int StatWordsOut = 13;
  localparam int StatResolved = 14;
  localparam int StatTruncBelow = 15;
  localparam int StatTruncAt = 16;
  localparam int StatTruncAbove = 17;
  localparam int StatOutOfRange = 18;
  localparam int StatRunExact = 19;
  localparam int StatRunOpen = 20;
  localparam int StatRunJoined = 21;
  localparam int StatRunCarried = 22;
  localparam int StatDropped = 23;
  localparam int StatMissing = 24;
  localparam int StatMergeRule = 25;
  localparam int StatMergeStatus = 26;
  localparam int StatMergeWrong = 27;
  localparam int StatRestartFlags = 28;
  localparam int StatReturnsExact = 29;
  localparam int StatReturnsBounded = 30;

  // model figures of one output
  localparam int OutFragments = 0;
  localparam int OutDropped = 1;
  localparam int OutWords = 2;
  localparam int OutFlushes = 3;
  localparam int OutCounterSent = 4;
  localparam int OutCounterDropped = 5;

  localparam int ActDepth = 0;
  localparam int ActWindow = 1;
  localparam int ActOrbit = 2;
  localparam int ActOffset = 3;
  localparam int ActTrunc = 4;
  localparam int ActEnable = 5;
  localparam int ActGuard = 6;
  localparam int ActRefGuard = 7;

  // reference model
  import "DPI-C" function void sm_init();
  import "DPI-C" function void sm_set_verbose(input int level);
  import "DPI-C" function void sm_core_reset(
    input longint w,
    input longint t_ps
  );
  import "DPI-C" function void sm_core_release(input longint w);
  import "DPI-C" function void sm_link_push(
    input int link,
    input longint seq,
    input int k,
    input int unsigned stub,
    input int st0,
    input int st1,
    input longint t_pin_ps
  );
  import "DPI-C" function void sm_link_restart(
    input int link,
    input longint t_clean_ps
  );
  import "DPI-C" function void sm_link_unknown(input int link);
  import "DPI-C" function void sm_link_may_slip(
    input int link,
    input int on
  );
  import "DPI-C" function longint sm_link_slip_row(input int link);
  import "DPI-C" function real sm_link_slip_growth(input int link);
  import "DPI-C" function real sm_link_fifo_lat(input int link);
  import "DPI-C" function real sm_row_pin_lat(
    input longint w,
    input int link
  );
  import "DPI-C" function void sm_reg_write(
    input int addr,
    input int unsigned value,
    input longint w_lo,
    input longint w_hi
  );
  import "DPI-C" function void sm_reg_write_sampled(
    input int addr,
    input int unsigned value,
    input longint t_edge_ps
  );
  import "DPI-C" function longint sm_phase_edge(input longint w);
  import "DPI-C" function int sm_phase_cycles(input longint w);
  import "DPI-C" function longint sm_sampled_write_crossing();
  import "DPI-C" function void sm_crossing(
    input longint w,
    input longint t_ps,
    input int strobe,
    input int fcmd_byte
  );
  import "DPI-C" function void smd_link_status(
    input int link,
    input int unsigned value
  );
  import "DPI-C" function int smd_align(
    input longint w,
    input int unsigned align_reference,
    input int unsigned link_masked,
    input longint disc_lo,
    input longint disc_hi
  );
  import "DPI-C" function int smd_frame(
    input longint t_edge_ps,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3,
    input int unsigned w4
  );
  import "DPI-C" function void sm_axis_present(input int last);
  import "DPI-C" function int sm_axis_word(
    input int unsigned data,
    input int last,
    input longint t_ps
  );
  import "DPI-C" function void sm_axis_abort();
  import "DPI-C" function void sm_axis_present_port(
    input int port,
    input int last
  );
  import "DPI-C" function int sm_axis_word_port(
    input int port,
    input int unsigned data,
    input int last,
    input longint t_ps
  );
  import "DPI-C" function int sm_output_flushed(
    input int port,
    input longint w
  );
  import "DPI-C" function int sm_output_flush_pending(input int port);
  import "DPI-C" function int sm_outputs_idle();
  import "DPI-C" function longint smd_output_stat(
    input int port,
    input int which
  );
  import "DPI-C" function int sm_output_check_counters(
    input int port,
    input int unsigned sent,
    input int unsigned dropped
  );
  import "DPI-C" function int sm_outputs_account();
  import "DPI-C" function int sm_output_enable();
  import "DPI-C" function int sm_restart_count();
  import "DPI-C" function int sm_throttle(
    input longint w,
    input int throttle
  );
  import "DPI-C" function int sm_pending();
  import "DPI-C" function int sm_outstanding();
  import "DPI-C" function int sm_link_state(input int link);
  import "DPI-C" function int sm_event_counter();
  import "DPI-C" function int sm_bx();
  import "DPI-C" function int sm_active(input int which);
  import "DPI-C" function int sm_aligned_crossing(input longint w);
  import "DPI-C" function longint sm_expected_shadow_apply();
  import "DPI-C" function longint smd_last_shadow_apply();
  import "DPI-C" function int sm_passed();
  import "DPI-C" function int sm_failed();
  import "DPI-C" function void sm_fail(input string what);
  import "DPI-C" function void sm_pass();
  import "DPI-C" function void sm_report();
  import "DPI-C" function void smd_latency(
    input int link,
    output real lat_min,
    output real lat_max,
    output longint count
  );
  import "DPI-C" function longint smd_stat(input int which);
  import "DPI-C" function void sm_latency_reset();
  import "DPI-C" function void sm_set_learn_reference(input int on);
  import "DPI-C" function void sm_frame_relax(
    input longint w_from,
    input longint w_to
  );
  import "DPI-C" function longint sm_link_first_seen(input int link);
  import "DPI-C" function int sm_ring_error(
    input longint w,
    input int link
  );
  import "DPI-C" function int sm_row_status(
    input longint w,
    input int link,
    output int unsigned stub
  );
  import "DPI-C" function byte unsigned sm_fcmd_encode(
    input int l1a,
    input int code
  );

  // pattern playback in the reference model
  localparam int PatStatRows = 0;
  localparam int PatStatWords = 1;
  localparam int PatStatUnwritten = 2;
  localparam int PatStatStarts = 3;
  localparam int PatStatPulseStarts = 4;
  localparam int PatStatLoops = 5;
  localparam int PatStatEnds = 6;
  localparam int PatStatStops = 7;
  localparam int PatStatPlayCorrected = 8;
  localparam int PatStatPlayUncorrectable = 9;
  localparam int PatStatSettled = 10;
  localparam int PatStatPruned = 11;
  localparam int PatStatTimed = 12;
  localparam int PatStatReadCorrected = 13;
  localparam int PatStatReadUncorrectable = 14;

  import "DPI-C" function int unsigned smp_addr_reg();
  import "DPI-C" function int unsigned smp_data_reg();
  import "DPI-C" function void smp_data_read();
  import "DPI-C" function int smp_playing(
    input longint w_lo,
    input longint w_hi
  );
  import "DPI-C" function void smp_last_write(
    output longint w_lo,
    output longint w_hi
  );
  import "DPI-C" function longint smp_stat(input int which);
  import "DPI-C" function void smp_i2c_sampled(
    input longint w,
    input int phase
  );
  import "DPI-C" function void smp_upset(
    input int link,
    input int word,
    input int unsigned data_flips,
    input int errors
  );

  // crossing count of the testbench, advanced by the fast-command driver
  longint w_now = -1;
  longint t_now_crossing = 0;
  bit run = 0;

  // link driver controls, one entry per link
  int link_orbit[Links];
  int link_offset[Links];
  int link_valid_pct[Links];
  int link_err_ppm[Links];
  int link_los[Links];
  int link_idle[Links];
  int link_slip[Links];
  bit link_freeze[Links];
  bit link_clk_stop[Links];
  bit link_force_best[Links];
  // rx rising edge after the core rising edge, taken at the next low half period (-1 none pending)
  longint link_phase_ps[Links] = '{default: -1};
  int link_jitter_ps[Links];
  // receive clock period, 0 for the core period, taken at the next edge
  longint link_period_ps[Links];
  // crossings left in which both order markers of the link are sent inverted
  int link_marker_fault[Links];
  // words sent with error propagation, counted two a crossing from the first word of sequence 0
  longint link_errprop_from[Links];
  int link_errprop_words[Links];
  // sequence number of the stub whose BC0 marker is sent inverted, -1 none
  longint link_marker_flip_seq[Links];
  int quality_mode = 0;
  longint link_seq[Links];
  int link_k[Links];
  longint link_errors_injected[Links];
  // PRBS-31 in place of stubs for the pairs whose second word is sampled from prbs_from to
  // prbs_until; the next pairs get one flipped bit, or a word with error propagation, each
  longint link_prbs_from_ps[Links];
  longint link_prbs_until_ps[Links];
  int link_prbs_flips[Links];
  int link_prbs_status_errors[Links];
  longint link_prbs_pairs[Links];
  // loss of signal for link_los_count crossings from the pair sampled at link_los_at_ps on
  longint link_los_at_ps[Links];
  int link_los_count[Links];

  // fast commands
  int accept_ppm = 0;
  int fcmd_error_ppm = 0;
  longint sched_cmd[longint];
  int strobe_shift = 0;
  bit strobe_off = 0;

  // stream sinks: the scalars drive output 0 as before, tready1_* output 1
  int tready_low_pct = 0;
  bit tready_stall = 0;
  int tready1_low_pct = 0;
  bit tready1_stall = 0;

  function automatic int port_tready_low_pct(input int port);
    return port == 0 ? tready_low_pct : tready1_low_pct;
  endfunction

  function automatic bit port_tready_stall(input int port);
    return port == 0 ? tready_stall : tready1_stall;
  endfunction

  function automatic void set_tready(input int port, input int low_pct, input bit stall = 1'b0);
    if (port == 0) begin
      tready_low_pct = low_pct;
      tready_stall   = stall;
    end else begin
      tready1_low_pct = low_pct;
      tready1_stall   = stall;
    end
  endfunction

  // check counts of the testbench itself
  int tb_passed = 0;
  int tb_failed = 0;

  function automatic void check(bit cond, string what);
    if (cond) begin
      tb_passed++;
    end else begin
      tb_failed++;
      if (tb_failed <= 60) $display("[tb] FAIL at crossing %0d: %s", w_now, what);
    end
  endfunction

  // small generator with a fixed seed per user
  function automatic int unsigned xorshift(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

endpackage
