
  logic clk;
  logic rst_n;
  logic ecc_single;
  logic ecc_double;
  logic spy_ecc_single;
  logic spy_ecc_double;
  logic prbs_error;
  logic prbs_lock_loss;
  logic playing;
  logic seu;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_rx_if rx ();
  sey_aligned_if aligned ();
  sey_inject_if inject ();
  sey_pattern_access_if access ();
  sey_prbs_if prbs ();
  sey_spy_if spy ();

  sey_pattern dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .timing          (timing),
      .cfg             (cfg),
      .rx              (rx),
      .aligned_in      (aligned),
      .inject          (inject),
      .access          (access),
      .prbs            (prbs),
      .spy             (spy),
      .ecc_single_o    (ecc_single),
      .ecc_double_o    (ecc_double),
      .spy_ecc_single_o(spy_ecc_single),
      .spy_ecc_double_o(spy_ecc_double),
      .prbs_error_o    (prbs_error),
      .prbs_lock_loss_o(prbs_lock_loss),
      .playing_o       (playing),
      .seu_o           (seu)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int passed = 0;
  int failed = 0;
  int crossing = 0;

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL crossing %0d: %s", crossing, message);
    end
  endtask
