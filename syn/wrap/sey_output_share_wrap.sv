module sey_output_share_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  cfg_t                                          cfg_i,
    input  logic                                          frag_valid_i,
    output logic                                          frag_ready_o,
    input  logic    [       StreamW-1:0]                  frag_data_i,
    input  logic                                          frag_last_i,
    input  return_e                                       frag_kind_i,
    output logic    [ReturnCreditsW-1:0]                  ret_credits_o,
    output logic    [   ReturnRunsW-1:0]                  ret_runs_o,
    output logic    [    NumOutputs-1:0][  OutLevelW-1:0] level_o,
    output logic    [    NumOutputs-1:0][OutCreditsW-1:0] credits_o,
    output logic    [    NumOutputs-1:0]                  run_held_o,
    output logic    [    NumOutputs-1:0]                  receiving_o,
    output logic    [    NumOutputs-1:0]                  flush_pending_o,
    output logic    [OutputCounters-1:0][   CounterW-1:0] counter_o,
    input  logic    [OutputCounters-1:0]                  counter_clear_i,
    output logic    [    NumOutputs-1:0][    StreamW-1:0] m_axis_tdata_o,
    output logic    [    NumOutputs-1:0]                  m_axis_tvalid_o,
    input  logic    [    NumOutputs-1:0]                  m_axis_tready_i,
    output logic    [    NumOutputs-1:0]                  m_axis_tlast_o,
    output logic                                          fragment_o,
    output logic                                          ecc_single_o,
    output logic                                          ecc_double_o,
    output logic                                          framing_single_o,
    output logic                                          framing_double_o,
    output logic                                          seu_o
);

  sey_cfg_if cfg ();
  sey_frag_if frag ();
  sey_return_if ret ();
  sey_share_stat_if stat ();

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  assign frag.valid         = frag_valid_i;
  assign frag_ready_o       = frag.ready;
  assign frag.data          = frag_data_i;
  assign frag.last          = frag_last_i;
  assign frag.kind          = frag_kind_i;
  assign ret_credits_o      = ret.credits;
  assign ret_runs_o         = ret.runs;
  assign level_o            = stat.level;
  assign credits_o          = stat.credits;
  assign run_held_o         = stat.run_held;
  assign receiving_o        = stat.receiving;
  assign flush_pending_o    = stat.flush_pending;
  assign counter_o          = stat.counter;
  assign stat.counter_clear = counter_clear_i;

  sey_output_share u_output_share (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg             (cfg),
      .frag            (frag),
      .ret             (ret),
      .stat            (stat),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .fragment_o      (fragment_o),
      .ecc_single_o    (ecc_single_o),
      .ecc_double_o    (ecc_double_o),
      .framing_single_o(framing_single_o),
      .framing_double_o(framing_double_o),
      .seu_o           (seu_o)
  );

endmodule
