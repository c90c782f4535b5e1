module tb_link_rx;
  import sey_pkg::*;

  localparam int Period = 12500;
  localparam int Half = Period / 2;
  // from the sampling rx edge to the core edge at which the aligner takes the word
  // per-edge jitter of the receive clock, plus or minus
  localparam int JitterMax = 20;
  // from the nominal time of the sampling rx edge; a sample taken early by the jitter
  // can set the read point, so the bounds widen by the jitter
  localparam longint LatencyMin = 4 * Period - longint'(JitterMax);
  localparam longint LatencyMax = 6 * Period + longint'(JitterMax);
  localparam int QueueLimit = 64;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  // clocks and pins
  logic                                           clk = 1'b0;
  logic                                           rst_n = 1'b0;
  logic                                           rx_clk = 1'b0;
  logic                                           rx_rst_n = 1'b0;
  logic     [        LinkWordW-1:0]               rx_data = '0;
  logic                                           rx_dv = 1'b0;
  logic                                           rx_er = 1'b0;
  logic                                           rx_sd = 1'b0;
  logic                                           xing = 1'b0;
  logic     [                  3:0]               order_slip = 4'd4;
  logic                                           restart_req = 1'b0;
  logic                                           prbs = 1'b0;
  rx_stub_t                                       word;
  logic                                           locked;
  logic     [RxCountersPerLink-1:0][CounterW-1:0] counter;
  logic     [RxCountersPerLink-1:0]               counter_clear = '0;
  logic     [RxCountersPerLink-1:0]               latched;
  logic     [RxCountersPerLink-1:0]               latched_clear = '0;
  logic                                           error_event;
  logic                                           seu;

  sey_link_rx #(
      .LinkIndex(0)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rx_clk_i       (rx_clk),
      .rx_rst_ni      (rx_rst_n),
      .rx_data_i      (rx_data),
      .rx_dv_i        (rx_dv),
      .rx_er_i        (rx_er),
      .rx_sd_i        (rx_sd),
      .xing_i         (xing),
      .order_slip_i   (order_slip),
      .prbs_i         (prbs),
      .restart_req_i  (restart_req),
      .word_o         (word),
      .locked_o       (locked),
      .counter_o      (counter),
      .counter_clear_i(counter_clear),
      .latched_o      (latched),
      .latched_clear_i(latched_clear),
      .error_event_o  (error_event),
      .seu_o          (seu)
  );

  // results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  task automatic error(string message);
    errors++;
    if (errors <= 20) $display("  %0t ps: %s", $time, message);
  endtask

  task automatic note(string what);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", what, errors);
    end
    errors = 0;
  endtask

  // core clock and crossings
  int xing_length = 2;
  int xing_cycle = 0;
  logic after_xing = 1'b0;
  longint unsigned core_cycles = 0;

  always #Half clk = ~clk;

  always @(posedge clk) begin
    core_cycles <= core_cycles + 1;
    after_xing  <= xing && rst_n;
    if (xing_cycle >= xing_length - 1) begin
      xing_cycle <= 0;
      xing       <= 1'b1;
    end else begin
      xing_cycle <= xing_cycle + 1;
      xing       <= 1'b0;
    end
  end

  initial begin
    wait (core_cycles == WatchdogCycles);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // receive clock, frequency-locked to the core with a chosen phase
  // the rising edge moves by up to rx_jitter either way around its nominal time, so at a
  // phase near a core edge the write pointer is sampled by one core edge or the next
  int rx_phase = Period / 3;
  int rx_jitter = 0;
  // 1 keeps every edge after the core edge at a phase below the jitter, -1 before it
  int rx_force = 0;
  int rx_shift = 0;
  int rx_cycles = 0;
  bit rx_enable = 1'b0;
  bit rx_running = 1'b0;

  initial begin
    forever begin
      wait (rx_enable);
      // start from the edge that ends a xing cycle, so a restart keeps the phase
      // against the crossings as well as against the core clock; at phase 0 the FIFO
      // write lands on the core edge whose early phase is 1, the row edge
      @(negedge clk);
      while (!xing) @(negedge clk);
      @(posedge clk);
      /* verilator lint_off ZERODLY */
      #(rx_phase + 2 * Period - JitterMax);
      /* verilator lint_on ZERODLY */
      rx_running = 1'b1;
      rx_cycles  = 0;
      // stop only after an even number of cycles, so the words keep their crossing
      while (rx_enable || rx_cycles[0]) begin
        rx_cycles++;
        rx_shift = (rx_jitter == 0) ? 0 : int'($urandom_range(2 * rx_jitter)) - rx_jitter;
        if (rx_force > 0) rx_shift = int'($urandom_range(rx_jitter + rx_phase - 1)) + 1 - rx_phase;
        if (rx_force < 0) rx_shift = -int'($urandom_range(rx_jitter - rx_phase - 1)) - 1 - rx_phase;
        /* verilator lint_off ZERODLY */
        #(JitterMax + rx_shift);
        rx_clk = 1'b1;
        #(Half - rx_shift);
        /* verilator lint_on ZERODLY */
        rx_clk = 1'b0;
        #(Half - JitterMax);
      end
      rx_running = 1'b0;
    end
  end

  // transmitter
  typedef struct {
    logic sd;
    logic dv;
    logic er;
    bit   flip;
    bit   extra;
    bit   random_marker;
  } word_spec_t;

  word_spec_t        spec_q          [$];
  bit                tx_first = 1'b1;
  logic       [14:0] tx_count = '0;

  function automatic word_spec_t normal_spec();
    word_spec_t spec;
    spec.sd = 1'b1;
    spec.dv = 1'b1;
    spec.er = 1'b0;
    spec.flip = 1'b0;
    spec.extra = 1'b0;
    spec.random_marker = 1'b0;
    return spec;
  endfunction

  always @(negedge rx_clk) begin
    word_spec_t spec;
    logic marker;
    spec = (spec_q.size() != 0) ? spec_q.pop_front() : normal_spec();
    if (spec.extra) begin
      marker = !tx_first;
    end else begin
      marker   = tx_first;
      tx_first = !tx_first;
    end
    if (spec.flip) marker = !marker;
    if (spec.random_marker) marker = 1'($urandom());
    rx_data  <= {marker, tx_count};
    rx_sd    <= spec.sd;
    rx_dv    <= spec.dv;
    rx_er    <= spec.er;
    tx_count <= tx_count + 1'b1;
  end

  // reference model of the receive side
  typedef enum int {
    MLos,
    MIdle,
    MCarrier,
    MErrorProp,
    MNormal
  } mstatus_e;

  typedef struct {
    stub_t  stub;
    bit     rx_error;
    bit     order_error;
    bit     parity_error;
    longint e0;
  } expected_t;

  expected_t        expected_q            [                $];
  bit               m_second = 1'b0;
  bit               m_after_gap = 1'b1;
  int               m_slip_count = 0;
  logic      [15:0] m_first_word = '0;
  mstatus_e         m_first_status = MLos;
  int               m_threshold = 4;
  longint           m_count               [RxCountersPerLink];
  int               m_rephases = 0;
  int               m_both_wrong = 0;

  function automatic mstatus_e decode(logic sd, logic dv, logic er);
    if (!sd) return MLos;
    if (!dv) return er ? MCarrier : MIdle;
    return er ? MErrorProp : MNormal;
  endfunction

  always @(posedge rx_clk) begin
    mstatus_e status;
    bit normal;
    bit marker;
    bit phase_set;
    bit second;
    bit first_wrong;
    bit second_wrong;
    expected_t entry;

    status = decode(rx_sd, rx_dv, rx_er);
    normal = status == MNormal;
    marker = rx_data[15];
    // words sampled while the receive reset pin is low are never counted; the
    // scenarios keep every word near a reset edge normal
    if (rx_rst_n) begin
      case (status)
        MLos: m_count[RxCntLossOfSignal]++;
        MIdle: m_count[RxCntIdle]++;
        MCarrier: m_count[RxCntCarrierExtend]++;
        MErrorProp: m_count[RxCntErrorWord]++;
        default: ;
      endcase
    end

    phase_set = normal && m_after_gap;
    second = phase_set ? !marker : m_second;
    if (phase_set && second != m_second) m_rephases++;

    if (second) begin
      first_wrong = (m_first_status == MNormal) && !m_first_word[15];
      second_wrong = normal && marker;
      entry.stub = {m_first_word, rx_data};
      entry.rx_error = (m_first_status != MNormal) || !normal;
      entry.order_error = first_wrong || second_wrong;
      entry.parity_error = 1'b0;
      entry.e0 = longint'($time) - longint'(rx_shift);
      expected_q.push_back(entry);
      if (entry.order_error) m_count[RxCntOrderError]++;
      if (first_wrong && second_wrong) begin
        m_both_wrong++;
        m_slip_count++;
      end else begin
        m_slip_count = 0;
      end
      if (m_slip_count >= m_threshold) begin
        m_rephases++;
        m_slip_count   = 0;
        m_second       = 1'b1;
        m_first_word   = rx_data;
        m_first_status = status;
      end else begin
        m_second = 1'b0;
      end
    end else begin
      m_first_word   = rx_data;
      m_first_status = status;
      m_second       = 1'b1;
    end

    if (status != MNormal && status != MErrorProp) begin
      m_after_gap = 1'b1;
    end else if (normal) begin
      m_after_gap = 1'b0;
    end
  end

  // parity injection target
  stub_t    parity_stub;
  bit       parity_stub_valid = 1'b0;
  bit       parity_seen = 1'b0;

  // delivered words
  rx_stub_t last_word;
  bit       restart_since_present = 1'b1;
  int       presents = 0;
  int       restarts = 0;
  int       slips_seen = 0;
  int       unclean = 0;
  int       error_events = 0;
  int       seu_pulses = 0;
  bit       latency_on = 1'b1;
  longint   latency_ref = -1;
  longint   latency_low = -1;
  longint   latency_high = -1;
  bit       expect_event = 1'b0;
  bit       check_locked = 1'b1;
  bit       in_reset_before = 1'b0;
  bit       first_after_core_reset = 1'b0;
  rx_stub_t first_word_after_core_reset;
  bit       first_seen_after_core_reset = 1'b0;

  task automatic take_delivered(rx_stub_t delivered, longint sample_edge);
    int index;
    expected_t entry;
    longint latency;

    if (!delivered.present) begin
      if (!delivered.restart) error("word not present and not flagged restart");
      if (delivered.rx_error || delivered.order_error || delivered.parity_error) begin
        error("restart word carries receive flags");
      end
      restart_since_present = 1'b1;
      latency_ref = -1;
      restarts++;
      if (delivered.slip) slips_seen++;
      while (expected_q.size() > QueueLimit) void'(expected_q.pop_front());
      return;
    end

    if (delivered.restart || delivered.slip) error("present word flagged restart or slip");
    index = -1;
    for (int position = 0; position < expected_q.size(); position++) begin
      if (expected_q[position].stub == delivered.stub) begin
        index = position;
        break;
      end
    end
    if (index < 0) begin
      error($sformatf("unexpected stub %h", delivered.stub));
      return;
    end
    if (index > 0 && !restart_since_present) begin
      error($sformatf("%0d stubs lost before %h without a restart", index, delivered.stub));
    end
    entry = expected_q[index];
    for (int count = 0; count <= index; count++) void'(expected_q.pop_front());
    restart_since_present = 1'b0;
    presents++;

    if (delivered.rx_error != entry.rx_error) begin
      error($sformatf(
            "stub %h rx_error %b, expected %b", delivered.stub, delivered.rx_error, entry.rx_error
            ));
    end
    if (delivered.order_error != entry.order_error) begin
      error($sformatf(
            "stub %h order_error %b, expected %b",
            delivered.stub,
            delivered.order_error,
            entry.order_error
            ));
    end
    if (delivered.parity_error != (parity_stub_valid && delivered.stub == parity_stub)) begin
      error($sformatf("stub %h parity_error %b", delivered.stub, delivered.parity_error));
    end
    if (parity_stub_valid && delivered.stub == parity_stub) parity_seen = 1'b1;

    latency = sample_edge - entry.e0;
    if (latency_on) begin
      if (latency < LatencyMin || latency > LatencyMax) begin
        error($sformatf("latency %0d ps outside the budget", latency));
      end
      if (latency_ref < 0) begin
        latency_ref = latency;
      end else if (latency != latency_ref) begin
        error($sformatf("latency %0d ps, earlier %0d ps in the same run", latency, latency_ref));
      end
      if (latency_low < 0 || latency < latency_low) latency_low = latency;
      if (latency > latency_high) latency_high = latency;
    end
  endtask

  bit last_slot = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (after_xing) begin
        take_delivered(word, longint'($time) + longint'(Half));
        if (!word.present || word.rx_error || word.order_error || word.parity_error ||
            word.restart || word.slip) begin
          unclean++;
        end
        if (check_locked && locked != (word.present && !word.rx_error)) begin
          error($sformatf(
                "locked %b with word present %b rx_error %b", locked, word.present, word.rx_error));
        end
        if (first_after_core_reset) begin
          first_word_after_core_reset = word;
          first_seen_after_core_reset = 1'b1;
          first_after_core_reset = 1'b0;
        end
      end
      if (word.present && word != last_word && !last_slot) begin
        error("word read outside the two cycles after a crossing start");
      end
      expect_event = after_xing && (!word.present || word.rx_error || word.order_error ||
                              word.parity_error || word.restart || word.slip);
      if (error_event != expect_event) begin
        error($sformatf("error event %b, expected %b", error_event, expect_event));
      end
      if (error_event) error_events++;
      if (seu) seu_pulses++;
      last_word = word;
      last_slot = xing || after_xing;
    end else begin
      expect_event = 1'b0;
      last_word = word;
      if (in_reset_before) begin
        if (word.present || !word.restart) error("word during core reset is not a restart word");
        if (locked) error("locked during core reset");
        if (error_event) error("error event during core reset");
      end
    end
    in_reset_before = !rst_n;
  end

  // helpers
  task automatic core_cycles_wait(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic crossings_wait(int count);
    repeat (count) begin
      @(posedge clk);
      while (!xing) @(posedge clk);
    end
  endtask

  task automatic wait_running(int limit, string what);
    int start;
    start = presents;
    for (int crossing = 0; crossing < limit; crossing++) begin
      crossings_wait(1);
      if (presents > start + 2) return;
    end
    error($sformatf("%s: no delivery within %0d crossings", what, limit));
  endtask

  task automatic queue_normal(int count);
    repeat (count) spec_q.push_back(normal_spec());
  endtask

  task automatic drain_specs();
    while (spec_q.size() != 0) @(posedge clk);
  endtask

  task automatic clear_all();
    @(negedge clk);
    counter_clear = '1;
    latched_clear = '1;
    @(negedge clk);
    counter_clear = '0;
    latched_clear = '0;
    for (int index = 0; index < RxCountersPerLink; index++) m_count[index] = 0;
  endtask

  task automatic check_counters(longint expected[RxCountersPerLink], string what);
    for (int index = 0; index < RxCountersPerLink; index++) begin
      longint value;
      value = (expected[index] > 65535) ? 65535 : expected[index];
      if (counter[index] != CounterW'(value)) begin
        error($sformatf("%s: counter %0d is %0d, expected %0d", what, index, counter[index], value
              ));
      end
      if (latched[index] != (expected[index] != 0)) begin
        error($sformatf("%s: latched %0d is %b", what, index, latched[index]));
      end
    end
  endtask

  function automatic longint slip_count_now();
    return longint'(counter[RxCntFifoSlip]);
  endfunction

  task automatic restart_latency_window();
    latency_low  = -1;
    latency_high = -1;
  endtask

  task automatic rx_clock_stop();
    rx_enable = 1'b0;
    wait (!rx_running);
  endtask

  task automatic rx_clock_start(int phase);
    rx_phase  = phase;
    rx_enable = 1'b1;
    wait (rx_running);
  endtask

  // starts that sampled more than eight entries
  bit long_seen = 1'b0;

  always @(posedge clk) begin
    if (int'(dut.read_q.state) == 1 && dut.read_q.samples >= 8) long_seen = 1'b1;
  end

  // receive clock stopped and started at a new phase, then a restart requested
  task automatic restart_at_phase(int phase);
    rx_clock_stop();
    crossings_wait(4);
    rx_clock_start(phase);
    @(negedge clk);
    restart_req = 1'b1;
    @(negedge clk);
    restart_req = 1'b0;
  endtask

  // restart at a new phase with a fresh choice of read point, with every sample of
  // the start on the forced side
  task automatic start_fresh(int phase, int side);
    check_locked = 1'b0;
    rx_force = side;
    restart_at_phase(phase);
    while (int'(dut.read_q.state) != 1) @(posedge clk);
    while (int'(dut.read_q.state) == 1) @(posedge clk);
    rx_force = 0;
    wait_running(60, "fresh start");
    crossings_wait(4);
    check_locked = 1'b1;
  endtask

  // Restart that keeps the read point, by a receive reset or by a loss of the clock
  // and its return at the given phase. The samples stay on the forced side until
  // the start has seen the given number of entries.
  task automatic start_kept(bit clock_loss, int phase, int side, int forced);
    check_locked = 1'b0;
    long_seen = 1'b0;
    rx_force = side;
    if (clock_loss) begin
      rx_clock_stop();
      crossings_wait(10);
      rx_clock_start(phase);
    end else begin
      @(negedge rx_clk);
      rx_rst_n = 1'b0;
      repeat (6) @(negedge rx_clk);
      rx_rst_n = 1'b1;
    end
    while (int'(dut.read_q.state) != 1) @(posedge clk);
    while (int'(dut.read_q.state) == 1 && int'(dut.read_q.samples) < forced) @(posedge clk);
    rx_force = 0;
    wait_running(60, "kept start");
    crossings_wait(4);
    check_locked = 1'b1;
  endtask

  task automatic core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    core_cycles_wait(cycles);
    rst_n <= 1'b1;
    for (int index = 0; index < RxCountersPerLink; index++) m_count[index] = 0;
    first_after_core_reset = 1'b1;
    first_seen_after_core_reset = 1'b0;
  endtask

  task automatic check_first_after_core_reset(string what);
    wait (first_seen_after_core_reset);
    if (first_word_after_core_reset.present || !first_word_after_core_reset.restart ||
        first_word_after_core_reset.slip) begin
      error($sformatf(
            "%s: first crossing after reset delivered %p", what, first_word_after_core_reset));
    end
  endtask

  task automatic inject_upset(string which);
    case (which)
      "rd_ptr": begin
        logic [3:0] value;
        value = dut.u_fifo.u_rd_ptr.copy_q[1];
        @(negedge clk);
        force dut.u_fifo.u_rd_ptr.copy_q[1] = value ^ 4'b0100;
        @(negedge clk);
        release dut.u_fifo.u_rd_ptr.copy_q[1];
      end
      "read": begin
        logic [$bits(dut.u_read.copy_q[0])-1:0] value;
        value = dut.u_read.copy_q[0];
        @(negedge clk);
        force dut.u_read.copy_q[0] = value ^ {1'b1, {($bits(value) - 1) {1'b0}}};
        @(negedge clk);
        release dut.u_read.copy_q[0];
      end
      "wr_ptr": begin
        logic [3:0] value;
        @(negedge rx_clk);
        value = dut.u_fifo.u_wr_ptr.copy_q[2];
        force dut.u_fifo.u_wr_ptr.copy_q[2] = value ^ 4'b0010;
        @(negedge rx_clk);
        release dut.u_fifo.u_wr_ptr.copy_q[2];
      end
      default: begin
        logic value;
        @(negedge rx_clk);
        value = dut.u_front.u_second.copy_q[1];
        force dut.u_front.u_second.copy_q[1] = !value;
        @(negedge rx_clk);
        release dut.u_front.u_second.copy_q[1];
      end
    endcase
  endtask

  // one sample of the write state, and of the write pointer when it moves in the same
  // edge, caught half-way by the first synchronizer stage: the highest changed bit keeps
  // its old value for one core edge. With late_state the whole state is taken late instead.
  task automatic catch_half_way(int changes, bit late_state);
    logic [2:0] state_before;
    logic [2:0] state_after;
    logic [2:0] state_mixed;
    logic [3:0] gray_before;
    logic [3:0] gray_after;
    logic [3:0] gray_mixed;
    int caught;
    caught = 0;
    @(posedge rx_clk);
    #1;
    state_before = 3'(dut.u_fifo.wr_state_raw);
    gray_before  = dut.u_fifo.wr_gray_q;
    while (caught < changes) begin
      @(posedge rx_clk);
      #1;
      state_after = 3'(dut.u_fifo.wr_state_raw);
      gray_after  = dut.u_fifo.wr_gray_q;
      if (state_after != state_before) begin
        state_mixed = state_after;
        gray_mixed  = gray_after;
        for (int bit_index = 2; bit_index >= 0; bit_index--) begin
          if (state_before[bit_index] != state_after[bit_index]) begin
            state_mixed[bit_index] = state_before[bit_index];
            break;
          end
        end
        for (int bit_index = 3; bit_index >= 0; bit_index--) begin
          if (gray_before[bit_index] != gray_after[bit_index]) begin
            gray_mixed[bit_index] = gray_before[bit_index];
            break;
          end
        end
        if (late_state) state_mixed = state_before;
        force dut.u_fifo.u_wr_state_sync.d_i = state_mixed[$bits(dut.u_fifo.wr_state_raw)-1:0];
        force dut.u_fifo.u_wr_ptr_sync.d_i = gray_mixed;
        @(posedge clk);
        #1;
        release dut.u_fifo.u_wr_state_sync.d_i;
        release dut.u_fifo.u_wr_ptr_sync.d_i;
        caught++;
      end
      state_before = state_after;
      gray_before  = gray_after;
    end
  endtask

  // flip the parity bit of the entry written last, before the core can read it
  task automatic inject_parity();
    logic [ 2:0] pointer;
    logic [39:0] entry;
    @(posedge rx_clk);
    while (!dut.u_fifo.wr_write) @(posedge rx_clk);
    #1;
    pointer = dut.u_fifo.wr_ptr_q[2:0] - 1'b1;
    case (pointer)
      3'd0: entry = dut.u_fifo.mem_q[0];
      3'd1: entry = dut.u_fifo.mem_q[1];
      3'd2: entry = dut.u_fifo.mem_q[2];
      3'd3: entry = dut.u_fifo.mem_q[3];
      3'd4: entry = dut.u_fifo.mem_q[4];
      3'd5: entry = dut.u_fifo.mem_q[5];
      3'd6: entry = dut.u_fifo.mem_q[6];
      default: entry = dut.u_fifo.mem_q[7];
    endcase
    parity_stub = entry[StubW-1:0];
    parity_stub_valid = 1'b1;
    entry[39] = !entry[39];
    case (pointer)
      3'd0: force dut.u_fifo.mem_q[0] = entry;
      3'd1: force dut.u_fifo.mem_q[1] = entry;
      3'd2: force dut.u_fifo.mem_q[2] = entry;
      3'd3: force dut.u_fifo.mem_q[3] = entry;
      3'd4: force dut.u_fifo.mem_q[4] = entry;
      3'd5: force dut.u_fifo.mem_q[5] = entry;
      3'd6: force dut.u_fifo.mem_q[6] = entry;
      default: force dut.u_fifo.mem_q[7] = entry;
    endcase
    #1;
    case (pointer)
      3'd0: release dut.u_fifo.mem_q[0];
      3'd1: release dut.u_fifo.mem_q[1];
      3'd2: release dut.u_fifo.mem_q[2];
      3'd3: release dut.u_fifo.mem_q[3];
      3'd4: release dut.u_fifo.mem_q[4];
      3'd5: release dut.u_fifo.mem_q[5];
      3'd6: release dut.u_fifo.mem_q[6];
      default: release dut.u_fifo.mem_q[7];
    endcase
  endtask

  // latency table
  string latency_table[$];

  task automatic measure_latency(string label);
    restart_latency_window();
    crossings_wait(100);
    if (latency_low < 0) begin
      error($sformatf("%s: no latency measured", label));
    end else begin
      latency_table.push_back($sformatf(
                              "%s: %0.2f to %0.2f core cycles",
                              label,
                              real'(latency_low) / Period,
                              real'(latency_high) / Period
                              ));
      if (latency_low != latency_high) error($sformatf("%s: latency not constant", label));
    end
  endtask

  // latency in steady traffic, which has no restart, slip or errored word
  task automatic measure_clean(string label);
    int start_restarts;
    int start_slips;
    int start_unclean;
    start_restarts = restarts;
    start_slips = slips_seen;
    start_unclean = unclean;
    measure_latency(label);
    if (restarts != start_restarts) error($sformatf("%s: restart in steady traffic", label));
    if (slips_seen != start_slips) error($sformatf("%s: slip in steady traffic", label));
    if (unclean != start_unclean) error($sformatf("%s: errored word", label));
  endtask

  // shift the crossing grid by one core cycle and restart, as a re-phase does
  task automatic shift_crossings();
    @(negedge clk);
    while (!xing) @(negedge clk);
    latency_on  = 1'b0;
    xing_length = 3;
    @(negedge clk);
    @(negedge clk);
    xing_length = 2;
    crossings_wait(1);
    @(negedge clk);
    restart_req  = 1'b1;
    check_locked = 1'b0;
    @(negedge clk);
    restart_req = 1'b0;
    latency_on  = 1'b1;
    wait_running(60, "crossing shift");
    check_locked = 1'b1;
  endtask

  // scenarios
  longint expected[RxCountersPerLink];
  int combinations[8] = '{default: 0};
  int seed_phase;

  initial begin
    int start_slips;
    int start_presents;
    int start_both;
    int start_restarts;
    int start_rephases;
    int start_seu;
    int one_phase_starts;
    int one_phase_moves;
    int long_starts;

    for (int index = 0; index < RxCountersPerLink; index++) m_count[index] = 0;
    if (!$value$plusargs("phase=%d", seed_phase)) begin
      seed_phase = 500 + int'($urandom_range(Period - 1000));
    end
    $display("receive clock phase %0d ps", seed_phase);

    // both resets from random state
    rx_rst_n = 1'b0;
    rst_n = 1'b0;
    rx_clock_start(seed_phase);
    core_cycles_wait(12);
    @(negedge rx_clk);
    rx_rst_n = 1'b1;
    core_cycles_wait(int'($urandom_range(6)));
    rst_n <= 1'b1;
    first_after_core_reset = 1'b1;
    check_first_after_core_reset("power-up");
    check_counters('{default: 0}, "after reset");
    wait_running(40, "power-up");
    crossings_wait(20);
    note("power-up, both resets, first crossing after reset");

    // steady traffic
    clear_all();
    start_restarts = restarts;
    restart_latency_window();
    crossings_wait(300);
    if (restarts != start_restarts) error("restart during clean traffic");
    if (presents < 300) error("too few deliveries");
    check_counters('{default: 0}, "clean traffic");
    latency_table.push_back(
        $sformatf("phase %0d ps: %0.2f core cycles", seed_phase, real'(latency_low) / Period));
    note("clean traffic, ordering and constant latency");

    // every status combination
    clear_all();
    start_restarts = restarts;
    for (int count = 0; count < 600; count++) begin
      word_spec_t spec;
      int run;
      spec = normal_spec();
      {spec.sd, spec.dv, spec.er} = 3'($urandom());
      spec.random_marker = !(spec.sd && spec.dv && !spec.er);
      run = 1 + int'($urandom_range(3));
      combinations[{spec.sd, spec.dv, spec.er}] += run;
      repeat (run) spec_q.push_back(spec);
    end
    drain_specs();
    crossings_wait(20);
    for (int index = 0; index < RxCountersPerLink; index++) expected[index] = m_count[index];
    expected[RxCntFifoSlip] = 0;
    check_counters(expected, "status mix");
    if (m_count[RxCntOrderError] != 0) error("model saw order errors in the status mix");
    if (restarts != start_restarts) error("restart during the status mix");
    $display("  status mix: los %0d idle %0d carrier %0d error %0d", m_count[0], m_count[1],
             m_count[2], m_count[3]);
    foreach (combinations[index]) begin
      if (combinations[index] == 0) error($sformatf("combination %b never driven", 3'(index)));
    end
    note("status decode, counters and latched bits");

    // latched clear and single-counter clear
    @(negedge clk);
    latched_clear = 6'b000101;
    counter_clear = 6'b000010;
    @(negedge clk);
    latched_clear = '0;
    counter_clear = '0;
    for (int index = 0; index < RxCountersPerLink; index++) begin
      if (latched[index] != ((expected[index] != 0) && index != 0 && index != 2)) begin
        error($sformatf("latched %0d after clear is %b", index, latched[index]));
      end
    end
    expected[RxCntIdle] = 0;
    for (int index = 0; index < RxCountersPerLink; index++) begin
      if (counter[index] != CounterW'(expected[index])) error("clear touched another counter");
    end
    note("single counter clear and latched clear");

    // single wrong markers, threshold 1 so any re-phase would show
    order_slip  = 4'd0;
    m_threshold = 1;
    crossings_wait(4);
    clear_all();
    start_restarts = restarts;
    start_rephases = m_rephases;
    queue_normal(10);
    begin
      word_spec_t spec;
      spec = normal_spec();
      spec.flip = 1'b1;
      while (tx_first != 1'b1 || spec_q.size() != 0) @(posedge rx_clk);
      spec_q.push_back(spec);
      queue_normal(9);
      spec_q.push_back(spec);
      queue_normal(20);
      spec_q.push_back(spec);
      spec_q.push_back(normal_spec());
      spec_q.push_back(normal_spec());
      spec_q.push_back(spec);
    end
    drain_specs();
    crossings_wait(20);
    expected = '{default: 0};
    expected[RxCntOrderError] = 4;
    check_counters(expected, "single marker");
    if (m_count[RxCntOrderError] != 4) error("model order count differs");
    if (restarts != start_restarts) error("single wrong marker restarted the FIFO");
    if (m_rephases != start_rephases) error("model re-phased on a single marker");
    note("single wrong order marker flags only");

    // both markers wrong in one crossing, below the threshold
    order_slip  = 4'd4;
    m_threshold = 4;
    crossings_wait(4);
    clear_all();
    start_restarts = restarts;
    begin
      word_spec_t spec;
      spec = normal_spec();
      spec.flip = 1'b1;
      while (tx_first != 1'b1 || spec_q.size() != 0) @(posedge rx_clk);
      spec_q.push_back(spec);
      spec_q.push_back(spec);
      queue_normal(6);
      repeat (6) spec_q.push_back(spec);
      queue_normal(20);
    end
    drain_specs();
    crossings_wait(20);
    expected = '{default: 0};
    expected[RxCntOrderError] = 4;
    check_counters(expected, "both markers below threshold");
    if (restarts != start_restarts) error("restart below the slip threshold");
    note("both markers wrong below the threshold");

    // one mixed sample of the threshold, in the cycle of a pair with both markers wrong
    crossings_wait(4);
    clear_all();
    start_restarts = restarts;
    start_rephases = m_rephases;
    begin
      word_spec_t spec;
      spec = normal_spec();
      spec.flip = 1'b1;
      while (tx_first != 1'b1 || spec_q.size() != 0) @(posedge rx_clk);
      spec_q.push_back(spec);
      spec_q.push_back(spec);
      queue_normal(20);
    end
    // the pairing works on the pins, so look once the transmitter has driven the next word
    @(negedge rx_clk);
    #1;
    while (!(dut.u_front.second && dut.u_front.both_wrong)) begin
      @(negedge rx_clk);
      #1;
    end
    force dut.u_order_slip_sync.q_o = '0;
    @(posedge rx_clk);
    #1;
    release dut.u_order_slip_sync.q_o;
    drain_specs();
    crossings_wait(20);
    expected = '{default: 0};
    expected[RxCntOrderError] = 1;
    check_counters(expected, "mixed threshold sample");
    if (restarts != start_restarts) error("a mixed threshold sample restarted the FIFO");
    if (m_rephases != start_rephases) error("model re-phased");
    note("threshold write caught half-way by the receive clock");

    // real word slips at several thresholds
    for (int trial = 0; trial < 3; trial++) begin
      int threshold;
      threshold   = (trial == 0) ? 4 : ((trial == 1) ? 0 : 3);
      order_slip  = 4'(threshold);
      m_threshold = (threshold == 0) ? 1 : threshold;
      crossings_wait(4);
      clear_all();
      start_restarts = restarts;
      start_rephases = m_rephases;
      start_both = m_both_wrong;
      check_locked = 1'b0;
      begin
        word_spec_t spec;
        spec = normal_spec();
        spec.extra = 1'b1;
        while (tx_first != 1'b1 || spec_q.size() != 0) @(posedge rx_clk);
        spec_q.push_back(spec);
      end
      drain_specs();
      crossings_wait(4);
      wait_running(60, "word slip");
      check_locked = 1'b1;
      measure_latency($sformatf("phase %0d ps after a word slip", seed_phase));
      expected = '{default: 0};
      expected[RxCntOrderError] = longint'(m_threshold);
      check_counters(expected, "word slip");
      if (m_rephases != start_rephases + 1) error("model did not re-phase once");
      if (m_both_wrong != start_both + m_threshold) error("model both-wrong count differs");
      if (restarts == start_restarts) error("word slip did not restart the FIFO");
      note($sformatf("word slip re-phases after %0d crossings", m_threshold));
    end

    // a non-data period followed by data in the other word phase
    order_slip  = 4'd4;
    m_threshold = 4;
    crossings_wait(4);
    clear_all();
    start_restarts = restarts;
    start_rephases = m_rephases;
    check_locked   = 1'b0;
    begin
      word_spec_t spec;
      spec = normal_spec();
      spec.dv = 1'b0;
      while (tx_first != 1'b1 || spec_q.size() != 0) @(posedge rx_clk);
      repeat (7) spec_q.push_back(spec);
      spec.dv = 1'b1;
      spec.extra = 1'b1;
      spec_q.push_back(spec);
      spec.extra = 1'b0;
      spec_q.push_back(spec);
    end
    drain_specs();
    wait_running(60, "phase set after idle");
    check_locked = 1'b1;
    crossings_wait(20);
    expected = '{default: 0};
    expected[RxCntIdle] = 7;
    check_counters(expected, "phase set after idle");
    if (m_rephases != start_rephases + 1) error("model did not set a new phase");
    if (restarts == start_restarts) error("new phase did not restart the FIFO");
    note("first normal word after a non-data period sets the phase");

    // receive clock stopped and restarted
    clear_all();
    start_slips  = slips_seen;
    check_locked = 1'b0;
    rx_clock_stop();
    crossings_wait(40);
    if (slips_seen != start_slips + 1) error("stopped clock did not slip exactly once");
    if (locked) error("locked with the receive clock stopped");
    rx_clock_start(seed_phase);
    wait_running(60, "clock restart");
    check_locked = 1'b1;
    measure_latency($sformatf("phase %0d ps after a clock stop", seed_phase));
    expected = '{default: 0};
    expected[RxCntFifoSlip] = 1;
    check_counters(expected, "clock stop");
    note("receive clock stopped and restarted");

    // receive reset alone in mid-traffic, short and long
    for (int trial = 0; trial < 2; trial++) begin
      int length;
      int first_present;
      length = (trial == 0) ? 4 : 30;
      clear_all();
      start_slips = slips_seen;
      start_restarts = restarts;
      check_locked = 1'b0;
      @(negedge rx_clk);
      rx_rst_n = 1'b0;
      for (int cycle = 0; cycle < length; cycle++) begin
        @(negedge rx_clk);
        if (trial == 1 && cycle == 4) begin
          word_spec_t spec;
          spec = normal_spec();
          spec.sd = 1'b0;
          repeat (length - 10) spec_q.push_back(spec);
        end
      end
      rx_rst_n = 1'b1;
      first_present = presents;
      crossings_wait(1);
      if (trial == 1 && presents != first_present) begin
        error("first crossing after a long receive reset delivered a word");
      end
      wait_running(60, "receive reset");
      check_locked = 1'b1;
      measure_latency($sformatf("phase %0d ps after a receive reset", seed_phase));
      if (slips_seen != start_slips) error("receive reset counted as a slip");
      if (restarts == start_restarts) error("receive reset did not restart the FIFO");
      check_counters('{default: 0}, "receive reset");
      note($sformatf("receive reset alone, %0d cycles", length));
    end

    // receive reset while the read side waits for the write side to run
    clear_all();
    start_slips  = slips_seen;
    check_locked = 1'b0;
    @(negedge clk);
    restart_req = 1'b1;
    @(negedge clk);
    restart_req = 1'b0;
    for (int cycle = 0; cycle < 40 && dut.u_fifo.wr_state_raw != 3'b001; cycle++) begin
      @(negedge rx_clk);
    end
    if (dut.u_fifo.wr_state_raw != 3'b001) error("write side never acknowledged");
    rx_rst_n = 1'b0;
    repeat (20) @(negedge rx_clk);
    rx_rst_n = 1'b1;
    wait_running(60, "receive reset in the handshake");
    check_locked = 1'b1;
    if (slips_seen != start_slips) error("receive reset in the handshake counted as a slip");
    check_counters('{default: 0}, "receive reset in the handshake");
    note("receive reset during the flush handshake");

    // receive reset and re-phase with the write state caught half-way
    for (int trial = 0; trial < 3; trial++) begin
      clear_all();
      start_slips = slips_seen;
      start_restarts = restarts;
      check_locked = 1'b0;
      if (trial < 2) begin
        fork
          catch_half_way(2, trial == 1);
        join_none
        @(negedge rx_clk);
        rx_rst_n = 1'b0;
        repeat (40) @(negedge rx_clk);
        rx_rst_n = 1'b1;
      end else begin
        word_spec_t spec;
        spec = normal_spec();
        spec.dv = 1'b0;
        while (tx_first != 1'b1 || spec_q.size() != 0) @(posedge rx_clk);
        repeat (3) spec_q.push_back(spec);
        spec.dv = 1'b1;
        spec.extra = 1'b1;
        spec_q.push_back(spec);
        fork
          catch_half_way(2, 1'b0);
        join_none
        drain_specs();
      end
      wait_running(60, "write state caught half-way");
      check_locked = 1'b1;
      crossings_wait(20);
      if (slips_seen != start_slips) error("a half-way sample counted as a slip");
      if (restarts == start_restarts) error("no restart");
      expected = '{default: 0};
      if (trial == 2) expected[RxCntIdle] = 3;
      check_counters(expected, "write state caught half-way");
      note($sformatf(
           "write state caught half-way, %s",
           (trial == 0) ? "receive reset" : ((trial == 1) ? "receive reset, pointer" : "re-phase")
           ));
    end

    // core reset alone in mid-traffic
    for (int trial = 0; trial < 2; trial++) begin
      check_locked = 1'b0;
      core_reset(3 + int'($urandom_range(8)));
      check_first_after_core_reset("core reset");
      check_counters('{default: 0}, "core reset");
      if (trial == 1) shift_crossings();
      wait_running(60, "core reset");
      check_locked = 1'b1;
      measure_latency($sformatf("phase %0d ps after a core reset", seed_phase));
      check_counters('{default: 0}, "after core reset");
      note("core reset alone in mid-traffic");
    end

    // core reset with events already in the receive-side counts
    check_locked = 1'b0;
    begin
      word_spec_t spec;
      spec = normal_spec();
      spec.dv = 1'b0;
      while (spec_q.size() != 0) @(posedge rx_clk);
      repeat (3) spec_q.push_back(spec);
    end
    drain_specs();
    inject_upset("second");
    wait_running(60, "idle words before a core reset");
    crossings_wait(10);
    clear_all();
    start_seu = seu_pulses;
    core_reset(40);
    core_cycles_wait(200);
    check_counters('{default: 0}, "core reset after counted events");
    if (seu_pulses != start_seu) error("core reset raised the upset alarm");
    wait_running(60, "core reset after counted events");
    check_locked = 1'b1;
    note("core reset leaves earlier receive-side events uncounted");

    // core reset while the receive clock is stopped
    check_locked = 1'b0;
    rx_clock_stop();
    crossings_wait(10);
    core_reset(6);
    check_first_after_core_reset("core reset with clock stopped");
    start_presents = presents;
    crossings_wait(100);
    if (presents != start_presents) error("delivery with the receive clock stopped");
    if (locked) error("locked with the receive clock stopped");
    check_counters('{default: 0}, "clock stopped after core reset");
    rx_clock_start(seed_phase);
    wait_running(60, "clock restart after core reset");
    check_locked = 1'b1;
    crossings_wait(20);
    check_counters('{default: 0}, "clock restarted after core reset");
    note("core reset with the receive clock stopped");

    // restart request from the aligner
    clear_all();
    start_restarts = restarts;
    @(negedge clk);
    restart_req  = 1'b1;
    check_locked = 1'b0;
    @(negedge clk);
    restart_req = 1'b0;
    wait_running(60, "restart request");
    check_locked = 1'b1;
    crossings_wait(10);
    if (restarts == start_restarts) error("restart request did not restart");
    check_counters('{default: 0}, "restart request");
    note("restart request");

    // overflow with long crossings, then a restart back at minimum depth
    clear_all();
    start_slips  = slips_seen;
    latency_on   = 1'b0;
    check_locked = 1'b0;
    @(negedge clk);
    xing_length = 3;
    crossings_wait(200);
    @(negedge clk);
    xing_length = 2;
    crossings_wait(2);
    @(negedge clk);
    restart_req = 1'b1;
    @(negedge clk);
    restart_req = 1'b0;
    latency_on  = 1'b1;
    wait_running(60, "after overflow");
    check_locked = 1'b1;
    measure_latency($sformatf("phase %0d ps after overflow", seed_phase));
    if (slips_seen == start_slips) error("no overflow with long crossings");
    expected = '{default: 0};
    expected[RxCntFifoSlip] = longint'(slips_seen) - longint'(start_slips);
    check_counters(expected, "overflow");
    $display("  overflow: %0d slips", slips_seen - start_slips);
    note("overflow slips counted and recovered");

    // upsets in triplicated state
    start_restarts = restarts;
    start_seu = seu_pulses;
    inject_upset("rd_ptr");
    core_cycles_wait(4);
    if (seu_pulses == start_seu) error("read pointer upset not reported");
    start_seu = seu_pulses;
    inject_upset("read");
    core_cycles_wait(4);
    if (seu_pulses == start_seu) error("read point upset not reported");
    start_seu = seu_pulses;
    inject_upset("wr_ptr");
    core_cycles_wait(8);
    if (seu_pulses == start_seu) error("write pointer upset not reported");
    start_seu = seu_pulses;
    inject_upset("second");
    core_cycles_wait(8);
    if (seu_pulses == start_seu) error("word phase upset not reported");
    crossings_wait(20);
    if (restarts != start_restarts) error("an upset disturbed delivery");
    note("upsets corrected and reported");

    // parity of a FIFO entry
    parity_seen = 1'b0;
    inject_parity();
    crossings_wait(10);
    if (!parity_seen) error("entry with a parity upset not delivered");
    parity_stub_valid = 1'b0;
    note("FIFO entry parity");

    // saturation, and a clear in the same cycle as an increment
    clear_all();
    begin
      word_spec_t spec;
      spec = normal_spec();
      spec.sd = 1'b0;
      check_locked = 1'b0;
      repeat (66000) spec_q.push_back(spec);
      while (spec_q.size() > 100) @(posedge clk);
      if (counter[RxCntLossOfSignal] != '1) error("loss-of-signal counter not saturated");
      @(negedge clk);
      counter_clear = 6'b000001;
      @(negedge clk);
      counter_clear = '0;
      if (counter[RxCntLossOfSignal] != '0) error("clear lost against an increment");
      @(negedge clk);
      if (counter[RxCntLossOfSignal] == '0) error("no increment after the clear");
      drain_specs();
      crossings_wait(10);
      check_locked = 1'b1;
    end
    note("counter saturation and clear priority");

    // Phases within 100 ps either side of a core edge, with jitter on every edge: no
    // slip, restart or errored word. A restart whose samples saw both phases keeps the
    // latency, and so does one of a link last proven at the row edge. Any other start
    // that saw a single phase chooses afresh, which moves the link by a crossing only
    // when the jitter reaches across the core edge.
    rx_jitter = JitterMax;
    one_phase_starts = 0;
    one_phase_moves = 0;
    long_starts = 0;
    for (int step = 0; step <= 20; step++) begin
      int phase;
      int start_unclean;
      longint reference;
      longint first;
      bit straddles;
      bit guarded;
      string label;
      phase = (step <= 10) ? step * 10 : Period - (step - 10) * 10;
      straddles = (phase < JitterMax) || (phase > Period - JitterMax);
      label = $sformatf("phase %0d ps, jitter %0d ps", phase, JitterMax);
      check_locked = 1'b0;
      restart_at_phase(phase);
      wait_running(60, "near-edge start");
      check_locked = 1'b1;
      reference = -1;
      first = -1;
      for (int trial = 0; trial < 3; trial++) begin
        guarded   = dut.row_edge;
        long_seen = 1'b0;
        if (trial == 1) begin
          // receive reset alone
          check_locked = 1'b0;
          @(negedge rx_clk);
          rx_rst_n = 1'b0;
          repeat (6) @(negedge rx_clk);
          rx_rst_n = 1'b1;
        end else if (trial == 2) begin
          // loss of the receive clock and its return at the same phase
          check_locked = 1'b0;
          rx_clock_stop();
          crossings_wait(10);
          rx_clock_start(phase);
        end
        if (trial != 0) wait_running(60, "near-edge restart");
        crossings_wait(4);
        check_locked = 1'b1;
        start_restarts = restarts;
        start_slips = slips_seen;
        start_unclean = unclean;
        measure_latency($sformatf("%s, restart %0d", label, trial));
        $display("  %s restart %0d: read phase %0d early %0d proven %0d", label, trial,
                 dut.read_q.read_phase, dut.read_q.early, dut.read_q.proven);
        if (restarts != start_restarts) error($sformatf("%s: restart in steady traffic", label));
        if (slips_seen != start_slips) error($sformatf("%s: slip in steady traffic", label));
        if (unclean != start_unclean) error($sformatf("%s: errored word", label));
        if (trial != 0 && straddles && !dut.read_q.proven) one_phase_starts++;
        if (trial != 0 && long_seen) long_starts++;
        // the testbench judges from the phase alone, and moves may not add up over restarts
        if (reference >= 0 && latency_low != reference) begin
          if (!straddles || guarded ||
              (latency_low - reference != 2 * longint'(Period) &&
               reference - latency_low != 2 * longint'(Period)) ||
              (latency_low - first > 2 * longint'(Period)) ||
              (first - latency_low > 2 * longint'(Period))) begin
            error($sformatf(
                  "%s: latency %0d ps after restart %0d, %0d ps before it",
                  label,
                  latency_low,
                  trial,
                  reference
                  ));
          end else begin
            one_phase_moves++;
            $display("  %s restart %0d: samples in one phase, moved by %0d cycles", label, trial,
                     (latency_low - reference) / longint'(Period));
          end
        end
        reference = latency_low;
        if (first < 0) first = latency_low;
      end
      note($sformatf("read point at %s", label));
    end
    $display("restarts within the jitter of a core edge with samples in one phase: %0d, %0d moved",
             one_phase_starts, one_phase_moves);
    $display("restarts that sampled more than eight entries: %0d", long_starts);

    // Restarts at the row edge with the samples forced to one side of the core edge, as
    // a run of late or of early samples would be. A link last proven at the row edge
    // samples on and keeps its rows. Only a side held through the long window chooses
    // afresh, and a link proven at the other edge has moved and chooses afresh too.
    begin
      longint row_early;
      longint row_late;
      int tries;

      // proven start in the early row
      tries = 0;
      do begin
        start_fresh(0, 0);
        tries++;
      end while (!(dut.read_q.proven && dut.read_q.early) && tries < 4);
      if (!dut.row_edge) error("no start proven at the row edge");
      measure_clean("row edge, proven start");
      row_early = latency_low;

      // eight late samples and more
      start_kept(1'b0, 0, 1, 12);
      measure_clean("row edge, twelve late samples");
      if (!long_seen || !dut.read_q.proven) error("twelve late samples: no long window");
      if (latency_low != row_early)
        error($sformatf("twelve late samples: latency %0d ps, %0d ps before", latency_low, row_early
              ));

      // late through the long window
      start_kept(1'b1, 0, 1, 64);
      measure_clean("row edge, late through the long window");
      if (!long_seen || dut.read_q.proven || int'(dut.read_q.samples) != 32) begin
        error("late through the long window: choice not at the last sample");
      end
      row_late = latency_low;
      if (row_late != row_early + 2 * longint'(Period))
        error($sformatf(
              "late through the long window: latency %0d ps, %0d ps in the early row",
              row_late,
              row_early
              ));

      // proven start in the late row, then eight early samples and more
      tries = 0;
      do begin
        start_kept(1'b0, 0, 1, 3);
        tries++;
      end while (!dut.read_q.proven && tries < 4);
      measure_clean("row edge, proven start in the late row");
      if (!dut.row_edge || latency_low != row_late) error("no start proven in the late row");
      start_kept(1'b1, 0, -1, 12);
      measure_clean("row edge, twelve early samples");
      if (!long_seen || !dut.read_q.proven) error("twelve early samples: no long window");
      if (latency_low != row_late)
        error($sformatf("twelve early samples: latency %0d ps, %0d ps before", latency_low, row_late
              ));

      // proven at the mid-crossing edge, then proven at the row edge
      tries = 0;
      do begin
        start_fresh(Period - 10, 0);
        if (dut.read_q.proven && !dut.read_q.early) start_kept(1'b1, 0, 1, 3);
        tries++;
      end while (!(dut.read_q.proven && dut.read_q.early) && tries < 4);
      measure_clean("row edge after a start proven at the other edge");
      if (!dut.row_edge || latency_low != row_early)
        error(
            $sformatf(
            "moved from the other edge: latency %0d ps, fresh choice %0d ps", latency_low, row_early
            ));

      note("read point kept over one-phase samples at the row edge");
    end
    rx_jitter = 0;

    // latency at several receive clock phases, both crossing alignments
    for (int step = 0; step < 5; step++) begin
      int phase;
      phase = Period / 10 + step * Period / 5;
      check_locked = 1'b0;
      rx_clock_stop();
      crossings_wait(10);
      rx_clock_start(phase);
      wait_running(60, "phase change");
      check_locked = 1'b1;
      measure_latency($sformatf("phase %0d ps, first alignment", phase));
      shift_crossings();
      measure_latency($sformatf("phase %0d ps, second alignment", phase));
      note($sformatf("latency at phase %0d ps", phase));
    end

    foreach (latency_table[index]) $display("latency %s", latency_table[index]);
    $display("error events %0d, unclean crossings %0d", error_events, unclean);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "link receiver test failed");
    $finish;
  end

endmodule
