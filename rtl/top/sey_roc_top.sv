module sey_roc_top
  import sey_pkg::*;
(
    input  logic                          clk_core_i,
    input  logic                          rst_core_ni,
    input  logic [          NumLinks-1:0] rx_clk_i,
    input  logic [          NumLinks-1:0] rx_rst_ni,
    input  logic [NumLinks*LinkWordW-1:0] rx_data_i,
    input  logic [          NumLinks-1:0] rx_dv_i,
    input  logic [          NumLinks-1:0] rx_er_i,
    input  logic [          NumLinks-1:0] rx_sd_i,
    input  logic [             FcmdW-1:0] fcmd_i,
    input  logic                          fcmd_strobe_i,
    output logic [            FrameW-1:0] trig_frame_o,
    output logic                          trig_strobe_o,
    output logic [           StreamW-1:0] m_axis_tdata_o,
    output logic                          m_axis_tvalid_o,
    input  logic                          m_axis_tready_i,
    output logic                          m_axis_tlast_o,
    output logic [           StreamW-1:0] m1_axis_tdata_o,
    output logic                          m1_axis_tvalid_o,
    input  logic                          m1_axis_tready_i,
    output logic                          m1_axis_tlast_o,
    output logic                          throttle_o,
    input  logic                          i2c_scl_i,
    input  logic                          i2c_sda_i,
    output logic                          i2c_sda_oe_o,
    input  logic [                   2:0] i2c_addr_i,
    output logic                          irq_o
);

  logic rst_n;

  sey_reset_sync u_core_reset_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_n)
  );

  sey_timing_if timing ();
  sey_timing_if aligner_timing ();
  sey_timing_if pattern_timing ();
  sey_timing_if latency_timing ();
  sey_timing_if matcher_timing ();
  sey_timing_if control_timing ();
  sey_timing_if coord_timing ();
  sey_cfg_if cfg ();
  sey_rx_if rx ();
  sey_rx_mon_if rx_mon ();
  sey_aligned_if aligned ();
  sey_inject_if inject ();
  sey_prbs_if prbs ();
  sey_spy_if spy ();
  sey_align_stat_if align_stat ();
  sey_pattern_access_if pattern_access ();
  sey_coord_if coord ();
  sey_coord_access_if coord_access ();
  sey_row_if latency_row ();
  sey_ring_if ring ();
  sey_ebuf_if ebuf ();
  sey_frag_if frag ();
  sey_return_if ret ();
  sey_share_stat_if share_stat ();
  sey_mon_if mon ();
  sey_status_if status ();

  // link receivers
  logic [NumLinks-1:0] rx_seu;
  logic [NumLinks-1:0] rx_timing_seu;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    sey_timing_if link_timing ();

    sey_fast_cmd_copy u_timing_copy (
        .clk_i (clk_core_i),
        .rst_ni(rst_n),
        .source(timing),
        .timing(link_timing),
        .seu_o (rx_timing_seu[link])
    );

    assign link_timing.quiet = timing.quiet;

    sey_link_rx #(
        .LinkIndex(link)
    ) u_link_rx (
        .clk_i          (clk_core_i),
        .rst_ni         (rst_n),
        .rx_clk_i       (rx_clk_i[link]),
        .rx_rst_ni      (rx_rst_ni[link]),
        .rx_data_i      (rx_data_i[link*LinkWordW+:LinkWordW]),
        .rx_dv_i        (rx_dv_i[link]),
        .rx_er_i        (rx_er_i[link]),
        .rx_sd_i        (rx_sd_i[link]),
        .xing_i         (link_timing.xing),
        .order_slip_i   (cfg.order_slip),
        .prbs_i         (cfg.prbs_enable[link]),
        .restart_req_i  (rx.restart_req[link]),
        .word_o         (rx.word[link]),
        .locked_o       (rx.locked[link]),
        .counter_o      (rx_mon.counter[link]),
        .counter_clear_i(rx_mon.counter_clear[link]),
        .latched_o      (rx_mon.latched[link]),
        .latched_clear_i(rx_mon.latched_clear[link]),
        .error_event_o  (rx_mon.error_event[link]),
        .seu_o          (rx_seu[link])
    );
  end

  // timing
  logic fcmd_single;
  logic fcmd_double;
  logic fcmd_unused;
  logic strobe_missing;
  logic strobe_misplaced;
  logic bc0_mismatch;
  logic fcmd_seu;

  sey_fast_cmd u_fast_cmd (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_n),
      .fcmd_i            (fcmd_i),
      .fcmd_strobe_i     (fcmd_strobe_i),
      .cfg               (cfg),
      .timing            (timing),
      .single_error_o    (fcmd_single),
      .double_error_o    (fcmd_double),
      .unused_code_o     (fcmd_unused),
      .strobe_missing_o  (strobe_missing),
      .strobe_misplaced_o(strobe_misplaced),
      .bc0_mismatch_o    (bc0_mismatch),
      .seu_o             (fcmd_seu)
  );

  // Every unit takes its own voted copy of the crossing strobe, so that the strobe's fan-out is
  // split by unit and an upset of one flop cannot step all three copies of a unit's state. The
  // copies share the flywheel's next-state and stretch nets, which are voted upstream.
  logic aligner_timing_seu;
  logic pattern_timing_seu;
  logic latency_timing_seu;
  logic matcher_timing_seu;
  logic control_timing_seu;
  logic coord_timing_seu;

  sey_fast_cmd_copy u_aligner_timing (
      .clk_i (clk_core_i),
      .rst_ni(rst_n),
      .source(timing),
      .timing(aligner_timing),
      .seu_o (aligner_timing_seu)
  );

  sey_fast_cmd_copy u_pattern_timing (
      .clk_i (clk_core_i),
      .rst_ni(rst_n),
      .source(timing),
      .timing(pattern_timing),
      .seu_o (pattern_timing_seu)
  );

  sey_fast_cmd_copy u_latency_timing (
      .clk_i (clk_core_i),
      .rst_ni(rst_n),
      .source(timing),
      .timing(latency_timing),
      .seu_o (latency_timing_seu)
  );

  sey_fast_cmd_copy u_matcher_timing (
      .clk_i (clk_core_i),
      .rst_ni(rst_n),
      .source(timing),
      .timing(matcher_timing),
      .seu_o (matcher_timing_seu)
  );

  sey_fast_cmd_copy u_control_timing (
      .clk_i (clk_core_i),
      .rst_ni(rst_n),
      .source(timing),
      .timing(control_timing),
      .seu_o (control_timing_seu)
  );

  sey_fast_cmd_copy u_coord_timing (
      .clk_i (clk_core_i),
      .rst_ni(rst_n),
      .source(timing),
      .timing(coord_timing),
      .seu_o (coord_timing_seu)
  );

  // quiet comes from the trigger matcher, and every other copy shows it too
  assign timing.quiet = matcher_timing.quiet;
  assign aligner_timing.quiet = timing.quiet;
  assign pattern_timing.quiet = timing.quiet;
  assign latency_timing.quiet = timing.quiet;
  assign control_timing.quiet = timing.quiet;
  assign coord_timing.quiet = timing.quiet;

  // alignment
  logic align_ecc_single;
  logic align_ecc_double;
  logic align_link_error;
  logic align_out_of_sync;
  logic align_out_of_range;
  logic align_timeout;
  logic align_seu;

  sey_aligner u_aligner (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_n),
      .timing        (aligner_timing),
      .cfg           (cfg),
      .rx            (rx),
      .aligned       (aligned),
      .coord         (coord),
      .inject        (inject),
      .stat          (align_stat),
      .ecc_single_o  (align_ecc_single),
      .ecc_double_o  (align_ecc_double),
      .link_error_o  (align_link_error),
      .out_of_sync_o (align_out_of_sync),
      .out_of_range_o(align_out_of_range),
      .timeout_o     (align_timeout),
      .seu_o         (align_seu)
  );

  // pattern injection and trigger path
  logic pattern_ecc_single;
  logic pattern_ecc_double;
  logic spy_ecc_single;
  logic spy_ecc_double;
  logic prbs_error;
  logic prbs_lock_loss;
  logic pattern_seu;

  sey_pattern u_pattern (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .timing          (pattern_timing),
      .cfg             (cfg),
      .rx              (rx),
      .aligned_in      (aligned),
      .inject          (inject),
      .access          (pattern_access),
      .prbs            (prbs),
      .spy             (spy),
      .ecc_single_o    (pattern_ecc_single),
      .ecc_double_o    (pattern_ecc_double),
      .spy_ecc_single_o(spy_ecc_single),
      .spy_ecc_double_o(spy_ecc_double),
      .prbs_error_o    (prbs_error),
      .prbs_lock_loss_o(prbs_lock_loss),
      .playing_o       (status.pattern_playing),
      .seu_o           (pattern_seu)
  );

  // coordinate tables, read at the row edge and decoded in the cycle the selector ranks the row
  logic coord_ecc_single;
  logic coord_ecc_double;
  logic coord_seu;

  sey_coord_lut u_coord_lut (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_n),
      .timing      (coord_timing),
      .cfg         (cfg),
      .coord       (coord),
      .access      (coord_access),
      .ecc_single_o(coord_ecc_single),
      .ecc_double_o(coord_ecc_double),
      .seu_o       (coord_seu)
  );

  sey_selector u_selector (
      .clk_i   (clk_core_i),
      .rst_ni  (rst_n),
      .aligned (aligned),
      .coord   (coord),
      .frame_o (trig_frame_o),
      .strobe_o(trig_strobe_o)
  );

  // readout path
  logic latency_ecc_single;
  logic latency_ecc_double;
  logic latency_seu;
  logic matcher_accept;
  logic matcher_lost;
  logic matcher_seu;
  logic [1:0] ebuf_ecc_single;
  logic [1:0] ebuf_ecc_double;
  logic ebuf_seu;
  logic builder_truncated;
  logic builder_desc_error;
  logic builder_evt_mismatch;
  logic builder_seu;
  logic share_fragment;
  logic share_ecc_single;
  logic share_ecc_double;
  logic share_framing_single;
  logic share_framing_double;
  logic share_seu;
  logic [NumOutputs-1:0][StreamW-1:0] out_data;
  logic [NumOutputs-1:0] out_valid;
  logic [NumOutputs-1:0] out_ready;
  logic [NumOutputs-1:0] out_last;

  sey_latency_buffer u_latency_buffer (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_n),
      .timing      (latency_timing),
      .cfg         (cfg),
      .aligned     (aligned),
      .row         (latency_row),
      .ecc_single_o(latency_ecc_single),
      .ecc_double_o(latency_ecc_double),
      .seu_o       (latency_seu)
  );

  sey_trigger_matcher u_trigger_matcher (
      .clk_i   (clk_core_i),
      .rst_ni  (rst_n),
      .timing  (matcher_timing),
      .cfg     (cfg),
      .row     (latency_row),
      .ring    (ring),
      .accept_o(matcher_accept),
      .lost_o  (matcher_lost),
      .seu_o   (matcher_seu)
  );

  sey_event_buffer u_event_buffer (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_n),
      .cfg         (cfg),
      .ring        (ring),
      .ebuf        (ebuf),
      .ret         (ret),
      .throttle_o  (throttle_o),
      .in_use_o    (status.in_use),
      .ecc_single_o(ebuf_ecc_single),
      .ecc_double_o(ebuf_ecc_double),
      .seu_o       (ebuf_seu)
  );

  sey_event_builder u_event_builder (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_n),
      .cfg           (cfg),
      .ebuf          (ebuf),
      .frag          (frag),
      .truncated_o   (builder_truncated),
      .desc_error_o  (builder_desc_error),
      .evt_mismatch_o(builder_evt_mismatch),
      .seu_o         (builder_seu)
  );

  sey_output_share u_output_share (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .cfg             (cfg),
      .frag            (frag),
      .ret             (ret),
      .stat            (share_stat),
      .m_axis_tdata_o  (out_data),
      .m_axis_tvalid_o (out_valid),
      .m_axis_tready_i (out_ready),
      .m_axis_tlast_o  (out_last),
      .fragment_o      (share_fragment),
      .ecc_single_o    (share_ecc_single),
      .ecc_double_o    (share_ecc_double),
      .framing_single_o(share_framing_single),
      .framing_double_o(share_framing_double),
      .seu_o           (share_seu)
  );

  // Port words are gated with valid so that data and last are 0 whenever valid is low, a reset
  // included, whatever the output registers hold.
  assign out_ready = {m1_axis_tready_i, m_axis_tready_i};
  assign m_axis_tvalid_o = out_valid[0];
  assign m_axis_tdata_o = out_data[0] & {StreamW{out_valid[0]}};
  assign m_axis_tlast_o = out_last[0] & out_valid[0];
  assign m1_axis_tvalid_o = out_valid[1];
  assign m1_axis_tdata_o = out_data[1] & {StreamW{out_valid[1]}};
  assign m1_axis_tlast_o = out_last[1] & out_valid[1];

  // control
  logic control_seu;

  sey_slow_control u_slow_control (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_n),
      .i2c_scl_i     (i2c_scl_i),
      .i2c_sda_i     (i2c_sda_i),
      .i2c_sda_oe_o  (i2c_sda_oe_o),
      .i2c_addr_i    (i2c_addr_i),
      .timing        (control_timing),
      .cfg           (cfg),
      .rx_mon        (rx_mon),
      .align_stat    (align_stat),
      .pattern_access(pattern_access),
      .coord_access  (coord_access),
      .prbs          (prbs),
      .spy           (spy),
      .mon           (mon),
      .status        (status),
      .share_stat    (share_stat),
      .seu_o         (control_seu)
  );

  sey_monitor u_monitor (
      .clk_i (clk_core_i),
      .rst_ni(rst_n),
      .mon   (mon),
      .irq_o (irq_o)
  );

  // status gathered for the register file
  assign status.bx = timing.bx;
  assign status.evt = timing.evt;
  assign status.throttle = throttle_o;
  assign status.quiet = timing.quiet;

  // monitor events
  always_comb begin
    mon.event_pulse = '0;
    mon.event_pulse[MonSeu] = |{rx_seu, fcmd_seu, align_seu, pattern_seu, coord_seu, latency_seu,
                                matcher_seu, ebuf_seu, builder_seu, share_seu, control_seu,
                                rx_timing_seu, aligner_timing_seu, pattern_timing_seu, coord_timing_seu,
                                latency_timing_seu, matcher_timing_seu, control_timing_seu};
    mon.event_pulse[MonEccBase+2*MemDelay] = align_ecc_single;
    mon.event_pulse[MonEccBase+2*MemDelay+1] = align_ecc_double;
    mon.event_pulse[MonEccBase+2*MemPattern] = pattern_ecc_single;
    mon.event_pulse[MonEccBase+2*MemPattern+1] = pattern_ecc_double;
    mon.event_pulse[MonEccBase+2*MemLatency] = latency_ecc_single;
    mon.event_pulse[MonEccBase+2*MemLatency+1] = latency_ecc_double;
    mon.event_pulse[MonEccBase+2*MemRing] = ebuf_ecc_single[0];
    mon.event_pulse[MonEccBase+2*MemRing+1] = ebuf_ecc_double[0];
    mon.event_pulse[MonEccBase+2*MemDesc] = ebuf_ecc_single[1];
    mon.event_pulse[MonEccBase+2*MemDesc+1] = ebuf_ecc_double[1];
    mon.event_pulse[MonAccept] = matcher_accept;
    mon.event_pulse[MonLost] = matcher_lost;
    mon.event_pulse[MonTruncated] = builder_truncated;
    mon.event_pulse[MonDescError] = builder_desc_error;
    mon.event_pulse[MonEvtMismatch] = builder_evt_mismatch;
    mon.event_pulse[MonThrottle] = throttle_o & control_timing.xing;
    mon.event_pulse[MonFragment] = share_fragment;
    mon.event_pulse[MonLinkError] = align_link_error;
    mon.event_pulse[MonOutOfSync] = align_out_of_sync;
    mon.event_pulse[MonFcmdSingle] = fcmd_single;
    mon.event_pulse[MonFcmdDouble] = fcmd_double;
    mon.event_pulse[MonFcmdUnused] = fcmd_unused;
    mon.event_pulse[MonStrobeMissing] = strobe_missing;
    mon.event_pulse[MonStrobeMisplaced] = strobe_misplaced;
    mon.event_pulse[MonRephase] = timing.rephase;
    mon.event_pulse[MonBc0Mismatch] = bc0_mismatch;
    mon.event_pulse[MonAlignTimeout] = align_timeout;
    mon.event_pulse[MonOutOfRange] = align_out_of_range;
    // a disabled link takes no part, so an unused link left at loss of signal cannot hold the
    // link error alarm
    mon.event_pulse[MonRxError] = |(rx_mon.error_event & cfg.link_enable);
    mon.event_pulse[MonEccBase+2*MemSpy] = spy_ecc_single;
    mon.event_pulse[MonEccBase+2*MemSpy+1] = spy_ecc_double;
    mon.event_pulse[MonPrbsError] = prbs_error;
    mon.event_pulse[MonPrbsLockLoss] = prbs_lock_loss;
    mon.event_pulse[MonCoordCorrected] = coord_ecc_single;
    mon.event_pulse[MonCoordUncorrectable] = coord_ecc_double;
    mon.event_pulse[MonOutputCorrected] = share_ecc_single;
    mon.event_pulse[MonOutputUncorrectable] = share_ecc_double;
    mon.event_pulse[MonFramingCorrected] = share_framing_single;
    mon.event_pulse[MonFramingUncorrectable] = share_framing_double;
  end

endmodule
