`timescale 1ns / 1ps

module tb_reset_edge;
  import sey_pkg::*;

  localparam real CoreHalfPeriod = 6.25;
  localparam real RxSkewStep = 0.37;
  localparam real SampleDelay = 1.0;
  localparam int HeldCycles = 40;
  localparam int RunCycles = 300;
  localparam int ReassertCycles = 8;
  localparam real ReassertOffset = 4.1;

  logic                          clk_core;
  logic                          rst_core_n;
  logic [          NumLinks-1:0] rx_clk;
  logic [          NumLinks-1:0] rx_rst_n;
  logic [NumLinks*LinkWordW-1:0] rx_data;
  logic [          NumLinks-1:0] rx_dv;
  logic [          NumLinks-1:0] rx_er;
  logic [          NumLinks-1:0] rx_sd;
  logic [             FcmdW-1:0] fcmd;
  logic                          fcmd_strobe;
  logic [            FrameW-1:0] trig_frame;
  logic                          trig_strobe;
  logic [           StreamW-1:0] tdata;
  logic                          tvalid;
  logic                          tlast;
  logic [           StreamW-1:0] tdata1;
  logic                          tvalid1;
  logic                          tlast1;
  logic                          throttle;
  logic                          sda_oe;
  logic                          irq;

  int                            passed;
  int                            failed;

  // reset pins low from time 0, clocks start low so that the first edge is a rising one
  initial begin
    rst_core_n = 1'b0;
    rx_rst_n   = '0;
    clk_core   = 1'b0;
    forever #(CoreHalfPeriod) clk_core = ~clk_core;
  end

  for (genvar n = 0; n < NumLinks; n++) begin : g_link
    initial begin
      rx_clk[n] = 1'b0;
      #(RxSkewStep * (n + 1));
      forever #(CoreHalfPeriod) rx_clk[n] = ~rx_clk[n];
    end
  end

  // idle links and an idle command stream, with a strobe in every other cycle
  assign rx_data = '0;
  assign rx_dv = '0;
  assign rx_er = '0;
  assign rx_sd = '1;
  assign fcmd = '0;

  initial fcmd_strobe = 1'b0;
  always @(negedge clk_core) fcmd_strobe <= !fcmd_strobe;

  sey_roc_top u_dut (
      .clk_core_i      (clk_core),
      .rst_core_ni     (rst_core_n),
      .rx_clk_i        (rx_clk),
      .rx_rst_ni       (rx_rst_n),
      .rx_data_i       (rx_data),
      .rx_dv_i         (rx_dv),
      .rx_er_i         (rx_er),
      .rx_sd_i         (rx_sd),
      .fcmd_i          (fcmd),
      .fcmd_strobe_i   (fcmd_strobe),
      .trig_frame_o    (trig_frame),
      .trig_strobe_o   (trig_strobe),
      .m_axis_tdata_o  (tdata),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tready_i (1'b1),
      .m_axis_tlast_o  (tlast),
      .m1_axis_tdata_o (tdata1),
      .m1_axis_tvalid_o(tvalid1),
      .m1_axis_tready_i(1'b1),
      .m1_axis_tlast_o (tlast1),
      .throttle_o      (throttle),
      .i2c_scl_i       (1'b1),
      .i2c_sda_i       (!sda_oe),
      .i2c_sda_oe_o    (sda_oe),
      .i2c_addr_i      (3'b000),
      .irq_o           (irq)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0t] %s", $realtime, what);
    end
  endfunction

  // every output at its reset value
  task automatic check_outputs(input string what);
    check(tvalid == 1'b0, {what, ": m_axis_tvalid_o low"});
    check(tlast == 1'b0, {what, ": m_axis_tlast_o low"});
    check(tdata == '0, $sformatf("%s: m_axis_tdata_o 0, not %h", what, tdata));
    check(tvalid1 == 1'b0, {what, ": m1_axis_tvalid_o low"});
    check(tlast1 == 1'b0, {what, ": m1_axis_tlast_o low"});
    check(tdata1 == '0, $sformatf("%s: m1_axis_tdata_o 0, not %h", what, tdata1));
    check(trig_strobe == 1'b0, {what, ": trig_strobe_o low"});
    check(trig_frame == '0, $sformatf("%s: trig_frame_o 0, not %h", what, trig_frame));
    check(throttle == 1'b0, {what, ": throttle_o low"});
    check(sda_oe == 1'b0, {what, ": i2c_sda_oe_o low"});
    check(irq == 1'b0, {what, ": irq_o low"});
  endtask

  initial begin
    passed = 0;
    failed = 0;

    // power-up: the first core edge with the pin low resets every output
    @(posedge clk_core);
    #(SampleDelay);
    check_outputs("first core edge after power-up");
    for (int cycle = 1; cycle < HeldCycles; cycle++) begin
      @(posedge clk_core);
      #(SampleDelay);
      check_outputs($sformatf("core edge %0d in reset", cycle + 1));
    end

    // release, run, then assert the pin between two edges
    @(negedge clk_core);
    rx_rst_n   = '1;
    rst_core_n = 1'b1;
    repeat (RunCycles) @(posedge clk_core);
    #(ReassertOffset);
    rst_core_n = 1'b0;
    for (int cycle = 0; cycle < ReassertCycles; cycle++) begin
      @(posedge clk_core);
      #(SampleDelay);
      check_outputs($sformatf("core edge %0d after the pin fell", cycle + 1));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reset edge test failed");
    $finish;
  end

endmodule
