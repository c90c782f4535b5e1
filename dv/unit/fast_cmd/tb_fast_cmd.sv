module tb_fast_cmd;
  import sey_pkg::*;

  localparam int WatchdogCycles = 200_000;
  localparam int NumCodes = 16;
  localparam int RephaseRun = 4;

  logic             clk;
  logic             rst_n;
  logic [FcmdW-1:0] fcmd;
  logic             strobe;
  logic             quiet;

  logic             single_error;
  logic             double_error;
  logic             unused_code;
  logic             strobe_missing;
  logic             strobe_misplaced;
  logic             bc0_mismatch;
  logic             seu;

  sey_cfg_if cfg ();
  sey_timing_if timing ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign timing.quiet = quiet;

  sey_fast_cmd u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .fcmd_i            (fcmd),
      .fcmd_strobe_i     (strobe),
      .cfg               (cfg),
      .timing            (timing),
      .single_error_o    (single_error),
      .double_error_o    (double_error),
      .unused_code_o     (unused_code),
      .strobe_missing_o  (strobe_missing),
      .strobe_misplaced_o(strobe_misplaced),
      .bc0_mismatch_o    (bc0_mismatch),
      .seu_o             (seu)
  );

  // reference model of the specification, one step per core cycle

  typedef struct {
    bit phase;
    bit xing;
    int bx;
    int evt;
    int restarts;
    bit l1a;
    bit bc0;
    bit bcr;
    bit ecr;
    bit resync;
    bit test_pulse;
    bit rephase;
    bit apply_shadow;
    bit single_error;
    bit double_error;
    bit unused_code;
    bit missing;
    bit misplaced;
    bit bc0_mismatch;
  } expect_t;

  // flywheel
  bit m_locked;
  bit m_waiting;
  int m_position;
  bit m_strobe_in_phase0;
  int m_misplaced_run;

  // command of the crossing in progress
  bit m_command;
  bit m_l1a;
  int m_code;

  // counters and shadow
  int m_bx;
  int m_evt;
  int m_restarts;
  bit m_armed;
  bit m_late;

  // registered monitor pulses
  bit m_single_q;
  bit m_double_q;
  bit m_unused_q;
  bit m_missing_q;
  bit m_misplaced_q;

  function automatic int orbit_active();
    return (cfg.orbit < 128) ? 128 : int'(cfg.orbit);
  endfunction

  // nearest codeword by distance, independent of the syndrome decoder
  function automatic void decode_model(input logic [7:0] received, output bit ok, output bit single,
                                       output bit l1a, output int code);
    int best_distance;
    int best_value;
    best_distance = 99;
    best_value = 0;
    for (int value = 0; value < NumCodes; value++) begin
      int distance;
      distance = $countones(received ^ fcmd_encode(value[3], value[2:0]));
      if (distance < best_distance) begin
        best_distance = distance;
        best_value = value;
      end
    end
    ok = best_distance <= 1;
    single = best_distance == 1;
    l1a = best_value[3];
    code = best_value & 7;
  endfunction

  function automatic bit model_stretch(bit strobe_now);
    return m_locked && !m_waiting && m_position == 1 && strobe_now && !m_strobe_in_phase0 &&
        m_misplaced_run == RephaseRun - 1;
  endfunction

  function automatic expect_t model_outputs(bit strobe_now, bit quiet_now);
    expect_t e;
    bit pulse;
    e = '{default: 0};
    e.xing = m_locked && !m_waiting && m_position == 0;
    e.phase = !e.xing && !model_stretch(strobe_now);
    pulse = m_locked && !m_waiting && m_position == 1 && m_command;
    e.l1a = pulse && m_l1a;
    e.bc0 = pulse && m_code == 1;
    e.bcr = pulse && m_code == 2;
    e.ecr = pulse && m_code == 3;
    e.resync = pulse && m_code == 4;
    e.test_pulse = pulse && m_code == 5;
    e.bx = m_bx;
    e.evt = m_evt;
    e.restarts = m_restarts;
    e.rephase = m_locked && !m_waiting && m_position == 2;
    if (m_locked && !m_waiting && m_position == 1) begin
      e.apply_shadow = (m_armed || e.resync) && quiet_now && !model_stretch(strobe_now);
    end
    if (e.rephase) begin
      e.apply_shadow = m_late;
    end
    e.single_error = m_single_q;
    e.double_error = m_double_q;
    e.unused_code = m_unused_q;
    e.missing = m_missing_q;
    e.misplaced = m_misplaced_q;
    e.bc0_mismatch = e.bc0 && m_bx != 0;
    return e;
  endfunction

  function automatic void model_reset();
    m_locked = 0;
    m_waiting = 0;
    m_position = 0;
    m_strobe_in_phase0 = 0;
    m_misplaced_run = 0;
    m_command = 0;
    m_l1a = 0;
    m_code = 0;
    m_bx = 0;
    m_evt = 0;
    m_restarts = 0;
    m_armed = 0;
    m_late = 0;
    m_single_q = 0;
    m_double_q = 0;
    m_unused_q = 0;
    m_missing_q = 0;
    m_misplaced_q = 0;
  endfunction

  function automatic int next_bx(int bx);
    return (bx + 1 >= orbit_active()) ? 0 : bx + 1;
  endfunction

  function automatic void model_step(bit strobe_now, logic [7:0] byte_now, bit quiet_now);
    expect_t e;
    bit ok;
    bit single;
    bit l1a;
    int code;
    e = model_outputs(strobe_now, quiet_now);
    m_single_q = 0;
    m_double_q = 0;
    m_unused_q = 0;
    m_missing_q = 0;
    m_misplaced_q = 0;

    if (!m_locked) begin
      if (strobe_now) begin
        m_locked  = 1;
        m_waiting = 1;
      end
      return;
    end

    if (m_waiting) begin
      m_misplaced_q = strobe_now;
      m_waiting = 0;
      m_position = 0;
      return;
    end

    case (m_position)
      0: begin
        m_command = 0;
        m_strobe_in_phase0 = strobe_now;
        if (strobe_now) begin
          decode_model(byte_now, ok, single, l1a, code);
          m_single_q = single;
          m_double_q = !ok;
          if (ok) begin
            m_command = 1;
            m_l1a = l1a;
            m_code = code;
            m_unused_q = code >= 6;
            if (code == 2) m_bx = 0;
            if (code == 3 || code == 4) begin
              m_evt = 0;
              m_restarts = (m_restarts + 1) % (1 << RestartsW);
            end
          end
        end else begin
          m_missing_q = 1;
        end
        m_position = 1;
      end
      1: begin
        m_misplaced_q = strobe_now;
        if (e.l1a) m_evt = (m_evt + 1) % (1 << EvtW);
        if (e.apply_shadow) begin
          m_armed = 0;
        end else if (e.resync) begin
          m_armed = 1;
        end
        if ((m_armed || e.resync) && quiet_now && model_stretch(strobe_now)) begin
          m_armed = 0;
          m_late  = 1;
        end
        if (model_stretch(strobe_now)) begin
          m_misplaced_run = 0;
          m_position = 2;
        end else begin
          m_misplaced_run = (strobe_now && !m_strobe_in_phase0) ? m_misplaced_run + 1 : 0;
          m_position = 0;
          m_bx = next_bx(m_bx);
        end
      end
      default: begin
        m_misplaced_q = strobe_now;
        m_late = 0;
        m_position = 0;
        m_bx = next_bx(m_bx);
      end
    endcase
  endfunction

  // comparison, every cycle

  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint cycle;

  // event log of the design under test
  int count_single;
  int count_double;
  int count_unused;
  int count_missing;
  int count_misplaced;
  int count_rephase;
  int count_bc0_mismatch;
  int count_apply;
  int count_seu;
  int max_bx;
  longint last_xing;
  int xing_gaps[$];
  longint apply_cycles[$];
  longint xing_cycles[$];
  int l1a_evt[$];
  int l1a_restarts[$];
  int l1a_bx[$];
  longint strobe_cycles[$];
  longint resync_cycles[$];
  longint rephase_cycles[$];
  longint quiet_phase1_cycles[$];
  bit previous_xing;

  function automatic void clear_log();
    count_single = 0;
    count_double = 0;
    count_unused = 0;
    count_missing = 0;
    count_misplaced = 0;
    count_rephase = 0;
    count_bc0_mismatch = 0;
    count_apply = 0;
    count_seu = 0;
    max_bx = 0;
    xing_gaps.delete();
    apply_cycles.delete();
    xing_cycles.delete();
    l1a_evt.delete();
    l1a_restarts.delete();
    l1a_bx.delete();
    strobe_cycles.delete();
    resync_cycles.delete();
    rephase_cycles.delete();
    quiet_phase1_cycles.delete();
  endfunction

  // cleared while the design recovers from a state the model has no counterpart for
  bit model_valid = 1'b1;

  task automatic mismatch(string what, longint got, longint want);
    if (!model_valid) return;
    errors++;
    if (errors <= 20) begin
      $display("  cycle %0d: %s is %0d, model %0d", cycle, what, got, want);
    end
  endtask

  // outputs settle after the inputs change at the rising edge
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      expect_t e;
      e = model_outputs(strobe, quiet);
      if (timing.phase !== e.phase) mismatch("phase", timing.phase, e.phase);
      if (timing.xing !== e.xing) mismatch("xing", timing.xing, e.xing);
      if (timing.bx !== BxW'(e.bx)) mismatch("bx", timing.bx, e.bx);
      if (timing.evt !== EvtW'(e.evt)) mismatch("evt", timing.evt, e.evt);
      if (timing.restarts !== RestartsW'(e.restarts)) begin
        mismatch("restarts", timing.restarts, e.restarts);
      end
      if (timing.l1a !== e.l1a) mismatch("l1a", timing.l1a, e.l1a);
      if (timing.bc0 !== e.bc0) mismatch("bc0", timing.bc0, e.bc0);
      if (timing.bcr !== e.bcr) mismatch("bcr", timing.bcr, e.bcr);
      if (timing.ecr !== e.ecr) mismatch("ecr", timing.ecr, e.ecr);
      if (timing.resync !== e.resync) mismatch("resync", timing.resync, e.resync);
      if (timing.test_pulse !== e.test_pulse)
        mismatch("test_pulse", timing.test_pulse, e.test_pulse);
      if (timing.rephase !== e.rephase) mismatch("rephase", timing.rephase, e.rephase);
      if (timing.apply_shadow !== e.apply_shadow) begin
        mismatch("apply_shadow", timing.apply_shadow, e.apply_shadow);
      end
      if (single_error !== e.single_error) mismatch("single_error", single_error, e.single_error);
      if (double_error !== e.double_error) mismatch("double_error", double_error, e.double_error);
      if (unused_code !== e.unused_code) mismatch("unused_code", unused_code, e.unused_code);
      if (strobe_missing !== e.missing) mismatch("strobe_missing", strobe_missing, e.missing);
      if (strobe_misplaced !== e.misplaced) begin
        mismatch("strobe_misplaced", strobe_misplaced, e.misplaced);
      end
      if (bc0_mismatch !== e.bc0_mismatch) mismatch("bc0_mismatch", bc0_mismatch, e.bc0_mismatch);

      // log what the design did
      count_single += int'(single_error);
      count_double += int'(double_error);
      count_unused += int'(unused_code);
      count_missing += int'(strobe_missing);
      count_misplaced += int'(strobe_misplaced);
      count_rephase += int'(timing.rephase);
      count_bc0_mismatch += int'(bc0_mismatch);
      count_apply += int'(timing.apply_shadow);
      count_seu += int'(seu);
      if (int'(timing.bx) > max_bx) max_bx = int'(timing.bx);
      if (timing.apply_shadow) apply_cycles.push_back(cycle);
      if (timing.xing) begin
        if (xing_cycles.size() > 0) xing_gaps.push_back(int'(cycle - last_xing));
        xing_cycles.push_back(cycle);
        last_xing = cycle;
      end
      if (timing.l1a) begin
        l1a_evt.push_back(int'(timing.evt));
        l1a_restarts.push_back(int'(timing.restarts));
        l1a_bx.push_back(int'(timing.bx));
      end
      if (strobe) strobe_cycles.push_back(cycle);
      if (timing.resync) resync_cycles.push_back(cycle);
      if (timing.rephase) rephase_cycles.push_back(cycle);
      if (previous_xing && quiet) quiet_phase1_cycles.push_back(cycle);
    end
    previous_xing = timing.xing;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      model_reset();
    end else begin
      model_step(strobe, fcmd, quiet);
    end
    if (cycle > WatchdogCycles) begin
      $display("watchdog: %0d cycles", cycle);
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

  // stimulus

  task automatic step(bit strobe_value, logic [7:0] byte_value);
    strobe <= strobe_value;
    fcmd   <= byte_value;
    @(posedge clk);
  endtask

  // one crossing with the strobe in phase 0
  task automatic crossing(logic [7:0] byte_value);
    step(1'b1, byte_value);
    step(1'b0, 8'h00);
  endtask

  task automatic command(bit l1a, logic [CmdCodeW-1:0] code);
    crossing(fcmd_encode(l1a, code));
  endtask

  task automatic idle(int crossings);
    repeat (crossings) command(1'b0, CmdIdle);
  endtask

  task automatic finish_case(string what);
    idle(2);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", what, errors);
    end
    errors = 0;
    clear_log();
  endtask

  task automatic require(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("  %s", what);
    end
  endtask

  // cases

  task automatic case_acquire();
    rst_n  <= 1'b0;
    strobe <= 1'b0;
    fcmd   <= 8'h00;
    quiet  <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) step(1'b0, 8'h00);
    require(xing_cycles.size() == 0, "crossing before the first strobe");
    command(1'b1, CmdBcr);
    command(1'b1, CmdIdle);
    idle(1);
    require(
        xing_cycles.size() > 0 && strobe_cycles.size() > 0 &&
            xing_cycles[0] == strobe_cycles[0] + 2,
        "first crossing not two cycles after the first strobe");
    require(l1a_evt.size() == 1 && l1a_evt[0] == 0 && l1a_bx[0] == 0,
            "acquiring strobe executed or first accept wrong");
    finish_case("acquisition on the first strobe");
  endtask

  task automatic case_clean_codes();
    for (int value = 0; value < NumCodes; value++) begin
      command(value[3], value[2:0]);
      idle(1);
    end
    require(count_single == 0 && count_double == 0, "error counted on a clean code");
    require(count_unused == 4, "unused codes not counted four times");
    require(l1a_evt.size() == 8, "accepts of the clean codes");
    finish_case("all 16 codes clean");
  endtask

  task automatic case_single_errors();
    for (int value = 0; value < NumCodes; value++) begin
      for (int position = 0; position < FcmdW; position++) begin
        logic [7:0] code_byte;
        code_byte = fcmd_encode(value[3], value[2:0]);
        code_byte[position] = ~code_byte[position];
        crossing(code_byte);
      end
    end
    require(count_single == NumCodes * FcmdW, "single errors not counted 128 times");
    require(count_double == 0, "single error taken as double");
    require(l1a_evt.size() == NumCodes * FcmdW / 2, "corrected accepts");
    finish_case("every single-bit error on every code corrected");
  endtask

  task automatic case_double_errors();
    int cases;
    cases = 0;
    for (int value = 0; value < NumCodes; value++) begin
      for (int first = 0; first < FcmdW; first++) begin
        for (int second = first + 1; second < FcmdW; second++) begin
          logic [7:0] code_byte;
          code_byte = fcmd_encode(value[3], value[2:0]);
          code_byte[first] = ~code_byte[first];
          code_byte[second] = ~code_byte[second];
          crossing(code_byte);
          cases++;
        end
      end
    end
    require(count_double == cases && cases == NumCodes * 28, "double errors not counted 448 times");
    require(count_single == 0, "double error corrected");
    require(l1a_evt.size() == 0, "accept from a double error");
    finish_case("every double-bit error dropped and counted");
  endtask

  task automatic case_unused_codes();
    command(1'b1, CmdEcr);
    command(1'b1, CmdUnused6);
    command(1'b0, CmdUnused6);
    command(1'b1, CmdUnused7);
    command(1'b0, CmdUnused7);
    require(count_unused == 4, "unused codes not counted");
    require(l1a_evt.size() == 3 && l1a_evt[1] == 1 && l1a_evt[2] == 2,
            "l1a of an unused code not executed");
    finish_case("unused codes 6 and 7 with and without l1a");
  endtask

  task automatic case_counter_resets();
    command(1'b1, CmdIdle);
    command(1'b1, CmdIdle);
    command(1'b1, CmdEcr);
    command(1'b1, CmdIdle);
    command(1'b1, CmdResync);
    command(1'b1, CmdIdle);
    command(1'b0, CmdEcr);
    command(1'b1, CmdIdle);
    idle(5);
    command(1'b1, CmdBcr);
    command(1'b1, CmdIdle);
    require(l1a_evt.size() == 9, "accept count");
    if (l1a_evt.size() == 9) begin
      require(l1a_evt[2] == 0 && l1a_evt[3] == 1, "ECR with L1A does not give event 0");
      require(l1a_evt[4] == 0 && l1a_evt[5] == 1, "Resync with L1A does not give event 0");
      require(l1a_evt[6] == 0 && l1a_evt[7] == 1, "ECR alone does not reset the count");
      require(l1a_bx[7] == 0 && l1a_bx[8] == 1, "BCR with L1A does not give crossing 0");
      require(l1a_restarts[1] == l1a_restarts[0] && l1a_restarts[2] == (l1a_restarts[1] + 1) % 4 &&
              l1a_restarts[3] == l1a_restarts[2] && l1a_restarts[4] == (l1a_restarts[3] + 1) % 4 &&
              l1a_restarts[6] == (l1a_restarts[5] + 1) % 4 && l1a_restarts[8] == l1a_restarts[6],
              "restart count does not step with the accept of an ECR or Resync crossing");
    end
    finish_case("ECR, Resync and BCR with L1A in the same crossing");
  endtask

  task automatic case_missing();
    command(1'b0, CmdBcr);
    repeat (3) begin
      step(1'b0, 8'h00);
      step(1'b0, 8'h00);
    end
    command(1'b1, CmdIdle);
    step(1'b0, 8'h00);
    step(1'b0, 8'h00);
    command(1'b1, CmdIdle);
    require(count_missing == 4, "missing strobes not counted four times");
    require(count_misplaced == 0 && count_rephase == 0, "missing strobe moved the phase");
    require(l1a_bx.size() == 2 && l1a_bx[0] == 4 && l1a_bx[1] == 6,
            "flywheel did not keep counting crossings");
    foreach (xing_gaps[index]) require(xing_gaps[index] == 2, "crossing length changed");
    finish_case("missing strobes");
  endtask

  // strobes one cycle late for a number of crossings, then back in phase
  task automatic case_misplaced(int crossings, bit also_phase0);
    for (int index = 0; index < crossings; index++) begin
      step(also_phase0, 8'h00);
      step(1'b1, fcmd_encode(1'b1, CmdIdle));
    end
    idle(4);
    require(count_misplaced == crossings, "misplaced strobes not counted");
    require(count_missing == (also_phase0 ? 0 : crossings),
            "missing strobes of the late crossings");
    require(count_rephase == 0, "re-phase before four crossings");
    require(l1a_evt.size() == 0, "byte of a misplaced strobe executed");
    foreach (xing_gaps[index]) require(xing_gaps[index] == 2, "crossing length changed");
    finish_case($sformatf("%0d misplaced strobes%s", crossings, also_phase0 ? " beside phase 0" : ""
                ));
  endtask

  task automatic case_rephase();
    int threes;
    // the strobe source slips by one cycle
    step(1'b0, 8'h00);
    for (int index = 0; index < 10; index++) begin
      step(1'b1, (index < RephaseRun) ? fcmd_encode(1'b1, CmdIdle) : fcmd_encode(1'b0, CmdIdle));
      step(1'b0, 8'h00);
    end
    command(1'b1, CmdIdle);
    threes = 0;
    foreach (xing_gaps[index]) begin
      require(xing_gaps[index] == 2 || xing_gaps[index] == 3,
              "crossing neither two nor three cycles");
      if (xing_gaps[index] == 3) threes++;
    end
    require(threes == 1, "not exactly one stretched crossing");
    require(count_rephase == 1, "not one re-phase");
    require(count_misplaced == RephaseRun, "misplaced count before the re-phase");
    require(count_missing == RephaseRun, "missing count before the re-phase");
    require(l1a_evt.size() == 1, "commands after the re-phase not sampled");
    finish_case("re-phase after four misplaced strobes, crossing stretched to three cycles");
  endtask

  task automatic case_orbit(int orbit, int orbits);
    int effective;
    effective = (orbit < 128) ? 128 : orbit;
    cfg.orbit <= BxW'(orbit);
    command(1'b0, CmdBcr);
    idle(effective - 1);
    for (int turn = 0; turn < orbits; turn++) begin
      command(1'b0, CmdBc0);
      idle(effective - 3);
      // one crossing early: a mismatch
      command(1'b0, CmdBc0);
      command(1'b1, CmdIdle);
    end
    command(1'b0, CmdBc0);
    require(count_bc0_mismatch == orbits, "BC0 mismatch count");
    require(max_bx == effective - 1, $sformatf("largest crossing %0d, orbit %0d", max_bx, effective
            ));
    foreach (l1a_bx[index])
      require(l1a_bx[index] == effective - 1, "crossing counter of the last crossing");
    finish_case($sformatf("BC0 against orbit length %0d", orbit));
  endtask

  // the first phase-1 cycle with quiet high from the given cycle on
  function automatic longint first_quiet(longint from);
    foreach (quiet_phase1_cycles[index]) begin
      if (quiet_phase1_cycles[index] >= from) return quiet_phase1_cycles[index];
    end
    return -1;
  endfunction

  task automatic case_shadow();
    // an earlier Resync is still armed: let it apply
    quiet <= 1'b1;
    idle(2);
    clear_log();

    // quiet in the Resync's crossing
    idle(3);
    require(count_apply == 0, "apply without a Resync");
    command(1'b0, CmdResync);
    idle(3);
    require(resync_cycles.size() == 1 && count_apply == 1 && apply_cycles[0] == resync_cycles[0],
            "apply not in the phase-1 cycle of the Resync's crossing");
    finish_case("shadow apply in the Resync's crossing");

    // quiet only five crossings later
    quiet <= 1'b0;
    command(1'b1, CmdResync);
    idle(4);
    quiet <= 1'b1;
    idle(3);
    quiet <= 1'b0;
    require(resync_cycles.size() == 1 && count_apply == 1 && apply_cycles[0] == first_quiet(
            resync_cycles[0]) && apply_cycles[0] == resync_cycles[0] + 10,
            "apply not in the first quiet crossing");
    finish_case("shadow apply in the first quiet crossing after a Resync");

    // a second Resync while armed applies once
    command(1'b0, CmdResync);
    idle(2);
    command(1'b0, CmdResync);
    idle(2);
    quiet <= 1'b1;
    idle(2);
    quiet <= 1'b0;
    require(count_apply == 1, "two Resyncs gave more than one apply");
    finish_case("second Resync while armed");

    // armed, and the quiet crossing is the one that gets stretched
    command(1'b0, CmdResync);
    for (int index = 0; index < RephaseRun; index++) begin
      if (index == RephaseRun - 1) quiet <= 1'b1;
      step(1'b0, 8'h00);
      step(1'b1, 8'h00);
    end
    quiet <= 1'b0;
    step(1'b0, 8'h00);
    idle(3);
    require(count_rephase == 1 && count_apply == 1 && apply_cycles[0] == rephase_cycles[0],
            "apply not in the third cycle of the stretched crossing");
    finish_case("shadow apply in a stretched crossing");
  endtask

  task automatic case_reset_mid_traffic();
    command(1'b1, CmdIdle);
    command(1'b1, CmdIdle);
    rst_n <= 1'b0;
    for (int index = 0; index < 6; index++) begin
      step(1'b1, fcmd_encode(1'b1, CmdBc0));
      step(1'b0, 8'h00);
    end
    rst_n <= 1'b1;
    command(1'b1, CmdIdle);
    command(1'b1, CmdIdle);
    command(1'b1, CmdIdle);
    require(l1a_evt.size() == 4, "accepts around the reset");
    if (l1a_evt.size() == 4) begin
      require(l1a_evt[2] == 0 && l1a_evt[3] == 1, "event counter not 0 after reset");
      require(l1a_restarts[2] == 0, "restart count not 0 after reset");
      require(l1a_bx[2] == 0, "crossing counter not 0 after reset");
    end
    finish_case("core reset in mid-traffic, commands ignored in reset");
  endtask

  // one copy is forced to a wrong value for part of a cycle, as an upset would
  logic [5:0] upset_state;
  logic [EvtW-1:0] upset_evt;
  logic [BxW-1:0] upset_bx;

  task automatic upset_copy(int which);
    upset_state = ~u_dut.u_flywheel.u_state.copy_q[1];
    upset_evt = ~u_dut.u_evt.copy_q[0];
    upset_bx = ~u_dut.u_bx.copy_q[2];
    case (which)
      0: force u_dut.u_flywheel.u_state.copy_q[1] = upset_state;
      1: force u_dut.u_evt.copy_q[0] = upset_evt;
      2: force u_dut.u_bx.copy_q[2] = upset_bx;
      3: force u_dut.u_command.copy_q[0] = '1;
      default: force u_dut.u_shadow.copy_q[1] = '1;
    endcase
    #1;
    case (which)
      0: release u_dut.u_flywheel.u_state.copy_q[1];
      1: release u_dut.u_evt.copy_q[0];
      2: release u_dut.u_bx.copy_q[2];
      3: release u_dut.u_command.copy_q[0];
      default: release u_dut.u_shadow.copy_q[1];
    endcase
  endtask

  task automatic case_upsets();
    for (int which = 0; which < 5; which++) begin
      command(1'b1, CmdIdle);
      fork
        begin
          #1;
          upset_copy(which);
        end
      join_none
      command(1'b1, CmdIdle);
    end
    idle(2);
    require(count_seu == 5, $sformatf("%0d voter mismatches for 5 upsets", count_seu));
    require(l1a_evt.size() == 10, "upset changed the accepts");
    finish_case("single-copy upsets corrected and reported");
  endtask

  function automatic bit strobe_at(longint at);
    foreach (strobe_cycles[index]) begin
      if (strobe_cycles[index] == at) return 1'b1;
    end
    return 1'b0;
  endfunction

  // two copies upset alike to a state code outside the state set; the flywheel
  // must find the strobes again, and a core reset brings the model back in step
  task automatic case_illegal_state();
    int accepts;
    int relocked;
    for (int value = 5; value < 8; value++) begin
      command(1'b1, CmdIdle);
      model_valid = 1'b0;
      upset_state = {3'(value), 3'b000};
      step(1'b1, fcmd_encode(1'b0, CmdIdle));

      // in phase 1, so the crossing counter has no boundary to move at
      fork
        begin
          #1;
          force u_dut.u_flywheel.u_state.copy_q[0] = upset_state;
          force u_dut.u_flywheel.u_state.copy_q[2] = upset_state;
          #1;
          release u_dut.u_flywheel.u_state.copy_q[0];
          release u_dut.u_flywheel.u_state.copy_q[2];
        end
      join_none
      step(1'b0, 8'h00);
      idle(4);
      accepts  = l1a_evt.size();
      relocked = xing_cycles.size();
      command(1'b1, CmdIdle);
      command(1'b1, CmdIdle);
      idle(1);
      require(count_seu >= 1, $sformatf("state %0d: upset not reported", value));
      require(l1a_evt.size() == accepts + 2, $sformatf(
              "state %0d: accepts after the flywheel found the strobes again", value));
      require(xing_cycles.size() == relocked + 3, $sformatf(
              "state %0d: crossings after the flywheel found the strobes again", value));
      for (int index = relocked; index < xing_cycles.size(); index++) begin
        require(strobe_at(xing_cycles[index]), $sformatf(
                "state %0d: phase 0 at cycle %0d without a strobe", value, xing_cycles[index]));
      end

      rst_n <= 1'b0;
      repeat (3) step(1'b0, 8'h00);
      rst_n <= 1'b1;
      model_valid = 1'b1;
      step(1'b0, 8'h00);
      command(1'b0, CmdIdle);
      finish_case($sformatf("flywheel state %0d after a double upset", value));
    end
  endtask

  task automatic case_random(int crossings);
    // random commands with byte errors, the model decides every cycle
    for (int index = 0; index < crossings; index++) begin
      logic [7:0] code_byte;
      int roll;
      code_byte = fcmd_encode($urandom_range(0, 1), CmdCodeW'($urandom_range(0, 7)));
      roll = $urandom_range(0, 99);
      if (roll < 10) code_byte ^= 8'(1 << $urandom_range(0, 7));
      if (roll < 3) code_byte ^= 8'(1 << $urandom_range(0, 7));
      quiet <= ($urandom_range(0, 3) == 0);
      if (roll >= 98) begin
        step(1'b0, 8'h00);
        step(1'b0, 8'h00);
      end else if (roll >= 96) begin
        step(1'b0, 8'h00);
        step(1'b1, code_byte);
      end else begin
        crossing(code_byte);
      end
    end
    quiet <= 1'b0;
    finish_case($sformatf("%0d random crossings against the model", crossings));
  endtask

  initial begin
    rst_n = 1'b0;
    strobe = 1'b0;
    fcmd = '0;
    quiet = 1'b0;
    cfg.link_enable = '1;
    cfg.pattern_enable = '0;
    cfg.depth = LatencyAddrW'(DepthDefault);
    cfg.window = WindowW'(3);
    cfg.orbit = BxW'(OrbitDefault);
    cfg.global_offset = '0;
    cfg.err_consecutive = 8'd8;
    cfg.err_in_span = 8'd16;
    cfg.order_slip = 4'd4;
    cfg.trunc_limit = 8'd128;
    cfg.throttle_high = 7'h30;
    cfg.throttle_low = 7'h20;
    cfg.pattern_last = '0;
    cfg.pattern_loop = 1'b0;
    cfg.pattern_on_test_pulse = 1'b0;
    cfg.align_timeout = 16'h4000;
    cfg.realign = 1'b0;
    cfg.pattern_start = 1'b0;
    cfg.pattern_stop = 1'b0;
    cfg.clear_counters = 1'b0;
    cycle = 0;
    model_reset();
    clear_log();

    case_acquire();
    case_clean_codes();
    case_single_errors();
    case_double_errors();
    case_unused_codes();
    case_counter_resets();
    case_missing();
    case_misplaced(1, 1'b0);
    case_misplaced(3, 1'b0);
    case_misplaced(6, 1'b1);
    case_rephase();
    case_rephase();
    case_orbit(3564, 2);
    case_orbit(128, 3);
    case_orbit(4095, 2);
    case_orbit(50, 2);
    cfg.orbit <= BxW'(OrbitDefault);
    case_shadow();
    case_reset_mid_traffic();
    case_upsets();
    case_illegal_state();
    case_random(4000);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fast command test failed");
    $finish;
  end

endmodule
