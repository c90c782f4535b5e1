module tb_top;
  import tb_top_pkg::*;
  import sey_pkg::*;

  localparam int CmdIdleCode = 0;
  localparam int CmdBc0Code = 1;
  localparam int CmdBcrCode = 2;
  localparam int CmdEcrCode = 3;
  localparam int CmdResyncCode = 4;
  localparam int TestGroups = 7;

  logic                     clk_core;
  logic                     rst_core_n;
  logic   [   NumLinks-1:0] rx_rst_n;
  logic   [   NumLinks-1:0] rx_clk;
  logic   [   NumLinks-1:0] rx_dv;
  logic   [   NumLinks-1:0] rx_er;
  logic   [   NumLinks-1:0] rx_sd;
  logic   [NumLinks*16-1:0] rx_data;
  logic   [            7:0] fcmd;
  logic                     fcmd_strobe;
  logic   [     FrameW-1:0] trig_frame;
  logic                     trig_strobe;
  logic   [           31:0] tdata;
  logic                     tvalid;
  logic                     tready;
  logic                     tlast;
  logic   [           31:0] tdata1;
  logic                     tvalid1;
  logic                     tready1;
  logic                     tlast1;
  logic                     throttle;
  logic                     scl;
  logic                     sda_low_tb;
  logic                     sda_oe;
  logic                     sda_line;
  logic   [            2:0] i2c_addr;
  logic   [            6:0] i2c_device;
  logic                     irq;

  string                    test;
  bit                       test_started;
  bit     [ TestGroups-1:0] test_claimed;
  longint                   w_release;
  longint                   t_release;
  logic   [           31:0] last_reference;
  logic   [           31:0] last_status              [NumLinks];
  longint                   watchdog_cycles = 0;
  longint                   watchdog_limit = 600_000;

  initial clk_core = 1'b0;
  always #6250 clk_core = ~clk_core;

  assign sda_line = !(sda_low_tb || sda_oe);

  for (genvar n = 0; n < NumLinks; n++) begin : g_link
    tb_link_driver #(
        .Link(n)
    ) u_driver (
        .rx_clk_o (rx_clk[n]),
        .rx_data_o(rx_data[16*n+:16]),
        .rx_dv_o  (rx_dv[n]),
        .rx_er_o  (rx_er[n]),
        .rx_sd_o  (rx_sd[n])
    );
  end

  tb_fcmd_driver u_fcmd (
      .clk_i     (clk_core),
      .throttle_i(throttle),
      .fcmd_o    (fcmd),
      .strobe_o  (fcmd_strobe)
  );

  tb_i2c_master u_i2c (
      .scl_o    (scl),
      .sda_low_o(sda_low_tb),
      .sda_i    (sda_line),
      .device_i (i2c_device)
  );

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
      .m1_axis_tready_i(tready1),
      .m1_axis_tlast_o (tlast1),
      .throttle_o      (throttle),
      .i2c_scl_i       (scl),
      .i2c_sda_i       (sda_line),
      .i2c_sda_oe_o    (sda_oe),
      .i2c_addr_i      (i2c_addr),
      .irq_o           (irq)
  );

  tb_axis_sink #(
      .Port(0)
  ) u_sink (
      .clk_i     (clk_core),
      .rst_pin_ni(rst_core_n),
      .tdata_i   (tdata),
      .tvalid_i  (tvalid),
      .tlast_i   (tlast),
      .tready_o  (tready)
  );

  tb_axis_sink #(
      .Port(1)
  ) u_sink1 (
      .clk_i     (clk_core),
      .rst_pin_ni(rst_core_n),
      .tdata_i   (tdata1),
      .tvalid_i  (tvalid1),
      .tlast_i   (tlast1),
      .tready_o  (tready1)
  );

  tb_trig_monitor u_monitor (
      .clk_i     (clk_core),
      .rst_pin_ni(rst_core_n),
      .frame_i   (trig_frame),
      .strobe_i  (trig_strobe),
      .throttle_i(throttle)
  );

  // watchdog
  always @(posedge clk_core) begin
    watchdog_cycles++;
    if (watchdog_cycles == watchdog_limit) begin
      $display("[tb] watchdog: %0d core cycles without the end of test %s", watchdog_cycles, test);
      $display("%0d passed, %0d failed", sm_passed() + tb_passed, sm_failed() + tb_failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // helpers

  task automatic wait_x(input longint n);
    longint target;
    target = w_now + n;
    while (w_now < target) @(negedge clk_core);
  endtask

  task automatic wait_until(input longint w);
    while (w_now < w) @(negedge clk_core);
  endtask

  function automatic void at(input longint w, input int l1a, input int code, input int mask = 0);
    sched_cmd[w] = (longint'(mask & 8'hFF) << 8) | longint'((l1a & 1) << 3) | longint'(code & 7);
  endfunction

  task automatic wr(input logic [7:0] addr, input logic [31:0] data, input bit to_model = 1'b1);
    bit ok;
    u_i2c.reg_write(addr, data, ok, to_model);
    check(ok, $sformatf("I2C write of register %02x acknowledged", addr));
    if (to_model)
      $display(
          "[tb] register %02x written with %08x, in force from crossing %0d",
          addr,
          data,
          u_i2c.write_sampled_w + 1
      );
  endtask

  // a write with accepts in the crossings first to last around the one it takes effect in
  task automatic wr_accepts_around(input logic [7:0] addr, input logic [31:0] data, input int first,
                                   input int last);
    fork
      begin
        longint effect;
        @(u_i2c.write_sampled);
        effect = u_i2c.write_sampled_w + 1;
        check(effect + first > w_now + 1, $sformatf(
              "write taking effect in crossing %0d reported in crossing %0d", effect, w_now));
        for (int i = first; i <= last; i++) at(effect + i, 1, CmdIdleCode);
        $display("[tb] register %02x takes effect in crossing %0d, accepts from %0d to %0d", addr,
                 effect, effect + first, effect + last);
      end
    join_none
    wr(addr, data);
  endtask

  task automatic rd(input logic [7:0] addr, output logic [31:0] value);
    bit ok;
    u_i2c.read1(addr, value, ok);
    check(ok, $sformatf("I2C read of register %02x acknowledged", addr));
  endtask

  task automatic rd_counter(input int index, output logic [31:0] value);
    wr(RegCounterSelect, 32'(index), 1'b0);
    rd(RegCounterData, value);
  endtask

  task automatic drain(input longint max_crossings = 10000);
    longint start;
    start = w_now;
    while (sm_pending() != 0 && w_now - start < max_crossings) wait_x(16);
    check(sm_pending() == 0, $sformatf(
          "%0d fragments still missing after %0d crossings", sm_pending(), max_crossings));
  endtask

  // outputs

  // OUTPUT_ENABLE, reported to the model with its crossing
  task automatic set_outputs(input logic [1:0] enable);
    wr(RegOutputEnable, 32'(enable));
  endtask

  // COMMAND flush of one output; the sink reports the crossing it acts in when a word is dropped
  task automatic flush_output(input int port);
    wr(RegCommand, 32'(1) << (CmdBitFlushBase + port));
  endtask

  task automatic read_output_status(input int port, output logic [31:0] value);
    rd(RegOutputStatusBase + 8'(port), value);
  endtask

  // both outputs empty and the builder writing to neither: accepts still without a fragment are
  // settled by the model as dropped by a flush, or reported missing
  task automatic settle_outputs(input longint max_crossings = 2000);
    logic [31:0] s0, s1;
    longint start;
    start = w_now;
    forever begin
      read_output_status(0, s0);
      read_output_status(1, s1);
      if ((s0 & 32'h0040_03FF) == 0 && (s1 & 32'h0040_03FF) == 0 && !tvalid && !tvalid1) break;
      if (w_now - start > max_crossings) begin
        check(0, $sformatf(
              "outputs still busy after %0d crossings (OUTPUT_STATUS %08x %08x)",
              max_crossings,
              s0,
              s1
              ));
        break;
      end
      wait_x(16);
    end
    void'(sm_outputs_idle());
  endtask

  // counters 232 + n and 234 + n against the model
  task automatic check_output_counters();
    logic [31:0] sent, dropped;
    for (int port = 0; port < 2; port++) begin
      rd_counter(CounterBaseOutput + port, sent);
      rd_counter(CounterBaseOutput + 2 + port, dropped);
      $display("[tb] output %0d: fragment counter %0d, dropped counter %0d", port, sent[15:0],
               dropped[15:0]);
      void'(sm_output_check_counters(port, 32'(sent[15:0]), 32'(dropped[15:0])));
    end
  endtask

  // figures of both outputs in the form the README quotes
  task automatic report_outputs(input string tag, input longint crossings,
                                input longint throttle_crossings, input longint frag0[2]);
    $display(
        "[tb] %s: %0d crossings, fragments on output 0 %0d, on output 1 %0d, throttle in %0d crossings (%.3f%%)",
        tag, crossings, smd_output_stat(0, OutFragments) - frag0[0], smd_output_stat(1, OutFragments
        ) - frag0[1], throttle_crossings, 100.0 * real'(throttle_crossings) / real'(crossings));
  endtask

  task automatic core_reset_assert();
    @(negedge clk_core);
    rst_core_n = 1'b0;
    sm_core_reset(w_now + 1, $time);
    sm_axis_abort();
  endtask

  task automatic core_reset_release();
    @(negedge clk_core);
    rst_core_n = 1'b1;
    w_release  = w_now;
    t_release  = $time;
    sm_core_release(w_now + 12);
  endtask

  // polls ALIGN_STATUS until an alignment is done; the discontinuity lies between the last poll that
  // did not show it and the one that did
  task automatic wait_aligned(input longint w_start, input longint min_wait, output longint disc_lo,
                              output longint disc_hi, input bit expect_timeout = 1'b0);
    logic [31:0] d[];
    bit ok;
    longint cap;
    logic [31:0] v;
    disc_lo = w_start;
    disc_hi = w_start;
    v = '0;
    forever begin
      u_i2c.reg_read(RegAlignStatus, 1, d, ok, cap);
      v = ok ? d[0] : '0;
      if (ok && v[3] && v[1:0] == 2'd2 && w_now - w_start >= min_wait) begin
        disc_hi = w_now;
        break;
      end
      if (!(ok && v[3] && v[1:0] == 2'd2)) disc_lo = cap;
      if (w_now - w_start > 80000) begin
        check(0, $sformatf(
              "alignment not done after %0d crossings (ALIGN_STATUS %08x)", w_now - w_start, v));
        break;
      end
    end
    check(v[2] == expect_timeout, $sformatf(
          "ALIGN_STATUS timeout bit %0d, expected %0d", v[2], expect_timeout));
  endtask

  task automatic handover(input longint disc_lo, input longint disc_hi);
    logic [31:0] d[];
    logic [31:0] masked;
    bit ok;
    longint cap;
    // ALIGN_REFERENCE and LINK_MASKED are adjacent, so one burst reads both
    u_i2c.reg_read(RegAlignReference, 2, d, ok, cap);
    check(ok, "I2C burst read of ALIGN_REFERENCE and LINK_MASKED");
    last_reference = ok ? d[0] : '0;
    masked = ok ? d[1] : '1;
    u_i2c.reg_read(RegLinkStatusBase, NumLinks, d, ok, cap);
    check(ok, "I2C burst read of LINK_STATUS");
    for (int n = 0; n < NumLinks; n++) begin
      last_status[n] = ok ? d[n] : '0;
      smd_link_status(n, last_status[n]);
    end
    $display(
        "[tb] hand-over at crossing %0d: reference %08x, masked %04x, discontinuity in %0d..%0d",
        w_now, last_reference, masked[15:0], disc_lo, disc_hi);
    for (int n = 0; n < NumLinks; n++)
      $display(
          "[tb]   link %2d: state %0d delay %2d arrival %4d",
          n,
          last_status[n][9:8],
          last_status[n][6:0],
          last_status[n][23:12]
      );
    begin
      // investigation aid for a reference that is known to be off; the make targets never pass it
      int adjust;
      logic [31:0] reference;
      reference = last_reference;
      if ($value$plusargs("ref_bx_adjust=%d", adjust)) begin
        reference[27:16] = 12'((int'(reference[27:16]) + adjust + 3564) % sm_active(ActOrbit));
        $display("[tb] ALIGN_REFERENCE crossing moved by %0d for the model (+ref_bx_adjust)",
                 adjust);
      end
      void'(smd_align(w_now + 1, reference, masked, disc_lo, disc_hi));
    end
    check_crossing();
  endtask

  // the crossing counter read through I2C against the model, allowing for the capture time
  task automatic check_crossing();
    logic [31:0] d[];
    bit ok;
    longint cap;
    int bx, orbit, diff;
    u_i2c.reg_read(RegCrossing, 1, d, ok, cap);
    bx = sm_bx();
    orbit = sm_active(ActOrbit);
    // the model counter has moved on since the capture
    diff = ((bx - int'(w_now - cap) - int'(d[0][11:0])) % orbit + orbit) % orbit;
    if (diff > orbit / 2) diff -= orbit;
    // the capture falls somewhere in the address byte that precedes the first data byte
    check(ok && diff >= -3 && diff <= 45, $sformatf(
          "CROSSING %0d, model %0d at the capture (difference %0d)",
          d[0][11:0],
          bx - int'(w_now - cap),
          diff
          ));
  endtask

  task automatic align_and_handover(input longint w_start, input bit expect_timeout = 1'b0,
                                    input longint min_wait = 0);
    longint lo, hi;
    wait_x(16);
    at(w_now + 2, 0, CmdBcrCode);
    wait_x(4);
    wait_aligned(w_start, min_wait, lo, hi, expect_timeout);
    handover(lo, hi);
  endtask

  task automatic power_up();
    rst_core_n = 1'b0;
    rx_rst_n   = '0;
    sm_core_reset(0, 0);
    run = 1;
    repeat (40) @(negedge clk_core);
    for (int n = 0; n < NumLinks; n++) begin
      @(negedge rx_clk[n]);
      rx_rst_n[n] = 1'b1;
    end
    repeat (20) @(negedge clk_core);
    core_reset_release();
  endtask

  task automatic bring_up(input bit expect_timeout = 1'b0);
    power_up();
    align_and_handover(w_release, expect_timeout);
  endtask

  // a realign-all through COMMAND, then a new hand-over
  task automatic realign_all();
    longint w0, lo, hi;
    wr(RegCommand, 32'(1 << CmdBitRealign));
    w0 = u_i2c.write_sampled_w + 1;
    wait_aligned(w0, sm_active(ActOrbit) + 200, lo, hi);
    handover(w0, hi);
  endtask

  // writes a shadow register set, a Resync, and waits for the application
  task automatic shadow_apply(input int depth, input int window, input int orbit, input int offset,
                              input longint resync_at = -1);
    logic [31:0] v;
    longint r;
    if (depth >= 0) wr(RegLatencyDepth, 32'(depth));
    if (window >= 0) wr(RegWindowSize, 32'(window));
    if (orbit >= 0) wr(RegOrbitLength, 32'(orbit));
    if (offset >= 0) wr(RegGlobalOffset, 32'(offset));
    rd(RegShadowStatus, v);
    check(v[1:0] == 2'b10, $sformatf(
          "SHADOW_STATUS %0b after a shadow write, expected pending", v[1:0]));
    r = resync_at >= 0 ? resync_at : w_now + 4;
    at(r, 0, CmdResyncCode);
    wait_until(r + 20);
    rd(RegShadowStatus, v);
    check(v[1:0] == 2'b01, $sformatf("SHADOW_STATUS %0b after the Resync, expected applied", v[1:0]
          ));
    $display("[tb] shadow configuration applied at crossing %0d (Resync at %0d)",
             smd_last_shadow_apply(), r);
  endtask

  task automatic report_latency(input bit require);
    real mn, mx, worst;
    longint cnt;
    worst = 0.0;
    for (int n = 0; n < NumLinks; n++) begin
      smd_latency(n, mn, mx, cnt);
      if (cnt > 0 && mx > worst) worst = mx;
      $display("[tb] latency link %2d: %0d stubs, %.3f to %.3f crossings (%.1f to %.1f ns)", n,
               cnt, mn, mx, mn * 25.0, mx * 25.0);
      if (require) begin
        check(cnt > 0, $sformatf("link %0d latency measured", n));
        check(cnt == 0 || mx - mn < 1e-6, $sformatf("link %0d latency constant", n));
        check(cnt == 0 || mx <= 4.0 + 1e-9, $sformatf(
              "link %0d latency %.3f crossings, at most 4", n, mx));
      end
    end
    $display("[tb] worst trigger latency %.3f crossings (%.1f ns)", worst, worst * 25.0);
  endtask

  task automatic finish_test();
    int p, f;
    accept_ppm = 0;
    tready_stall = 0;
    tready1_stall = 0;
    drain();
    wait_x(200);
    void'(sm_outputs_account());
    sm_report();
    p = sm_passed() + tb_passed;
    f = sm_failed() + tb_failed;
    $display("[tb] test %s: %0d crossings, %0d fragments, %0d core cycles", test, w_now, smd_stat(
             StatFragments), watchdog_cycles);
    $display("%0d passed, %0d failed", p, f);
    if (f != 0) $fatal(1, "test %s failed", test);
    $finish;
  endtask

  // tests

  task automatic test_smoke();
    logic [31:0] v;
    bit ok;
    longint w;
    bring_up();
    rd(RegId, v);
    check(v == ChipId, $sformatf("ID %08x", v));
    rd(RegAlignStatus, v);
    check(v[3:0] == 4'b1010, $sformatf("ALIGN_STATUS %08x, expected done and aligned", v));
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x after alignment", v[15:0]));
    i2c_device = 7'h2A;
    u_i2c.read1(RegId, v, ok);
    check(!ok, "a wrong device address is not acknowledged");
    i2c_device = {4'b0101, i2c_addr};
    u_i2c.read1(8'h3F, v, ok);
    check(!ok, "a register address outside the map is not acknowledged");

    wait_x(sm_active(ActDepth) + 16);
    w = w_now + 10;
    at(w, 1, CmdIdleCode);
    at(w + 20, 1, CmdIdleCode);
    at(w + 21, 1, CmdIdleCode);
    at(w + 22, 1, CmdIdleCode);
    at(w + 40, 1, CmdEcrCode);
    at(w + 60, 1, CmdBcrCode);
    at(w + 80, 1, CmdIdleCode, 8'h10);
    at(w + 90, 1, CmdIdleCode, 8'h81);
    at(w + 100, 1, CmdIdleCode, 8'h06);
    at(w + 120, 1, 6);
    wait_x(300);
    drain();
    rd(RegEventCounter, v);
    check(v[23:0] == 24'(sm_event_counter()), $sformatf(
          "EVENT_COUNTER %0d, model %0d", v[23:0], sm_event_counter()));
    tready_low_pct = 30;
    accept_ppm = 20000;
    wait_x(3000);
  endtask

  task automatic test_throughput();
    longint c0, thr0, c1, thr1, frag0, words0, lost0;
    real pct;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    accept_ppm = 25000;
    c0 = smd_stat(StatCrossings);
    thr0 = smd_stat(StatThrottleCrossings);
    frag0 = smd_stat(StatFragments);
    words0 = smd_stat(StatWordsOut);
    lost0 = smd_stat(StatLost);
    wait_x(100000);
    c1 = smd_stat(StatCrossings);
    thr1 = smd_stat(StatThrottleCrossings);
    accept_ppm = 0;
    drain();
    pct = 100.0 * real'(thr1 - thr0) / real'(c1 - c0);
    $display(
        "[tb] throughput: %0d crossings, %0d fragments, %0d words, throttle in %0d crossings (%.3f%%)",
        c1 - c0, smd_stat(StatFragments) - frag0, smd_stat(StatWordsOut) - words0, thr1 - thr0,
        pct);
    check(smd_stat(StatLost) == lost0, $sformatf("%0d events lost", smd_stat(StatLost) - lost0));
    check(pct < 1.0, $sformatf("throttle in %.3f%% of crossings, target under 1%%", pct));
    check(smd_stat(StatFragments) - frag0 > 2000, "fragments of the run received");
  endtask

  task automatic test_word_errors();
    int err_links[4] = '{1, 6, 11, 14};
    logic [31:0] v;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    foreach (err_links[i]) link_err_ppm[err_links[i]] = 1000;
    tready_low_pct = 10;
    accept_ppm = 50000;
    wait_x(30000);
    accept_ppm = 0;
    foreach (err_links[i]) link_err_ppm[err_links[i]] = 0;
    drain();
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x after word errors", v[15:0]));
    foreach (err_links[i]) begin
      rd_counter(CounterBaseAlign + AlignCountersPerLink * err_links[i] + AlignCntOutOfSync, v);
      check(v[15:0] == 0, $sformatf("link %0d out-of-sync count %0d", err_links[i], v[15:0]));
      rd_counter(CounterBaseAlign + AlignCountersPerLink * err_links[i] + AlignCntErrored, v);
      $display("[tb] link %0d: %0d word errors injected, aligner counted %0d errored words",
               err_links[i], link_errors_injected[err_links[i]], v[15:0]);
      check(v[15:0] > 0, $sformatf("link %0d errored words counted", err_links[i]));
    end
    check(smd_stat(StatOutOfSync) == 0, "the model saw no out-of-sync declaration");
    $display("[tb] errored link words in the aligned rows: %0d", smd_stat(StatErroredWords));
  endtask

  // accepts in consecutive crossings with overlapping eight-crossing windows
  task automatic test_consecutive();
    longint w;
    bring_up();
    shadow_apply(-1, 8, -1, -1);
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    for (int burst = 0; burst < 6; burst++) begin
      w = w_now + 10;
      for (int i = 0; i < 12 + 3 * burst; i++) at(w + i, 1, CmdIdleCode);
      wait_x(40 + 12 + 3 * burst);
      drain();
    end
    // accepts every second and third crossing
    w = w_now + 10;
    for (int i = 0; i < 30; i++) at(w + 2 * i + (i % 3 == 0 ? 1 : 0), 1, CmdIdleCode);
    wait_x(100);
  endtask

  // a link losing lock inside windows; another link's BC0 one crossing early
  task automatic test_lock_loss();
    longint w;
    logic [31:0] v;
    int orbit;
    bring_up();
    orbit = sm_active(ActOrbit);
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    accept_ppm = 25000;
    w = w_now;
    link_los[3] = 20;
    // windows over the rows of the lost lock, read D crossings later
    for (int i = 0; i < 30; i++) at(w + sm_active(ActDepth) - 6 + 2 * i, 1, CmdIdleCode);
    wait_x(300);
    link_slip[9] = 1;
    w = w_now;
    for (int i = 0; i < 20; i++) at(w + sm_active(ActDepth) - 6 + 3 * i, 1, CmdIdleCode);
    wait_x(2 * orbit + 400);
    accept_ppm = 0;
    drain();
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x, links 3 and 9 readmitted", v[15:0]));
    rd_counter(CounterBaseAlign + AlignCountersPerLink * 3 + AlignCntOutOfSync, v);
    check(v[15:0] == 1, $sformatf("link 3 out-of-sync count %0d, expected 1", v[15:0]));
    rd_counter(CounterBaseAlign + AlignCountersPerLink * 9 + AlignCntOutOfSync, v);
    check(v[15:0] == 1, $sformatf("link 9 out-of-sync count %0d, expected 1", v[15:0]));
    rd_counter(CounterBaseAlign + AlignCountersPerLink * 9 + AlignCntReadmit, v);
    check(v[15:0] == 1, $sformatf("link 9 readmission count %0d, expected 1", v[15:0]));
    rd(RegLinkStatusBase + 9, v);
    check(v[6:0] == last_status[9][6:0] + 1, $sformatf(
          "link 9 delay %0d after BC0 one crossing early, was %0d", v[6:0], last_status[9][6:0]));
    $display("[tb] link 3 seen admitted again at row %0d, link 9 at row %0d", sm_link_first_seen(3
             ), sm_link_first_seen(9));
    accept_ppm = 25000;
    wait_x(2000);
  endtask

  // event buffers full under backpressure while accepts continue; counter reset and Resync with
  // events queued; a credit freed as a window closes
  task automatic test_backpressure();
    logic [31:0] v;
    longint w;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    // full stall with lost events and an event-counter reset inside it
    accept_ppm = 100000;
    tready_stall = 1;
    wait_x(1500);
    check(throttle == 1'b1, "throttle_o set with every credit taken");
    rd(RegReadoutStatus, v);
    $display("[tb] stalled: READOUT_STATUS %08x, %0d fragments outstanding", v, sm_outstanding());
    check(v[8] == 1'b1, "READOUT_STATUS throttle bit during the stall");
    at(w_now + 5, 0, CmdEcrCode);
    wait_x(500);
    tready_stall = 0;
    wait_x(2000);
    accept_ppm = 0;
    drain();
    check(smd_stat(StatLost) > 0, "events were lost during the stall");
    // Resync with events queued
    accept_ppm   = 100000;
    tready_stall = 1;
    wait_x(300);
    at(w_now + 3, 1, CmdResyncCode);
    wait_x(300);
    tready_stall = 0;
    accept_ppm   = 0;
    drain();
    // credits freed at every offset against window closes
    for (int i = 0; i < 24; i++) begin
      accept_ppm   = 500000;
      tready_stall = 1;
      wait_x(200 + i);
      repeat (i % 7) @(negedge clk_core);
      tready_stall = 0;
      wait_x(40);
      accept_ppm = 0;
      drain();
    end
    rd_counter(CounterBaseMonitor + MonLost, v);
    $display("[tb] lost events: model %0d, monitor counter %0d", smd_stat(StatLost), v[15:0]);
  endtask

  // overload that fills the run entries
  task automatic test_overload();
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    accept_ppm = 300000;
    for (int i = 0; i < 40; i++) begin
      tready_stall = 1;
      wait_x(150 + (i % 5) * 37);
      tready_stall = 0;
      repeat (3 + i % 11) @(negedge clk_core);
    end
    tready_stall = 1;
    wait_x(500);
    tready_stall = 0;
    accept_ppm   = 0;
    drain();
    check(smd_stat(StatLost) > 0, "events were lost in the overload");
  endtask

  // truncation at, one below and one above the limit, and at the two clamps
  task automatic test_truncation();
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    wr_accepts_around(RegTruncLimit, 24, -2, 1);
    wait_x(20);
    accept_ppm = 33000;
    wait_x(4000);
    accept_ppm = 0;
    drain();
    $display("[tb] stub counts one below, at and one above the limit: %0d %0d %0d", smd_stat(
             StatTruncBelow), smd_stat(StatTruncAt), smd_stat(StatTruncAbove));
    check(smd_stat(StatTruncBelow) > 0 && smd_stat(StatTruncAt) > 0 && smd_stat(StatTruncAbove) > 0,
          "fragments one below, at and one above the limit");
    wr_accepts_around(RegTruncLimit, 0, -2, 1);
    wait_x(20);
    accept_ppm = 20000;
    wait_x(2000);
    accept_ppm = 0;
    drain();
    wr(RegTruncLimit, 200);
    shadow_apply(-1, 8, -1, -1);
    for (int n = 0; n < NumLinks; n++) link_valid_pct[n] = 100;
    wait_x(sm_active(ActDepth) + 16);
    accept_ppm = 8000;
    wait_x(3000);
    accept_ppm = 0;
    drain();
    check(smd_stat(StatTruncated) > 0, "fragments truncated");
  endtask

  // TRUNC_LIMIT written while fragments accepted under the old limit wait behind a stall
  task automatic test_trunc_change();
    longint frag0, exact0, trunc0, queued, exact;
    bring_up();
    for (int n = 0; n < NumLinks; n++) link_valid_pct[n] = 100;
    wait_x(sm_active(ActDepth) + 16);
    check(sm_active(ActTrunc) > 3 * NumLinks, "the limit before the write keeps every stub");
    frag0 = smd_stat(StatFragments);
    exact0 = smd_stat(StatFragmentsExact);
    trunc0 = smd_stat(StatTruncated);
    tready_stall = 1;
    accept_ppm = 50000;
    wait_x(400);
    accept_ppm = 0;
    wait_x(40);
    queued = sm_outstanding();
    $display("[tb] %0d fragments outstanding at the TRUNC_LIMIT write", queued);
    check(queued >= 8 && queued < WindowCredits, $sformatf(
          "%0d fragments outstanding at the write, none lost", queued));
    check(smd_stat(StatFragments) == frag0, "no fragment left during the stall");
    wr(RegTruncLimit, 4);
    wait_x(20);
    tready_stall = 0;
    drain();
    check(smd_stat(StatFragments) - frag0 == queued, $sformatf(
          "%0d fragments after the stall, %0d queued", smd_stat(StatFragments) - frag0, queued));
    exact = smd_stat(StatFragmentsExact) - exact0;
    check(exact == queued, $sformatf(
          "%0d of the %0d queued fragments compared word for word", exact, queued));
    check(smd_stat(StatTruncated) == trunc0, "no queued fragment truncated");

    // the new limit applies to later accepts
    accept_ppm = 20000;
    wait_x(400);
    accept_ppm = 0;
    drain();
    check(smd_stat(StatTruncated) > trunc0, "fragments accepted after the write truncated");
  endtask

  // WINDOW_SIZE applied by a Resync while lost-event descriptors wait behind a stall
  task automatic test_lost_window();
    longint frag0, lost0, queued, release_at;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    check(sm_active(ActWindow) != 5, "window size before the change differs from 5");
    frag0 = smd_stat(StatFragments);
    lost0 = smd_stat(StatLost);
    tready_stall = 1;
    accept_ppm = 200000;
    wait_x(800);
    accept_ppm = 0;
    wait_x(40);
    queued = sm_outstanding();
    $display("[tb] %0d fragments outstanding before the window change", queued);
    check(queued > WindowCredits, $sformatf(
          "%0d fragments outstanding, more than the %0d credits", queued, WindowCredits));
    shadow_apply(-1, 5, -1, -1);
    check(sm_active(ActWindow) == 5, "window size 5 active in the model");
    wait_x(20);
    check(smd_stat(StatFragments) == frag0, "no fragment left before the window change");
    release_at = w_now;
    check(smd_last_shadow_apply() < release_at, "window change applied during the stall");
    tready_stall = 0;
    drain();
    $display("[tb] %0d lost-event fragments among %0d", smd_stat(StatLost) - lost0, smd_stat(
             StatFragments) - frag0);
    check(smd_stat(StatFragments) - frag0 == queued, $sformatf(
          "%0d fragments after the stall, %0d queued", smd_stat(StatFragments) - frag0, queued));
    check(smd_stat(StatLost) - lost0 > 0, "lost-event fragments among the queued ones");

    // accepts after the change open five-row windows
    tready_low_pct = 10;
    accept_ppm = 20000;
    wait_x(400);
    accept_ppm = 0;
    drain();
  endtask

  // ring double error

  localparam int RingMacros = 11;
  localparam int RingMacroW = 64;
  localparam int RingRowW = RingMacros * RingMacroW;
  localparam int RingEccMemory = 3;
  localparam int RingCounterUncorrectable = CounterBaseMonitor + MonEccBase + 2 * RingEccMemory + 1;

  // the code word of link n sits in bits 41n + 40 : 41n of the ring row, across the eleven macros,
  // with its data bits at the bottom. The flattened netlist of gls_smoke has no macro hierarchy, so
  // SEY_GLS leaves these accesses out.
  function automatic logic [RingRowW-1:0] ring_row(input int address);
`ifndef SEY_GLS
    logic [RingRowW-1:0] row;
    row[0*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[0].gen_macro.u_macro.u_core.memory[address];
    row[1*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[1].gen_macro.u_macro.u_core.memory[address];
    row[2*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[2].gen_macro.u_macro.u_core.memory[address];
    row[3*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[3].gen_macro.u_macro.u_core.memory[address];
    row[4*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[4].gen_macro.u_macro.u_core.memory[address];
    row[5*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[5].gen_macro.u_macro.u_core.memory[address];
    row[6*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[6].gen_macro.u_macro.u_core.memory[address];
    row[7*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[7].gen_macro.u_macro.u_core.memory[address];
    row[8*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[8].gen_macro.u_macro.u_core.memory[address];
    row[9*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[9].gen_macro.u_macro.u_core.memory[address];
    row[10*RingMacroW+:RingMacroW] = u_dut.u_event_buffer.u_ring.u_ram.gen_tile[10].gen_macro.u_macro.u_core.memory[address];
    return row;
`else
    $fatal(1, "ring_row reads the macro models, which a netlist build does not have");
    return '0;
`endif
  endfunction

  task automatic ring_macro_flip(input int address, input int position);
`ifndef SEY_GLS
    int offset;
    offset = position % RingMacroW;
    case (position / RingMacroW)
      0: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(address, offset);
      1: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[1].gen_macro.u_macro.flip_bit(address, offset);
      2: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[2].gen_macro.u_macro.flip_bit(address, offset);
      3: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[3].gen_macro.u_macro.flip_bit(address, offset);
      4: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[4].gen_macro.u_macro.flip_bit(address, offset);
      5: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[5].gen_macro.u_macro.flip_bit(address, offset);
      6: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[6].gen_macro.u_macro.flip_bit(address, offset);
      7: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[7].gen_macro.u_macro.flip_bit(address, offset);
      8: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[8].gen_macro.u_macro.flip_bit(address, offset);
      9: u_dut.u_event_buffer.u_ring.u_ram.gen_tile[9].gen_macro.u_macro.flip_bit(address, offset);
      10:
      u_dut.u_event_buffer.u_ring.u_ram.gen_tile[10].gen_macro.u_macro.flip_bit(address, offset);
      default: check(0, $sformatf("no ring macro holds bit %0d of the row", position));
    endcase
`else
    $fatal(1, "ring_macro_flip reads the macro models, which a netlist build does not have");
`endif
  endtask

  // the ring address whose every known link word equals the model's row as written, -1 unless
  // exactly one does
  function automatic int ring_address_of(input longint w);
    int found, hits, known;
    logic [RingRowW-1:0] row;
    int unsigned stub;
    int status;
    found = -1;
    hits  = 0;
    for (int address = 0; address < RingDepth; address++) begin
      row   = ring_row(address);
      known = 0;
      for (int n = 0; n < NumLinks; n++) begin
        status = sm_row_status(w, n, stub);
        if (status < 0) continue;
        if (status == 3) stub = 0;
        if (row[EccWordW*n+:AlignedW] != {2'(status), stub}) begin
          known = -1;
          break;
        end
        known++;
      end
      if (known > 0) begin
        found = address;
        hits++;
      end
    end
    return hits == 1 ? found : -1;
  endfunction

  localparam int RingWindow = 8;
  localparam int RingFlipRow = 4;

  // a double error in a ring word of the fifth row of an eight-row window, with the output stalled;
  // the two check bits leave the stored stub as it was
  task automatic test_ring_error();
    logic [31:0] v;
    longint t, w, close, flipped, exact0, frag0;
    int link, address, want, status, hit;
    int unsigned stub;
    logic [31:0] uncorrectable0;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    shadow_apply(-1, RingWindow, -1, -1);
    check(sm_active(ActWindow) == RingWindow, $sformatf(
          "window size %0d active in the model", RingWindow));
    rd_counter(RingCounterUncorrectable, uncorrectable0);
    wr(RegAlarm, 32'hFFFF, 1'b0);
    exact0 = smd_stat(StatFragmentsExact);
    frag0 = smd_stat(StatFragments);

    tready_stall = 1;
    t = w_now + 10;
    at(t, 1, CmdIdleCode);
    w = t + MatchOffsetK - sm_active(ActDepth) + RingFlipRow;
    close = t + MatchOffsetK + RingWindow - 1;
    wait_until(t + MatchOffsetK + RingFlipRow);

    // a valid word on odd seeds, an empty one on even seeds
    if (!$value$plusargs("seed=%d", want)) want = 1;
    want = want % 2;
    link = -1;
    for (int n = 0; n < NumLinks && link < 0; n++) if (sm_row_status(w, n, stub) == want) link = n;
    for (int n = 0; n < NumLinks && link < 0; n++) if (sm_row_status(w, n, stub) >= 0) link = n;
    check(link >= 0, $sformatf("row %0d has a link word the model knows", w));

    // the read time of ring rows is not specified, so the row is flipped once it is in the ring and
    // before its window closes, while no descriptor can point the builder at it
    address = -1;
    while (address < 0 && w_now < close) begin
      @(negedge clk_core);
      address = ring_address_of(w);
    end
    flipped = w_now;
    check(address >= 0, $sformatf("row %0d found at exactly one ring address", w));
    check(flipped < close, $sformatf(
          "row %0d flipped in crossing %0d, before the window closes in %0d", w, flipped, close));
    if (link >= 0 && address >= 0) begin
      status = sm_row_status(w, link, stub);
      ring_macro_flip(address, EccWordW * link + AlignedW);
      ring_macro_flip(address, EccWordW * link + AlignedW + 3);
      hit = sm_ring_error(w, link);
      check(hit == 1, $sformatf("%0d windows of the model hold row %0d", hit, w));
      $display(
          "[tb] ring address %0d, row %0d, link %0d (status %0d, stub %08x): check bits %0d and %0d flipped in crossing %0d, window closes in %0d",
          address, w, link, status, stub, AlignedW, AlignedW + 3, flipped, close);
    end

    // the builder is held well past the close, so every row can be read ahead
    wait_until(close + 32);
    tready_stall = 0;
    drain();

    check(smd_stat(StatFragments) - frag0 == 1, "one fragment sent");
    check(smd_stat(StatFragmentsExact) - exact0 == 1, "the fragment compared word for word");
    rd_counter(RingCounterUncorrectable, v);
    check(v[15:0] == uncorrectable0[15:0] + 16'd1, $sformatf(
          "ring uncorrectable counter %0d, expected %0d", v[15:0], uncorrectable0[15:0] + 16'd1));
    rd(RegAlarm, v);
    check(v[AlarmEccUncorrectable], $sformatf("ALARM %04x has the uncorrectable bit", v[15:0]));
  endtask

  // D, N, orbit and offset changed with windows open, then a Resync with accepts around it
  task automatic test_shadow();
    longint r, a, lo, hi, cap;
    logic [31:0] v;
    logic [31:0] d[];
    bit ok;
    int bx;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    accept_ppm = 20000;
    wr(RegLatencyDepth, 200);
    wr(RegWindowSize, 5);
    accept_ppm = 0;
    r = w_now + 30;
    for (int i = -12; i <= 12; i++) at(r + i, 1, i == 0 ? CmdResyncCode : CmdIdleCode);
    at(r, 1, CmdResyncCode);
    wait_until(r + 13);
    for (int i = 0; i < 12; i++) at(w_now + 16 + i, 1, CmdIdleCode);
    wait_x(60);
    rd(RegShadowStatus, v);
    $display("[tb] Resync at %0d, shadow applied at %0d", r, smd_last_shadow_apply());
    check(v[1:0] == 2'b01, $sformatf("SHADOW_STATUS %0b, expected applied", v[1:0]));
    check(sm_active(ActDepth) == 200 && sm_active(ActWindow) == 5,
          "new depth and window active in the model");
    wait_x(400);
    accept_ppm = 20000;
    wait_x(1000);
    accept_ppm = 0;
    drain();

    // global offset, with the depth raised to 500: every window of the next 500 crossings is stale
    wr(RegLatencyDepth, 500);
    wr(RegGlobalOffset, 5);
    r = w_now + 20;
    for (int i = -10; i <= 10; i++) at(r + i, 1, i == 0 ? CmdResyncCode : CmdIdleCode);
    wait_until(r + 12);
    for (int i = 0; i < 10; i++) at(w_now + 14 + i, 1, CmdIdleCode);
    wait_x(40);
    $display("[tb] Resync at %0d, offset 5 applied at %0d", r, smd_last_shadow_apply());
    rd(RegAlignReference, v);
    check(v[27:16] == 12'((last_reference[27:16] + 5) % sm_active(ActOrbit)), $sformatf(
          "ALIGN_REFERENCE crossing %0d after offset 5, was %0d", v[27:16], last_reference[27:16]));
    u_i2c.reg_read(RegLinkStatusBase, NumLinks, d, ok, cap);
    check(ok, "I2C burst read of LINK_STATUS after offset 5");
    for (int n = 0; n < NumLinks; n++)
      check(ok && d[n][6:0] == last_status[n][6:0] + 5, $sformatf(
            "link %0d delay %0d after offset 5", n, ok ? d[n][6:0] : 7'd0));
    accept_ppm = 20000;
    wait_x(1000);
    accept_ppm = 0;
    drain();
    check(smd_stat(StatStale) >= 10, $sformatf(
          "%0d stale fragments after the offset change with D = 500", smd_stat(StatStale)));

    // orbit length, with the crossing counter well inside the new orbit
    wr(RegLatencyDepth, 128);
    wr(RegOrbitLength, 3000);
    bx = sm_bx();
    r  = w_now + 20 + (bx > 2500 ? 3564 - bx + 100 : 0);
    for (int i = -10; i <= 10; i++) at(r + i, 1, i == 0 ? CmdResyncCode : CmdIdleCode);
    wait_until(r + 12);
    for (int n = 0; n < NumLinks; n++) link_orbit[n] = 3000;
    wait_until(r + 24);
    a = smd_last_shadow_apply();
    $display("[tb] Resync at %0d, orbit 3000 applied at %0d", r, a);
    check(a > r && sm_active(ActOrbit) == 3000 && sm_active(ActDepth) == 128,
          "orbit 3000 and depth 128 applied after the Resync");
    // a window over the rows from one before the application to three after it, read long before
    // the realign-all started by the new orbit can see a marker
    at(a + 125, 1, CmdIdleCode);
    // the realign-all started by the new orbit ends before another is commanded
    wait_aligned(r, 3000, lo, hi);
    realign_all();
    wait_x(sm_active(ActDepth) + 16);
    accept_ppm = 20000;
    wait_x(2000);
  endtask

  // one link masked and readmitted with D = 500 while accepts straddle both changes
  task automatic test_mask_readmit();
    longint w, r_off, r_on, start;
    logic [31:0] v;
    quality_mode = 2;
    link_force_best[7] = 1;
    for (int n = 0; n < NumLinks; n++) if (n != 7) link_valid_pct[n] = 15;
    bring_up();
    shadow_apply(500, 8, -1, -1);
    wait_x(520);
    tready_low_pct = 10;
    accept_ppm = 20000;
    wait_x(200);
    wr(RegLinkEnable, 32'hFFFF & ~(32'h1 << 7));
    wait_x(40);
    r_off = u_monitor.last_row_seen[7];
    $display("[tb] link 7 last shown in row %0d", r_off);
    accept_ppm = 0;
    wait_until(r_off + 470);
    for (int i = 0; i < 14; i++) at(r_off + 490 + i, 1, CmdIdleCode);
    wait_x(100);
    drain();
    accept_ppm = 20000;
    wr(RegLinkEnable, 32'hFFFF);
    start = w_now;
    while (u_monitor.last_row_seen[7] <= r_off + 60 && w_now - start < 3 * 3564) wait_x(50);
    r_on = u_monitor.first_row_after(7, r_off + 60);
    $display("[tb] link 7 shown again from row %0d, %0d crossings after the enable", r_on,
             r_on - start);
    check(r_on > 0, "link 7 readmitted after the enable");
    accept_ppm = 0;
    wait_until(r_on + 470);
    for (int i = 0; i < 14; i++) at(r_on + 490 + i, 1, CmdIdleCode);
    wait_x(100);
    drain();
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x at the end", v[15:0]));
    accept_ppm = 20000;
    wait_x(1000);
  endtask

  // the link spread straddles the end of the arrival counter's orbit
  task automatic test_orbit_wrap();
    int pe, s, max_auto, orbit, r;
    bring_up();
    orbit = sm_active(ActOrbit);
    r = int'(last_reference[11:0]);
    max_auto = 0;
    for (int n = 0; n < NumLinks; n++)
      if (last_status[n][9:8] == 2'd1 && int'(last_status[n][6:0]) > max_auto)
        max_auto = int'(last_status[n][6:0]);
    // the earliest arrival goes to 20 crossings before the end of the arrival counter's orbit
    pe = ((r - max_auto) % orbit + orbit) % orbit;
    s  = (pe + 20) % orbit;
    $display("[tb] moving every link %0d crossings earlier", s);
    sm_link_unknown(-1);
    for (int n = 0; n < NumLinks; n++) link_slip[n] = s;
    wait_x(100);
    realign_all();
    begin
      int lo, hi;
      lo = 4096;
      hi = -1;
      for (int n = 0; n < NumLinks; n++) begin
        if (int'(last_status[n][23:12]) < lo) lo = int'(last_status[n][23:12]);
        if (int'(last_status[n][23:12]) > hi) hi = int'(last_status[n][23:12]);
      end
      check(lo < 64 && hi > 3564 - 64, $sformatf(
            "arrivals %0d to %0d straddle the orbit end", lo, hi));
    end
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    accept_ppm = 25000;
    wait_x(5000);
  endtask

  // one link with its BC0 500 crossings off at alignment
  task automatic test_bc0_off();
    logic [31:0] v;
    link_offset[10] = link_offset[0] + 500;
    bring_up();
    rd(RegLinkOutOfRange, v);
    check(v[15:0] == 16'h0400, $sformatf("LINK_OUT_OF_RANGE %04x, expected link 10 only", v[15:0]));
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0400, $sformatf("LINK_MASKED %04x, expected link 10 only", v[15:0]));
    check(last_status[10][9:8] == 2'd2, "link 10 reported out of range");
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    accept_ppm = 25000;
    wait_x(2 * 3564 + 500);
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0400, $sformatf("LINK_MASKED %04x after two orbits", v[15:0]));
  endtask

  // a transmitter that repeats one stub is masked by the error-in-span rule
  task automatic test_frozen();
    logic [31:0] v;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    accept_ppm = 25000;
    link_freeze[4] = 1;
    wait_x(400);
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0010, $sformatf("LINK_MASKED %04x with link 4 frozen", v[15:0]));
    check(sm_link_state(4) == LsSearch, "the model masked link 4 by its error counts");
    wait_x(2000);
    link_freeze[4] = 0;
    wait_x(2 * 3564 + 500);
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x after the transmitter recovered", v[15:0]));
    rd_counter(CounterBaseAlign + AlignCountersPerLink * 4 + AlignCntOutOfSync, v);
    check(v[15:0] == 1, $sformatf("link 4 out-of-sync count %0d", v[15:0]));
  endtask

  // core reset alone in mid-traffic, I2C in the first cycles after it, stale rows, D = 500
  task automatic test_reset_core();
    logic [31:0] v;
    bit ok;
    bring_up();
    shadow_apply(500, -1, -1, -1);
    wait_x(520);
    tready_low_pct = 10;
    accept_ppm = 30000;
    wait_x(1500);
    for (int offset = -1; offset <= 3; offset++) begin
      accept_ppm = 0;
      wait_x(20);
      $display("[tb] core reset at crossing %0d", w_now);
      core_reset_assert();
      repeat (20) @(negedge clk_core);
      // accepts right after the release read rows written before the reset
      at(w_now + 20, 1, CmdIdleCode);
      at(w_now + 26, 1, CmdIdleCode);
      fork
        begin
          repeat (2) @(negedge clk_core);
          core_reset_release();
        end
      join_none
      $display("[tb] I2C start scheduled %0d cycles after the release, crossing %0d", offset,
               w_now);
      u_i2c.read1_start_at(longint'($time) + 3 * 12500 + 7250 + longint'(offset) * 12500, RegId, v,
                           ok);
      wait_x(2);
      $display(
          "[tb] I2C start %0d cycles after the reset pin rose: ack %0d, ID %08x (crossing %0d)",
          offset, ok, v, w_now);
      if (offset >= 0)
        check(ok && v == ChipId, $sformatf(
              "I2C read right after the core reset (start %0d cycles after release)", offset));
      drain();
      accept_ppm = 30000;
      wait_x(300);
    end
    accept_ppm = 0;
    check(sm_active(ActDepth) == 128, "depth back at its reset value");
    align_and_handover(w_release);
    check(smd_stat(StatStale) >= 8, $sformatf(
          "%0d stale fragments after the resets", smd_stat(StatStale)));
    wait_x(sm_active(ActDepth) + 16);
    accept_ppm = 20000;
    wait_x(1000);
  endtask

  // one rx reset alone in mid-traffic; a core reset with one rx clock stopped
  task automatic test_reset_rx();
    logic [31:0] v;
    bit ok;
    longint t_stop;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    tready_low_pct = 10;
    accept_ppm = 25000;
    wait_x(500);
    @(negedge rx_clk[5]);
    rx_rst_n[5] = 1'b0;
    sm_link_restart(5, $time + 40 * 12500);
    repeat (40) @(negedge rx_clk[5]);
    rx_rst_n[5] = 1'b1;
    u_i2c.read1_start_at(longint'($time) + 1000, RegLinkStatusBase + 5, v, ok);
    check(ok, "I2C read right after the rx reset");
    wait_x(2 * 3564 + 500);
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x after the rx reset", v[15:0]));

    // a core reset while link 12 has no clock
    accept_ppm = 0;
    drain();
    link_clk_stop[12] = 1;
    t_stop = $time;
    sm_link_restart(12, 64'h7FFF_FFFF_FFFF);
    $display("[tb] link 12 clock stopped in crossing %0d", w_now);
    wait_x(20);
    core_reset_assert();
    repeat (20) @(negedge clk_core);
    core_reset_release();
    align_and_handover(w_release, 1'b1);
    check(last_status[12][9:8] == 2'd0, "link 12 masked after an alignment timeout");
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h1000, $sformatf("LINK_MASKED %04x with link 12 stopped", v[15:0]));
    wait_x(sm_active(ActDepth) + 16);
    accept_ppm = 25000;
    wait_x(3000);
    // clock back, with the sender moved on by the time it was stopped
    link_slip[12] = int'((($time - t_stop) / 25000) % 3564);
    link_clk_stop[12] = 0;
    sm_link_restart(12, $time + 200_000);
    wait_x(2 * 3564 + 500);
    rd(RegLinkMasked, v);
    check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x after link 12 got its clock back", v[15:0]
          ));
  endtask

  // two strobe re-phasings: latency and window position restored
  task automatic test_rephase();
    logic [31:0] v;
    real mn0[NumLinks], mx0[NumLinks];
    longint cnt, probe;
    int a0, shift;
    quality_mode = 1;
    bring_up();
    wait_x(sm_active(ActDepth) + 16);
    sm_latency_reset();
    accept_ppm = 25000;
    wait_x(2000);
    for (int n = 0; n < NumLinks; n++) smd_latency(n, mn0[n], mx0[n], cnt);
    report_latency(1'b1);
    // aligned crossing of a later row as placed by the first alignment
    probe = w_now + 200000;
    a0 = sm_aligned_crossing(probe);
    for (int k = 1; k <= 2; k++) begin
      accept_ppm = 0;
      drain();
      sm_link_unknown(-1);
      sm_frame_relax(w_now, w_now + 40);
      strobe_shift = 1;
      wait_x(40);
      // the flywheel may have counted the stretched crossing differently; a crossing-counter reset
      // puts the design and the model on the same count again
      at(w_now + 4, 0, CmdBcrCode);
      wait_x(10);
      begin
        longint lo, hi;
        wait_aligned(w_now - 50, 3564 + 200, lo, hi);
        handover(w_now - 50, hi);
      end
      // every re-phase moves the strobe half a crossing later against the links, so rows that keep
      // their place in time move by k / 2 crossings in strobe counts, rounded either way
      shift = ((sm_aligned_crossing(probe) - a0) % sm_active(ActOrbit) + sm_active(ActOrbit)) %
          sm_active(ActOrbit);
      if (shift > sm_active(ActOrbit) / 2) shift -= sm_active(ActOrbit);
      check(2 * shift >= k - 1 && 2 * shift <= k + 1, $sformatf(
            "window position after re-phase %0d: probe row moved by %0d crossings", k, shift));
      rd_counter(CounterBaseMonitor + MonRephase, v);
      check(v[15:0] == 16'(k), $sformatf("re-phase count %0d, expected %0d", v[15:0], k));
      wait_x(sm_active(ActDepth) + 16);
      sm_latency_reset();
      accept_ppm = 25000;
      wait_x(2000);
      rephase_latency(k, mx0);
    end
  endtask

  `include "tb_top_pattern.svh"
  `include "tb_top_stretch.svh"
  `include "tb_top_latency.svh"
  `include "tb_top_phase_restart.svh"
  `include "tb_top_reg.svh"
  `include "tb_top_prbs.svh"
  `include "tb_top_spy.svh"
  `include "tb_top_seu.svh"
  `include "tb_top_link_disabled.svh"
  `include "tb_top_soak.svh"
  `include "tb_top_rx_overflow.svh"
  `include "tb_top_coord.svh"
  `include "tb_top_coord_access.svh"
  `include "tb_top_coord_stretch.svh"
  `include "tb_top_outputs.svh"
  `include "tb_top_share_common.svh"
  `include "tb_top_share_stall.svh"
  `include "tb_top_share_restarts.svh"
  `include "tb_top_share_reset.svh"
  `include "tb_top_share_enable.svh"
  `include "tb_top_align_marker.svh"
  `include "tb_top_lost_marker.svh"
  `include "tb_top_error_realign.svh"
  `include "tb_top_slip_readmit.svh"

  // the design is reset from the first core edge with the reset pin low, and undefined before it
  initial begin
    $assertoff;
    @(posedge clk_core);
    #1;
    if (!$test$plusargs("no_assert")) $asserton;
  end

  initial begin
    int unsigned seed;
    int unsigned rng;
    int model_verbose;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    // for investigating a design whose checkers already fail; the make targets never pass it
    if ($test$plusargs("learn_reference")) begin
      $display(
          "[tb] reference crossing taken from the first frame after each hand-over (+learn_reference)");
      sm_set_learn_reference(1);
    end
    if ($test$plusargs("no_assert")) begin
      $display("[tb] assertions switched off by +no_assert");
      $assertoff;
    end
    // traces of the model's own decisions, such as each realign-all's crossings
    if ($value$plusargs("model_verbose=%d", model_verbose)) sm_set_verbose(model_verbose);
    rng = seed * 32'h2545_F491 + 32'h9E37_79B9;
    i2c_addr = 3'd5;
    i2c_device = {4'b0101, i2c_addr};
    rst_core_n = 1'b0;
    rx_rst_n = '0;
    for (int n = 0; n < NumLinks; n++) begin
      link_orbit[n] = 3564;
      link_offset[n] = int'(xorshift(rng) % 40);
      link_valid_pct[n] = 50;
    end
    sm_init();
    $display("[tb] test %s, seed %0d", test, seed);
    test_started = 1'b1;
    #1;
    check(test_claimed != 0, $sformatf("unknown test %s", test));
    if (test_claimed == 0) finish_test();
  end

  // The tests are dispatched from one process per group. Verilator inlines every task a process
  // calls into one function, and a single process for all tests made a function that took the C++
  // compiler most of the testbench build.
  initial begin : run_core
    wait (test_started);
    test_claimed[0] = 1'b1;
    case (test)
      "smoke": test_smoke();
      "throughput": test_throughput();
      "latency": test_latency();
      "latency_coord": test_latency(1'b1);
      "word_errors": test_word_errors();
      "consecutive": test_consecutive();
      "lock_loss": test_lock_loss();
      "backpressure": test_backpressure();
      "overload": test_overload();
      "truncation": test_truncation();
      default: test_claimed[0] = 1'b0;
    endcase
    if (test_claimed[0]) finish_test();
  end

  initial begin : run_readout
    wait (test_started);
    test_claimed[1] = 1'b1;
    case (test)
      "shadow": test_shadow();
      "trunc_change": test_trunc_change();
      "lost_window": test_lost_window();
      "ring_error": test_ring_error();
      "mask_readmit": test_mask_readmit();
      "orbit_wrap": test_orbit_wrap();
      "bc0_off": test_bc0_off();
      "frozen": test_frozen();
      "reset_core": test_reset_core();
      "reset_rx": test_reset_rx();
      default: test_claimed[1] = 1'b0;
    endcase
    if (test_claimed[1]) finish_test();
  end

  initial begin : run_alignment
    wait (test_started);
    test_claimed[2] = 1'b1;
    case (test)
      "rephase": test_rephase();
      "rephase_write": test_rephase_write();
      "near_edge": test_near_edge();
      "relock_latest": test_relock_latest();
      "phase_restart": test_phase_restart();
      "late_slip": test_late_slip();
      "guard": test_guard();
      "reg_midrun": test_reg_midrun();
      "reg_realign": test_reg_realign();
      "shadow_stretch": test_shadow_stretch();
      "orbit_end": test_orbit_end();
      "order_slip": test_order_slip();
      "align_marker": test_align_marker();
      "lost_marker": test_lost_marker();
      "error_realign": test_error_realign();
      "slip_readmit": test_slip_readmit();
      default: test_claimed[2] = 1'b0;
    endcase
    if (test_claimed[2]) finish_test();
  end

  initial begin : run_links
    wait (test_started);
    test_claimed[3] = 1'b1;
    case (test)
      "pattern": test_pattern();
      "prbs": test_prbs();
      "spy": test_spy();
      "link_disabled": test_link_disabled();
      "soak": test_soak();
      "rx_overflow": test_rx_overflow();
      default: test_claimed[3] = 1'b0;
    endcase
    if (test_claimed[3]) finish_test();
  end

  initial begin : run_seu
    wait (test_started);
    test_claimed[4] = 1'b1;
    case (test)
      "seu": test_seu();
      "seu_double_copy": test_seu_double_copy();
      default: test_claimed[4] = 1'b0;
    endcase
    if (test_claimed[4]) finish_test();
  end

  initial begin : run_coord
    wait (test_started);
    test_claimed[5] = 1'b1;
    case (test)
      "coord": test_coord();
      "coord_access": test_coord_access();
      "coord_stretch": test_coord_stretch();
      default: test_claimed[5] = 1'b0;
    endcase
    if (test_claimed[5]) finish_test();
  end

  initial begin : run_share
    wait (test_started);
    test_claimed[6] = 1'b1;
    case (test)
      "share": test_share(1'b1);
      "share_single": test_share(1'b0);
      "throughput_both": test_throughput_both();
      "share_stall": test_share_stall();
      "share_restarts": test_share_restarts();
      "share_reset": test_share_reset();
      "share_enable": test_share_enable();
      default: test_claimed[6] = 1'b0;
    endcase
    if (test_claimed[6]) finish_test();
  end

endmodule
