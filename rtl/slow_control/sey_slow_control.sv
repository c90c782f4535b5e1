module sey_slow_control
  import sey_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            i2c_scl_i,
    input  logic                            i2c_sda_i,
    output logic                            i2c_sda_oe_o,
    input  logic                      [2:0] i2c_addr_i,
           sey_timing_if.unit               timing,
           sey_cfg_if.ctrl                  cfg,
           sey_rx_mon_if.ctrl               rx_mon,
           sey_align_stat_if.ctrl           align_stat,
           sey_pattern_access_if.ctrl       pattern_access,
           sey_coord_access_if.ctrl         coord_access,
           sey_prbs_if.ctrl                 prbs,
           sey_spy_if.ctrl                  spy,
           sey_mon_if.ctrl                  mon,
           sey_status_if.ctrl               status,
           sey_share_stat_if.ctrl           share_stat,
    output logic                            seu_o
);

  logic [RegAddrW-1:0] reg_addr;
  logic reg_mapped;
  logic reg_write;
  logic [RegW-1:0] reg_wdata;
  logic reg_read;
  logic [RegW-1:0] reg_rdata;

  logic [CounterSelW-1:0] counter_select;
  logic counter_clear_all;
  logic counter_clear_one;
  logic [CounterSelW-1:0] counter_clear_index;
  logic [CounterW-1:0] counter_data;

  logic pattern_addr_write;
  logic pattern_data_write;
  logic [RegW-1:0] access_wdata;
  logic [RegW-1:0] pattern_addr_reg;
  logic [RegW-1:0] pattern_data_reg;

  logic spy_addr_write;
  logic coord_addr_write;
  logic coord_data_write;
  logic coord_status_clear;
  logic [RegW-1:0] coord_addr_reg;
  logic [RegW-1:0] coord_data_reg;
  logic [RegW-1:0] coord_status_reg;
  logic [RegW-1:0] spy_addr_reg;
  logic [RegW-1:0] spy_data_reg;

  logic [NumOutputs-1:0][RegW-1:0] output_status;

  logic target_seu;
  logic regfile_seu;
  logic pattern_seu;
  logic spy_seu;
  logic coord_seu;
  logic seu_q;

  sey_i2c_target u_target (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .scl_i       (i2c_scl_i),
      .sda_i       (i2c_sda_i),
      .sda_oe_o    (i2c_sda_oe_o),
      .dev_addr_i  (i2c_addr_i),
      .reg_addr_o  (reg_addr),
      .reg_mapped_i(reg_mapped),
      .write_o     (reg_write),
      .wdata_o     (reg_wdata),
      .read_o      (reg_read),
      .rdata_i     (reg_rdata),
      .seu_o       (target_seu)
  );

  // OUTPUT_STATUS n
  localparam int OutCreditsLo = 16;
  localparam int OutRunBit = 21;
  localparam int OutReceivingBit = 22;
  localparam int OutFlushBit = 23;
  localparam int OutEnableBit = 24;

  always_comb begin
    output_status = '0;
    for (int output_index = 0; output_index < NumOutputs; output_index++) begin
      output_status[output_index][OutLevelW-1:0] = share_stat.level[output_index];
      output_status[output_index][OutCreditsLo+:OutCreditsW] = share_stat.credits[output_index];
      output_status[output_index][OutRunBit] = share_stat.run_held[output_index];
      output_status[output_index][OutReceivingBit] = share_stat.receiving[output_index];
      output_status[output_index][OutFlushBit] = share_stat.flush_pending[output_index];
      output_status[output_index][OutEnableBit] = cfg.output_enable[output_index];
    end
  end

  sey_regfile u_regfile (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .addr_i               (reg_addr),
      .mapped_o             (reg_mapped),
      .write_i              (reg_write),
      .wdata_i              (reg_wdata),
      .rdata_o              (reg_rdata),
      .timing               (timing),
      .cfg                  (cfg),
      .status               (status),
      .align_state_i        (align_stat.state),
      .align_timeout_i      (align_stat.timeout),
      .align_done_i         (align_stat.done),
      .align_reference_i    (align_stat.reference_arrival),
      .align_reference_bx_i (align_stat.reference_bx),
      .link_masked_i        (align_stat.masked),
      .link_out_of_range_i  (align_stat.out_of_range),
      .link_delay_i         (align_stat.delay),
      .link_state_i         (align_stat.link_state),
      .link_arrival_i       (align_stat.arrival),
      .latched_i            (rx_mon.latched),
      .latched_clear_o      (rx_mon.latched_clear),
      .alarm_i              (mon.alarm),
      .alarm_clear_o        (mon.alarm_clear),
      .irq_mask_o           (mon.irq_mask),
      .seu_count_i          (mon.counter[MonSeu]),
      .counter_select_o     (counter_select),
      .counter_clear_all_o  (counter_clear_all),
      .counter_clear_one_o  (counter_clear_one),
      .counter_clear_index_o(counter_clear_index),
      .counter_data_i       (counter_data),
      .pattern_addr_write_o (pattern_addr_write),
      .pattern_data_write_o (pattern_data_write),
      .access_wdata_o       (access_wdata),
      .pattern_addr_i       (pattern_addr_reg),
      .pattern_data_i       (pattern_data_reg),
      .prbs_locked_i        (prbs.locked),
      .spy_armed_i          (spy.armed),
      .spy_triggered_i      (spy.triggered),
      .spy_done_i           (spy.done),
      .spy_trigger_bx_i     (spy.trigger_bx),
      .spy_addr_write_o     (spy_addr_write),
      .spy_addr_i           (spy_addr_reg),
      .spy_data_i           (spy_data_reg),
      .coord_addr_write_o   (coord_addr_write),
      .coord_data_write_o   (coord_data_write),
      .coord_status_clear_o (coord_status_clear),
      .coord_addr_i         (coord_addr_reg),
      .coord_data_i         (coord_data_reg),
      .coord_status_i       (coord_status_reg),
      .output_status_i      (output_status),
      .seu_o                (regfile_seu)
  );

  sey_counter_port u_counter_port (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .select_i              (counter_select),
      .clear_all_i           (counter_clear_all),
      .clear_one_i           (counter_clear_one),
      .clear_index_i         (counter_clear_index),
      .rx_counter_i          (rx_mon.counter),
      .rx_clear_o            (rx_mon.counter_clear),
      .align_counter_i       (align_stat.counter),
      .align_clear_o         (align_stat.counter_clear),
      .mon_counter_i         (mon.counter),
      .mon_clear_o           (mon.counter_clear),
      .prbs_error_i          (prbs.error_count),
      .prbs_error_clear_o    (prbs.error_clear),
      .prbs_lock_loss_i      (prbs.lock_loss_count),
      .prbs_lock_loss_clear_o(prbs.lock_loss_clear),
      .output_counter_i      (share_stat.counter),
      .output_clear_o        (share_stat.counter_clear),
      .data_o                (counter_data)
  );

  sey_pattern_port u_pattern_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_write_i(pattern_addr_write),
      .data_write_i(pattern_data_write),
      .data_read_i (reg_read && reg_addr == RegPatternData),
      .wdata_i     (access_wdata),
      .addr_reg_o  (pattern_addr_reg),
      .data_reg_o  (pattern_data_reg),
      .access      (pattern_access),
      .seu_o       (pattern_seu)
  );

  sey_spy_port u_spy_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_write_i(spy_addr_write),
      .data_read_i (reg_read && reg_addr == RegSpyData),
      .wdata_i     (access_wdata),
      .addr_reg_o  (spy_addr_reg),
      .data_reg_o  (spy_data_reg),
      .access      (spy),
      .seu_o       (spy_seu)
  );

  sey_coord_port u_coord_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .addr_write_i  (coord_addr_write),
      .data_write_i  (coord_data_write),
      .data_read_i   (reg_read && reg_addr == RegCoordData),
      .status_clear_i(coord_status_clear),
      .wdata_i       (access_wdata),
      .addr_reg_o    (coord_addr_reg),
      .data_reg_o    (coord_data_reg),
      .status_reg_o  (coord_status_reg),
      .access        (coord_access),
      .seu_o         (coord_seu)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= target_seu | regfile_seu | pattern_seu | spy_seu | coord_seu;
    end
  end

  assign seu_o = seu_q;

endmodule
