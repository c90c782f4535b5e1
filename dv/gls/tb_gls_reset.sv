`timescale 1ns / 1ps

module tb_gls_reset;
  import sey_pkg::*;

  localparam real CoreHalfPeriod = 6.25;
  localparam real RxSkewStep = 0.37;
  localparam int HeldCheckFrom = 1;
  localparam int ResetCyclesDefault = 60;
  // the first realign-all confirms its arrivals over a whole orbit of 3,564 crossings
  localparam int CheckCyclesDefault = 8000;
  localparam int FirstMarker = 230;
  localparam int FirstAccept = 400;
  localparam int AcceptSpacing = 150;
  localparam int AcceptDrain = 400;
  localparam int MaxReports = 10;
  localparam logic [FcmdW-1:0] CmdIdleByte = 8'h00;
  localparam logic [FcmdW-1:0] CmdAcceptByte = 8'h4B;

  logic                            clk_core = 1'b0;
  logic                            rst_core_n;
  logic   [          NumLinks-1:0] rx_clk = '0;
  logic   [          NumLinks-1:0] rx_rst_n;
  logic   [NumLinks*LinkWordW-1:0] rx_data;
  logic   [          NumLinks-1:0] rx_dv;
  logic   [          NumLinks-1:0] rx_er;
  logic   [          NumLinks-1:0] rx_sd;
  logic   [             FcmdW-1:0] fcmd;
  logic                            fcmd_strobe;
  logic   [            FrameW-1:0] trig_frame;
  logic                            trig_strobe;
  logic   [           StreamW-1:0] tdata;
  logic                            tvalid;
  logic                            tready;
  logic                            tlast;
  logic   [           StreamW-1:0] tdata1;
  logic                            tvalid1;
  logic                            tlast1;
  logic                            throttle;
  logic                            sda_oe;
  logic                            sda_line;
  logic                            irq;
  logic   [          NumSlots+5:0] control;
  logic   [  FrameW+2*StreamW+8:0] outputs;

  int                              reset_cycles;
  int                              check_cycles;
  longint                          cycle;
  longint                          release_cycle;
  bit                              in_reset;
  bit                              checking;
  bit                              done;
  bit                              frame_defined;
  int                              crossings;
  int                              reports;
  int                              passed;
  int                              failed;

  int                              held_errors;
  int                              control_errors;
  int                              payload_errors;
  int                              frame_errors;
  int                              strobes;
  int                              filled_frames;
  int                              words;
  string                           trace_name;
  int                              trace;
  int                              accepts;
  int                              fragments;
  int                              last_unknown_cycle;

  // Clocks: the receive clocks are frequency-locked to the core with a fixed skew per link. They
  // start at 0 from their declarations, because Icarus takes a step from X to 0 at time zero as a
  // falling edge, which would shift every stimulus process by a cycle against Verilator.
  initial begin
    forever #(CoreHalfPeriod) clk_core = ~clk_core;
  end

  for (genvar n = 0; n < NumLinks; n++) begin : g_link
    logic [  BxW-1:0] link_bx;
    bit               second_word;
    logic [StubW-1:0] stub;

    initial begin
      #(RxSkewStep * (n + 1));
      forever #(CoreHalfPeriod) rx_clk[n] = ~rx_clk[n];
    end

    // every link sends valid stubs with markers, and the first markers arrive soon after the
    // arrival measurement opens so that alignment completes within the check
    initial begin
      link_bx = BxW'(OrbitDefault - FirstMarker + 3 * n);
      second_word = 1'b0;
      rx_sd[n] = 1'b1;
      rx_dv[n] = 1'b1;
      rx_er[n] = 1'b0;
      rx_data[n*LinkWordW+:LinkWordW] = '0;
      forever begin
        @(negedge rx_clk[n]);
        if (!second_word) begin
          stub = '0;
          stub[StubOrder1Bit] = 1'b1;
          stub[StubBc0Bit] = (link_bx == 0);
          stub[StubBxLsbHi:StubBxLsbLo] = link_bx[1:0];
          stub[StubValidBit] = 1'b1;
          stub[StubQualityHi:StubQualityLo] = QualityW'(link_bx + n);
          stub[22:16] = 7'(n);
          stub[14:0] = 15'(link_bx);
          rx_data[n*LinkWordW+:LinkWordW] = stub[31:16];
        end else begin
          rx_data[n*LinkWordW+:LinkWordW] = stub[15:0];
          link_bx = (link_bx == BxW'(OrbitDefault - 1)) ? '0 : link_bx + 1'b1;
        end
        second_word = !second_word;
      end
    end
  end

  // the I2C bus idles with SDA pulled up, so an unknown enable reaches the input as it would the pin
  assign sda_line = ~sda_oe;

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
      .m_axis_tready_i (tready),
      .m_axis_tlast_o  (tlast),
      .m1_axis_tdata_o (tdata1),
      .m1_axis_tvalid_o(tvalid1),
      .m1_axis_tready_i(tready),
      .m1_axis_tlast_o (tlast1),
      .throttle_o      (throttle),
      .i2c_scl_i       (1'b1),
      .i2c_sda_i       (sda_line),
      .i2c_sda_oe_o    (sda_oe),
      .i2c_addr_i      (3'b000),
      .irq_o           (irq)
  );

  function automatic logic [NumSlots-1:0] slot_valid(input logic [FrameW-1:0] frame);
    for (int slot = 0; slot < NumSlots; slot++) slot_valid[slot] = frame[SlotW*slot+SlotW-1];
  endfunction

  function automatic bit unknown(input logic [FrameW-1:0] value);
    return (^value) === 1'bx;
  endfunction

  // control outputs, and every output, all of which are 0 while the core reset is held
  assign control = {tvalid1, tvalid, slot_valid(trig_frame), trig_strobe, throttle, sda_oe, irq};
  assign outputs = {
    trig_frame, trig_strobe, tdata, tvalid, tlast, tdata1, tvalid1, tlast1, throttle, sda_oe, irq
  };

  function automatic string control_text();
    return $sformatf(
        "tvalid %b %b slot valid %b strobe %b throttle %b sda_oe %b irq %b",
        tvalid,
        tvalid1,
        slot_valid(
            trig_frame
        ),
        trig_strobe,
        throttle,
        sda_oe,
        irq
    );
  endfunction

  task automatic report(input string what);
    if (reports < MaxReports) $display("[gls] cycle %0d: %s", cycle, what);
    reports++;
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[gls] pass: %s", what);
    end else begin
      failed++;
      $display("[gls] FAIL: %s", what);
    end
  endtask

  // Stimulus and sampling of the core side share one process, so that Icarus and Verilator
  // order them alike and the traces of the two can be compared. Outputs are sampled in the
  // middle of each core cycle, once every gate has settled.
  initial begin
    cycle = 0;
    tready = 1'b1;
    fcmd_strobe = 1'b0;
    fcmd = CmdIdleByte;
    rst_core_n = 1'b0;
    in_reset = 1'b1;
    checking = 1'b0;
    done = 1'b0;
    crossings = 0;
    forever begin
      @(negedge clk_core);
      cycle++;
      tready = (cycle % 5) != 0;

      if (in_reset && cycle >= longint'(HeldCheckFrom) && outputs !== '0) begin
        held_errors++;
        report($sformatf(
               "in reset: %s, tdata %h tlast %b frame %h", control_text(), tdata, tlast, trig_frame
               ));
      end

      if (checking) begin
        if (unknown(FrameW'(control))) begin
          control_errors++;
          last_unknown_cycle = int'(cycle - release_cycle);
          report($sformatf("%0d cycles after release: %s", cycle - release_cycle, control_text()));
        end
        if (tvalid === 1'b1 && unknown(FrameW'({tlast, tdata}))) begin
          payload_errors++;
          report($sformatf("stream word unknown while valid: tdata %h tlast %b", tdata, tlast));
        end
        if (tvalid1 === 1'b1 && unknown(FrameW'({tlast1, tdata1}))) begin
          payload_errors++;
          report($sformatf("output 1 word unknown while valid: tdata %h tlast %b", tdata1, tlast1));
        end
        if (trig_strobe === 1'b1) begin
          if (trace != 0) $fdisplay(trace, "%0d frame %h", cycle - release_cycle, trig_frame);
          strobes++;
          frame_defined = 1'b1;
          if (slot_valid(trig_frame) != '0) filled_frames++;
        end
        if (frame_defined && unknown(trig_frame)) begin
          frame_errors++;
          report($sformatf("trigger frame unknown after a strobe: %h", trig_frame));
        end
        if (tvalid === 1'b1 && tready) begin
          if (trace != 0) $fdisplay(trace, "%0d word %b %h", cycle - release_cycle, tlast, tdata);
          words++;
        end
        if (tvalid === 1'b1 && tready && tlast === 1'b1) fragments++;
      end

      // core reset released one cycle after the receive resets
      if (cycle == longint'(reset_cycles) + 1) begin
        rst_core_n = 1'b1;
        in_reset = 1'b0;
        release_cycle = cycle;
        checking = 1'b1;
      end else if (checking && cycle == release_cycle + longint'(check_cycles)) begin
        checking = 1'b0;
        done = 1'b1;
      end

      // a strobe in every crossing, idle apart from spaced accepts after the release
      fcmd_strobe = !fcmd_strobe;
      fcmd = CmdIdleByte;
      if (fcmd_strobe && checking) begin
        crossings++;
        if (crossings >= FirstAccept && crossings % AcceptSpacing == 0
            && crossings < check_cycles / 2 - AcceptDrain) begin
          fcmd = CmdAcceptByte;
          accepts++;
        end
      end
    end
  end

  // receive resets released each on its own clock, then the report
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = ResetCyclesDefault;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = CheckCyclesDefault;
    trace = 0;
    if ($value$plusargs("trace=%s", trace_name)) trace = $fopen(trace_name, "w");
    {passed, failed, reports} = '0;
    {held_errors, control_errors, payload_errors, frame_errors} = '0;
    {strobes, filled_frames, accepts, fragments, words} = '0;
    frame_defined = 1'b0;
    $display("[gls] resets held for %0d core cycles, outputs checked for %0d cycles after release",
             reset_cycles, check_cycles);
    rx_rst_n = '0;

    repeat (reset_cycles) @(negedge clk_core);
    for (int n = 0; n < NumLinks; n++) begin
      @(negedge rx_clk[n]);
      rx_rst_n[n] = 1'b1;
    end

    wait (done);
    $display(
        "[gls] %0d trigger strobes (%0d with a valid slot), %0d accepts, %0d fragments of %0d words after release",
        strobes, filled_frames, accepts, fragments, words);
    if (control_errors != 0)
      $display("[gls] last unknown control output %0d cycles after release", last_unknown_cycle);
    check(held_errors == 0, $sformatf(
          "every output 0 from core edge %0d with the reset pin low until release (%0d cycles in error)",
          HeldCheckFrom,
          held_errors
          ));
    check(control_errors == 0, $sformatf(
          "every control output known on each of %0d cycles after release (%0d cycles in error)",
          check_cycles,
          control_errors
          ));
    check(payload_errors == 0, $sformatf(
          "tdata and tlast known whenever tvalid is high (%0d cycles in error)", payload_errors));
    check(frame_errors == 0, $sformatf(
          "trigger frame known from the first strobe after release (%0d cycles in error)",
          frame_errors
          ));
    check(filled_frames > 0, "trigger frames with stubs once the links are aligned");
    check(accepts > 0 && fragments == accepts, $sformatf(
          "one fragment per accept (%0d accepts, %0d fragments)", accepts, fragments));
    if (trace != 0) $fclose(trace);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gate-level reset check failed");
    $finish;
  end

  // watchdog
  always @(posedge clk_core) begin
    if (cycle > longint'(reset_cycles) + longint'(check_cycles) + 1000) begin
      $display("[gls] watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

endmodule
