module sey_pattern_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
#(
    parameter int Links = 4
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  cfg_t                                           cfg_i,
    input  logic                                           xing_i,
    input  logic                                           phase_i,
    input  logic                                           l1a_i,
    input  logic                                           test_pulse_i,
    input  rx_stub_t      [       Links-1:0]               rx_word_i,
    input  aligned_word_t [       Links-1:0]               row_i,
    input  logic                                           strobe_i,
    input  logic          [         BxW-1:0]               bx_i,
    input  logic          [       Links-1:0]               out_of_sync_i,
    output aligned_word_t [       Links-1:0]               inject_row_o,
    output logic          [       Links-1:0]               inject_replace_o,
    input  logic                                           access_req_i,
    input  logic                                           access_we_i,
    input  logic          [    LinkIdxW-1:0]               access_link_i,
    input  logic          [PatternAddrW-1:0]               access_addr_i,
    input  stub_t                                          access_wdata_i,
    output logic                                           access_ack_o,
    output stub_t                                          access_rdata_o,
    output logic                                           access_rdata_error_o,
    output logic          [       Links-1:0]               prbs_locked_o,
    output logic          [       Links-1:0][CounterW-1:0] prbs_error_count_o,
    output logic          [       Links-1:0][CounterW-1:0] prbs_lock_loss_count_o,
    input  logic          [       Links-1:0]               prbs_error_clear_i,
    input  logic          [       Links-1:0]               prbs_lock_loss_clear_i,
    output logic                                           spy_armed_o,
    output logic                                           spy_triggered_o,
    output logic                                           spy_done_o,
    output logic          [         BxW-1:0]               spy_trigger_bx_o,
    input  logic                                           spy_req_i,
    input  logic          [    SpyAddrW-1:0]               spy_addr_i,
    output logic                                           spy_ack_o,
    output aligned_word_t                                  spy_rdata_o,
    output logic                                           spy_rdata_error_o,
    output logic                                           spy_not_ready_o,
    output logic                                           ecc_single_o,
    output logic                                           ecc_double_o,
    output logic                                           spy_ecc_single_o,
    output logic                                           spy_ecc_double_o,
    output logic                                           prbs_error_o,
    output logic                                           prbs_lock_loss_o,
    output logic                                           playing_o,
    output logic                                           seu_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_rx_if rx ();
  sey_aligned_if aligned_in ();
  sey_inject_if inject ();
  sey_pattern_access_if access ();
  sey_prbs_if prbs ();
  sey_spy_if spy ();

  timing_t  timing_fields;
  aligned_t aligned_fields;

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  // timing fields the unit reads, others tied
  always_comb begin
    timing_fields            = '0;
    timing_fields.phase      = phase_i;
    timing_fields.xing       = xing_i;
    timing_fields.l1a        = l1a_i;
    timing_fields.test_pulse = test_pulse_i;
  end

  sey_timing_unpack u_timing_unpack (
      .timing_i(timing_fields),
      .timing  (timing)
  );

  // row fields the unit reads, others tied, and the links past Links masked
  always_comb begin
    aligned_fields = '0;
    for (int link = Links; link < NumLinks; link++) begin
      aligned_fields.row[link] = '{status: StatusMasked, stub: '0};
    end
    aligned_fields.row[Links-1:0]         = row_i;
    aligned_fields.strobe                 = strobe_i;
    aligned_fields.bx                     = bx_i;
    aligned_fields.out_of_sync[Links-1:0] = out_of_sync_i;
  end

  sey_aligned_unpack u_aligned_unpack (
      .aligned_i(aligned_fields),
      .aligned  (aligned_in)
  );

  // the unit reads the words of rx only
  assign rx.locked      = '0;
  assign rx.restart_req = '0;

  // the links past Links are left out and idle
  always_comb begin
    rx.word                         = '0;
    prbs.error_clear                = '0;
    prbs.lock_loss_clear            = '0;
    rx.word[Links-1:0]              = rx_word_i;
    prbs.error_clear[Links-1:0]     = prbs_error_clear_i;
    prbs.lock_loss_clear[Links-1:0] = prbs_lock_loss_clear_i;
  end

  assign inject_row_o           = inject.row[Links-1:0];
  assign inject_replace_o       = inject.replace[Links-1:0];

  assign access.req             = access_req_i;
  assign access.we              = access_we_i;
  assign access.link            = access_link_i;
  assign access.addr            = access_addr_i;
  assign access.wdata           = access_wdata_i;
  assign access_ack_o           = access.ack;
  assign access_rdata_o         = access.rdata;
  assign access_rdata_error_o   = access.rdata_error;

  assign prbs_locked_o          = prbs.locked[Links-1:0];
  assign prbs_error_count_o     = prbs.error_count[Links-1:0];
  assign prbs_lock_loss_count_o = prbs.lock_loss_count[Links-1:0];

  assign spy_armed_o            = spy.armed;
  assign spy_triggered_o        = spy.triggered;
  assign spy_done_o             = spy.done;
  assign spy_trigger_bx_o       = spy.trigger_bx;
  assign spy.req                = spy_req_i;
  assign spy.addr               = spy_addr_i;
  assign spy_ack_o              = spy.ack;
  assign spy_rdata_o            = spy.rdata;
  assign spy_rdata_error_o      = spy.rdata_error;
  assign spy_not_ready_o        = spy.not_ready;

  sey_pattern #(
      .Links(Links)
  ) u_pattern (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing          (timing),
      .cfg             (cfg),
      .rx              (rx),
      .aligned_in      (aligned_in),
      .inject          (inject),
      .access          (access),
      .prbs            (prbs),
      .spy             (spy),
      .ecc_single_o    (ecc_single_o),
      .ecc_double_o    (ecc_double_o),
      .spy_ecc_single_o(spy_ecc_single_o),
      .spy_ecc_double_o(spy_ecc_double_o),
      .prbs_error_o    (prbs_error_o),
      .prbs_lock_loss_o(prbs_lock_loss_o),
      .playing_o       (playing_o),
      .seu_o           (seu_o)
  );

endmodule
