module sey_control_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic i2c_scl_i,
    input logic i2c_sda_i,
    output logic i2c_sda_oe_o,
    input logic [2:0] i2c_addr_i,
    output logic irq_o,
    output logic seu_o,
    // timing
    input logic phase_i,
    input logic apply_shadow_i,
    // configuration
    output cfg_t cfg_o,
    // link receiver counters
    input logic [NumLinks-1:0][RxCountersPerLink-1:0][CounterW-1:0] rx_counter_i,
    input logic [NumLinks-1:0][RxCountersPerLink-1:0] rx_latched_i,
    output logic [NumLinks-1:0][RxCountersPerLink-1:0] rx_counter_clear_o,
    output logic [NumLinks-1:0][RxCountersPerLink-1:0] rx_latched_clear_o,
    // aligner status
    input logic [1:0] align_state_i,
    input logic align_timeout_i,
    input logic align_done_i,
    input logic [BxW-1:0] reference_arrival_i,
    input logic [BxW-1:0] reference_bx_i,
    input logic [NumLinks-1:0] masked_i,
    input logic [NumLinks-1:0] out_of_range_i,
    input logic [NumLinks-1:0][DelayW-1:0] delay_i,
    input logic [NumLinks-1:0][1:0] link_state_i,
    input logic [NumLinks-1:0][BxW-1:0] arrival_i,
    input logic [NumLinks-1:0][AlignCountersPerLink-1:0][CounterW-1:0] align_counter_i,
    output logic [NumLinks-1:0][AlignCountersPerLink-1:0] align_counter_clear_o,
    // pattern RAM access
    output logic pattern_req_o,
    output logic pattern_we_o,
    output logic [LinkIdxW-1:0] pattern_link_o,
    output logic [PatternAddrW-1:0] pattern_addr_o,
    output stub_t pattern_wdata_o,
    input logic pattern_ack_i,
    input stub_t pattern_rdata_i,
    input logic pattern_rdata_error_i,
    // coordinate table access
    output logic coord_req_o,
    output logic coord_we_o,
    output logic [LinkIdxW-1:0] coord_table_o,
    output logic [CoordAddrW-1:0] coord_entry_o,
    output logic [CoordWordW-1:0] coord_wdata_o,
    input logic coord_ack_i,
    input logic [AngleW-1:0] coord_rdata_i,
    input logic coord_rdata_error_i,
    output logic coord_status_clear_o,
    input logic coord_status_latched_i,
    input logic [LinkIdxW-1:0] coord_status_table_i,
    input logic [CoordAddrW-1:0] coord_status_entry_i,
    // PRBS checkers
    input logic [NumLinks-1:0] prbs_locked_i,
    input logic [NumLinks-1:0][CounterW-1:0] prbs_error_count_i,
    input logic [NumLinks-1:0][CounterW-1:0] prbs_lock_loss_count_i,
    output logic [NumLinks-1:0] prbs_error_clear_o,
    output logic [NumLinks-1:0] prbs_lock_loss_clear_o,
    // spy status and read access
    input logic spy_armed_i,
    input logic spy_triggered_i,
    input logic spy_done_i,
    input logic [BxW-1:0] spy_trigger_bx_i,
    output logic spy_req_o,
    output logic [SpyAddrW-1:0] spy_addr_o,
    input logic spy_ack_i,
    input aligned_word_t spy_rdata_i,
    input logic spy_rdata_error_i,
    input logic spy_not_ready_i,
    // monitor events and status
    input logic [NumMonEvents-1:0] event_pulse_i,
    input logic [BxW-1:0] status_bx_i,
    input logic [EvtW-1:0] status_evt_i,
    input logic [6:0] in_use_i,
    input logic throttle_i,
    input logic pattern_playing_i,
    input logic quiet_i,
    // output share status and counters
    input logic [NumOutputs-1:0][OutLevelW-1:0] output_level_i,
    input logic [NumOutputs-1:0][OutCreditsW-1:0] output_credits_i,
    input logic [NumOutputs-1:0] output_run_held_i,
    input logic [NumOutputs-1:0] output_receiving_i,
    input logic [NumOutputs-1:0] output_flush_pending_i,
    input logic [OutputCounters-1:0][CounterW-1:0] output_counter_i,
    output logic [OutputCounters-1:0] output_counter_clear_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_rx_mon_if rx_mon ();
  sey_align_stat_if align_stat ();
  sey_pattern_access_if pattern_access ();
  sey_coord_access_if coord_access ();
  sey_prbs_if prbs ();
  sey_spy_if spy ();
  sey_mon_if mon ();
  sey_status_if status ();
  sey_share_stat_if share_stat ();

  timing_t timing_fields;

  sey_cfg_pack u_cfg_pack (
      .cfg  (cfg),
      .cfg_o(cfg_o)
  );

  // timing fields the unit reads, others tied
  always_comb begin
    timing_fields              = '0;
    timing_fields.phase        = phase_i;
    timing_fields.apply_shadow = apply_shadow_i;
  end

  sey_timing_unpack u_timing_unpack (
      .timing_i(timing_fields),
      .timing  (timing)
  );

  assign rx_mon.counter               = rx_counter_i;
  assign rx_mon.latched               = rx_latched_i;
  assign rx_mon.error_event           = '0;
  assign rx_counter_clear_o           = rx_mon.counter_clear;
  assign rx_latched_clear_o           = rx_mon.latched_clear;

  assign align_stat.state             = align_state_i;
  assign align_stat.timeout           = align_timeout_i;
  assign align_stat.done              = align_done_i;
  assign align_stat.reference_arrival = reference_arrival_i;
  assign align_stat.reference_bx      = reference_bx_i;
  assign align_stat.masked            = masked_i;
  assign align_stat.out_of_range      = out_of_range_i;
  assign align_stat.delay             = delay_i;
  assign align_stat.link_state        = link_state_i;
  assign align_stat.arrival           = arrival_i;
  assign align_stat.counter           = align_counter_i;
  assign align_counter_clear_o        = align_stat.counter_clear;

  assign pattern_req_o                = pattern_access.req;
  assign pattern_we_o                 = pattern_access.we;
  assign pattern_link_o               = pattern_access.link;
  assign pattern_addr_o               = pattern_access.addr;
  assign pattern_wdata_o              = pattern_access.wdata;
  assign pattern_access.ack           = pattern_ack_i;
  assign pattern_access.rdata         = pattern_rdata_i;
  assign pattern_access.rdata_error   = pattern_rdata_error_i;

  assign coord_req_o                  = coord_access.req;
  assign coord_we_o                   = coord_access.we;
  assign coord_table_o                = coord_access.table_index;
  assign coord_entry_o                = coord_access.entry;
  assign coord_wdata_o                = coord_access.wdata;
  assign coord_access.ack             = coord_ack_i;
  assign coord_access.rdata           = coord_rdata_i;
  assign coord_access.rdata_error     = coord_rdata_error_i;
  assign coord_status_clear_o         = coord_access.status_clear;
  assign coord_access.status_latched  = coord_status_latched_i;
  assign coord_access.status_table    = coord_status_table_i;
  assign coord_access.status_entry    = coord_status_entry_i;

  assign prbs.locked                  = prbs_locked_i;
  assign prbs.error_count             = prbs_error_count_i;
  assign prbs.lock_loss_count         = prbs_lock_loss_count_i;
  assign prbs_error_clear_o           = prbs.error_clear;
  assign prbs_lock_loss_clear_o       = prbs.lock_loss_clear;

  assign spy.armed                    = spy_armed_i;
  assign spy.triggered                = spy_triggered_i;
  assign spy.done                     = spy_done_i;
  assign spy.trigger_bx               = spy_trigger_bx_i;
  assign spy_req_o                    = spy.req;
  assign spy_addr_o                   = spy.addr;
  assign spy.ack                      = spy_ack_i;
  assign spy.rdata                    = spy_rdata_i;
  assign spy.rdata_error              = spy_rdata_error_i;
  assign spy.not_ready                = spy_not_ready_i;

  assign mon.event_pulse              = event_pulse_i;
  assign status.bx                    = status_bx_i;
  assign status.evt                   = status_evt_i;
  assign status.in_use                = in_use_i;
  assign status.throttle              = throttle_i;
  assign status.pattern_playing       = pattern_playing_i;
  assign status.quiet                 = quiet_i;

  assign share_stat.level             = output_level_i;
  assign share_stat.credits           = output_credits_i;
  assign share_stat.run_held          = output_run_held_i;
  assign share_stat.receiving         = output_receiving_i;
  assign share_stat.flush_pending     = output_flush_pending_i;
  assign share_stat.counter           = output_counter_i;
  assign output_counter_clear_o       = share_stat.counter_clear;

  sey_slow_control u_slow_control (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .i2c_scl_i     (i2c_scl_i),
      .i2c_sda_i     (i2c_sda_i),
      .i2c_sda_oe_o  (i2c_sda_oe_o),
      .i2c_addr_i    (i2c_addr_i),
      .timing        (timing),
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
      .seu_o         (seu_o)
  );

  sey_monitor u_monitor (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .mon   (mon),
      .irq_o (irq_o)
  );

endmodule
