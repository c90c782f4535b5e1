module tb_slow_control;
  import sey_pkg::*;
  import tb_i2c_master_pkg::*;

  // register map helpers, written against the software header
  import "DPI-C" function int sey_reg_kind(input int addr);
  import "DPI-C" function int sey_reg_mapped(input int addr);
  import "DPI-C" function int unsigned sey_reg_reset(input int addr);
  import "DPI-C" function int unsigned sey_reg_rw_mask(input int addr);
  import "DPI-C" function int unsigned sey_device_address(input int pins);
  import "DPI-C" function int unsigned sey_effective_depth(input int unsigned value);
  import "DPI-C" function int unsigned sey_effective_window(input int unsigned value);
  import "DPI-C" function int unsigned sey_effective_orbit(input int unsigned value);
  import "DPI-C" function int unsigned sey_effective_offset(input int unsigned value);
  import "DPI-C" function int unsigned sey_effective_err_consecutive(input int unsigned value);
  import "DPI-C" function int unsigned sey_effective_err_in_span(input int unsigned value);
  import "DPI-C" function int unsigned sey_effective_order_slip(input int unsigned value);
  import "DPI-C" function int unsigned sey_effective_trunc(input int unsigned value);
  import "DPI-C" function int unsigned sey_pack_link_status(
    input int unsigned delay,
    input int unsigned state,
    input int unsigned arrival
  );
  import "DPI-C" function int unsigned sey_pack_align_status(
    input int unsigned state,
    input int unsigned timeout,
    input int unsigned done
  );
  import "DPI-C" function int unsigned sey_pack_align_reference(
    input int unsigned ref_value,
    input int unsigned bx
  );
  import "DPI-C" function int unsigned sey_pack_readout_status(
    input int unsigned in_use,
    input int unsigned throttle,
    input int unsigned quiet,
    input int unsigned playing
  );
  import "DPI-C" function int unsigned sey_pack_pattern_addr(
    input int unsigned link,
    input int unsigned word,
    input int unsigned auto_increment
  );
  import "DPI-C" function int unsigned sey_pack_coord_addr(
    input int unsigned table_index,
    input int unsigned entry,
    input int unsigned auto_increment
  );
  import "DPI-C" function int unsigned sey_pack_coord_status(
    input int unsigned latched,
    input int unsigned table_index,
    input int unsigned entry
  );
  import "DPI-C" function int unsigned sey_coord_read_error();
  import "DPI-C" function int sey_counter_rx(
    input int link,
    input int kind
  );
  import "DPI-C" function int sey_counter_align(
    input int link,
    input int kind
  );
  import "DPI-C" function int sey_counter_mon(input int event_index);
  import "DPI-C" function int sey_counter_prbs_error(input int link);
  import "DPI-C" function int sey_counter_prbs_lock_loss(input int link);
  import "DPI-C" function int unsigned sey_alarm_mask();
  import "DPI-C" function int unsigned sey_pack_spy_status(
    input int unsigned armed,
    input int unsigned triggered,
    input int unsigned done,
    input int unsigned bx
  );
  import "DPI-C" function int unsigned sey_pack_spy_addr(
    input int unsigned word,
    input int unsigned status,
    input int unsigned not_ready,
    input int unsigned read_error,
    input int unsigned auto_increment
  );
  import "DPI-C" function int unsigned sey_spy_depth();
  import "DPI-C" function int unsigned sey_spy_link(input int unsigned value);
  import "DPI-C" function int unsigned sey_spy_source(input int unsigned value);
  import "DPI-C" function int unsigned sey_spy_pretrigger(input int unsigned value);
  import "DPI-C" function int unsigned sey_align_guard(input int unsigned value);
  import "DPI-C" function int sey_num_counters();
  import "DPI-C" function int sey_counter_output_sent(input int output_index);
  import "DPI-C" function int sey_counter_output_dropped(input int output_index);
  import "DPI-C" function int unsigned sey_pack_output_status(
    input int unsigned words,
    input int unsigned credits,
    input int unsigned run_held,
    input int unsigned receiving,
    input int unsigned flush_pending,
    input int unsigned enabled
  );
  import "DPI-C" function int unsigned sey_flush_command(input int output_index);
  import "DPI-C" function int unsigned sey_alarm_for_event(input int event_index);
  import "DPI-C" function int unsigned sey_command_bits();
  import "DPI-C" function int unsigned sey_shadow_applied();
  import "DPI-C" function int unsigned sey_shadow_pending();

  localparam int KindRw = 2;

  localparam realtime SdaHoldMin = 300.0;
  localparam realtime SclFallDelay = 20.0;
  localparam longint unsigned WatchdogCycles = 64'd80_000_000;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #6.25 clk = !clk;

  // open-drain bus, with a glitch term for spike injection
  tb_i2c_bus_if bus ();
  tb_i2c_master master;
  logic dut_sda_oe;
  logic scl_line;
  logic sda_line;
  logic [2:0] dev_pins;

  // the target sees SCL fall late, as through a slow falling edge, so an SDA
  // change with zero hold reaches its input ahead of the SCL fall
  logic scl_low_seen;

  initial scl_low_seen = 1'b0;

  assign scl_line = !scl_low_seen ^ bus.scl_glitch;

  always @(bus.scl_low) begin
    if (bus.scl_low) begin
      #(SclFallDelay);
      scl_low_seen = bus.scl_low;
    end else begin
      scl_low_seen = 1'b0;
    end
  end
  assign bus.sda_clean = !(bus.sda_low || dut_sda_oe);
  assign sda_line = bus.sda_clean ^ bus.sda_glitch;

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

  logic control_seu;
  logic irq;

  sey_slow_control u_slow_control (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .i2c_scl_i     (scl_line),
      .i2c_sda_i     (sda_line),
      .i2c_sda_oe_o  (dut_sda_oe),
      .i2c_addr_i    (dev_pins),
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
      .seu_o         (control_seu)
  );

  sey_monitor u_monitor (
      .clk_i (clk),
      .rst_ni(rst_n),
      .mon   (mon),
      .irq_o (irq)
  );

  // crossing timing: phase 0 and phase 1, the crossing counted at phase 0
  logic phase_q;
  logic apply_shadow;
  longint unsigned cycle_count;
  int unsigned crossing;

  initial begin
    phase_q = 1'b0;
    cycle_count = 0;
    crossing = 0;
  end

  always @(posedge clk) begin
    phase_q <= !phase_q;
    cycle_count <= cycle_count + 1;
    if (phase_q) crossing <= crossing + 1;
  end

  always_comb begin
    timing.phase = phase_q;
    timing.xing = !phase_q;
    timing.bx = '0;
    timing.l1a = 1'b0;
    timing.evt = '0;
    timing.bc0 = 1'b0;
    timing.bcr = 1'b0;
    timing.ecr = 1'b0;
    timing.resync = 1'b0;
    timing.test_pulse = 1'b0;
    timing.rephase = 1'b0;
    timing.apply_shadow = apply_shadow;
  end

  always @(posedge clk) begin
    if (cycle_count > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle_count);
  end

  // unit stand-ins: counters and latched bits that honour the clear strobes
  logic [NumLinks-1:0][RxCountersPerLink-1:0][CounterW-1:0] rx_counter;
  logic [NumLinks-1:0][RxCountersPerLink-1:0] rx_latched;
  logic [NumLinks-1:0][AlignCountersPerLink-1:0][CounterW-1:0] align_counter;
  logic [NumMonEvents-1:0] tb_events;
  logic [NumLinks-1:0][CounterW-1:0] prbs_error_count;
  logic [NumLinks-1:0][CounterW-1:0] prbs_lock_loss_count;
  logic [OutputCounters-1:0][CounterW-1:0] output_count;

  always @(posedge clk) begin
    for (int link = 0; link < NumLinks; link++) begin
      if (prbs.error_clear[link]) prbs_error_count[link] <= '0;
      if (prbs.lock_loss_clear[link]) prbs_lock_loss_count[link] <= '0;
    end
    for (int index = 0; index < OutputCounters; index++) begin
      if (share_stat.counter_clear[index]) output_count[index] <= '0;
    end
  end

  always @(posedge clk) begin
    if ((|rx_mon.counter_clear) || (|rx_mon.latched_clear) || (|align_stat.counter_clear)) begin
      for (int link = 0; link < NumLinks; link++) begin
        for (int kind = 0; kind < RxCountersPerLink; kind++) begin
          if (rx_mon.counter_clear[link][kind]) rx_counter[link][kind] <= '0;
          if (rx_mon.latched_clear[link][kind]) rx_latched[link][kind] <= 1'b0;
        end
        for (int kind = 0; kind < AlignCountersPerLink; kind++) begin
          if (align_stat.counter_clear[link][kind]) align_counter[link][kind] <= '0;
        end
      end
    end
  end

  always_comb begin
    rx_mon.counter = rx_counter;
    rx_mon.latched = rx_latched;
    rx_mon.error_event = '0;
    align_stat.counter = align_counter;
    prbs.error_count = prbs_error_count;
    prbs.lock_loss_count = prbs_lock_loss_count;
    share_stat.counter = output_count;
    mon.event_pulse = tb_events;
    mon.event_pulse[MonSeu] = tb_events[MonSeu] | control_seu;
  end

  // pattern RAM stand-in, acknowledges after a random wait
  logic [StubW-1:0] pattern_memory[NumLinks][PatternDepth];
  int pattern_wait;
  int pattern_writes;

  initial begin
    pattern_access.ack = 1'b0;
    pattern_access.rdata = '0;
    pattern_access.rdata_error = 1'b0;
    pattern_wait = 0;
    pattern_writes = 0;
  end

  always @(posedge clk) begin
    pattern_access.ack <= 1'b0;
    if (pattern_access.req && !pattern_access.ack) begin
      if (pattern_wait == 0) begin
        pattern_access.ack <= 1'b1;
        if (pattern_access.we) begin
          pattern_memory[pattern_access.link][pattern_access.addr] <= pattern_access.wdata;
          pattern_writes <= pattern_writes + 1;
        end else begin
          pattern_access.rdata <= pattern_memory[pattern_access.link][pattern_access.addr];
        end
        pattern_wait <= $urandom_range(0, 3);
      end else begin
        pattern_wait <= pattern_wait - 1;
      end
    end
  end

  // coordinate table stand-in, acknowledges after a random wait, with a double error flag per
  // entry for the read-back and a status latch that the clear pulse empties
  logic [AngleW-1:0] coord_memory[NumLinks][CoordDepth];
  bit coord_memory_error[NumLinks][CoordDepth];
  int coord_wait;
  int coord_clears;
  int unsigned coord_clear_crossing;
  bit coord_clear_phase;
  bit coord_request_phase;
  logic coord_request_q;

  initial begin
    coord_access.ack = 1'b0;
    coord_access.rdata = '0;
    coord_access.rdata_error = 1'b0;
    coord_access.status_latched = 1'b0;
    coord_access.status_table = '0;
    coord_access.status_entry = '0;
    coord_wait = 0;
    coord_clears = 0;
    coord_request_q = 1'b0;
  end

  always @(posedge clk) begin
    coord_access.ack <= 1'b0;
    if (coord_access.req && !coord_access.ack) begin
      if (coord_wait == 0) begin
        coord_access.ack <= 1'b1;
        if (coord_access.we) begin
          coord_memory[coord_access.table_index][coord_access.entry] <= coord_access.wdata;
        end else begin
          coord_access.rdata <= coord_memory[coord_access.table_index][coord_access.entry];
          coord_access.rdata_error <=
              coord_memory_error[coord_access.table_index][coord_access.entry];
        end
        coord_wait <= $urandom_range(0, 3);
      end else begin
        coord_wait <= coord_wait - 1;
      end
    end
    if (coord_access.status_clear) coord_access.status_latched <= 1'b0;
  end

  always @(negedge clk) begin
    if (rst_n && coord_access.status_clear) begin
      coord_clears++;
      coord_clear_crossing = crossing;
      coord_clear_phase = phase_q;
    end
    if (rst_n && coord_access.req && !coord_request_q) coord_request_phase = phase_q;
    coord_request_q = rst_n && coord_access.req && !coord_access.ack;
  end

  // spy RAM stand-in: answers not ready at once while the capture runs, and
  // the stored word after a random wait once it is done
  aligned_word_t spy_memory[SpyDepth];
  logic spy_memory_error[SpyDepth];
  bit spy_ready;
  int spy_wait;
  int spy_reads;

  initial begin
    spy.ack = 1'b0;
    spy.rdata = '0;
    spy.rdata_error = 1'b0;
    spy.not_ready = 1'b0;
    spy_ready = 1'b0;
    spy_wait = 0;
    spy_reads = 0;
  end

  always @(posedge clk) begin
    spy.ack <= 1'b0;
    if (spy.req && !spy.ack) begin
      if (!spy_ready) begin
        spy.ack <= 1'b1;
        spy.not_ready <= 1'b1;
        spy.rdata <= aligned_word_t'($urandom());
        spy.rdata_error <= 1'($urandom());
      end else if (spy_wait == 0) begin
        spy.ack <= 1'b1;
        spy.not_ready <= 1'b0;
        spy.rdata <= spy_memory[spy.addr];
        spy.rdata_error <= spy_memory_error[spy.addr];
        spy_reads <= spy_reads + 1;
        spy_wait <= $urandom_range(0, 3);
      end else begin
        spy_wait <= spy_wait - 1;
      end
    end
  end

  // results
  bit quick;
  int passed;
  int failed;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0t] %s", $realtime, what);
    end
  endfunction

  // bus timing of the target: SDA moves only while SCL is low, at least
  // 300 ns after the controller pulled SCL low and within the data valid time
  realtime last_scl_fall;
  int dut_sda_moves;
  bit bus_checking;
  realtime sda_delay_min;
  realtime sda_delay_max;

  initial begin
    last_scl_fall = 0.0;
    dut_sda_moves = 0;
    bus_checking  = 1'b0;
    sda_delay_min = 1.0e9;
    sda_delay_max = 0.0;
  end

  always @(posedge bus.scl_low) last_scl_fall = $realtime;
  always @(bus.sda_clean) bus.last_sda_change = $realtime;

  always @(dut_sda_oe) begin
    if (rst_n && bus_checking) begin
      realtime since_fall;
      dut_sda_moves++;
      since_fall = $realtime - last_scl_fall;
      if (since_fall < sda_delay_min) sda_delay_min = since_fall;
      if (since_fall > sda_delay_max) sda_delay_max = since_fall;
      check(bus.scl_low, "target moved SDA while SCL released");
      if (since_fall < SdaHoldMin - 0.01 || since_fall > master.t_vd) begin
        check(1'b0, $sformatf("target SDA moved %0.1f ns after SCL fall", since_fall));
      end
    end
  end

  function automatic logic [7:0] device_byte(input bit read);
    return master.device_byte(read);
  endfunction

  task automatic reg_write(input logic [7:0] addr, input word_t value);
    words_t words;
    bit ok;
    words = '{default: '0};
    words[0] = value;
    master.write_words(addr, words, 1, ok);
    check(ok, $sformatf("write 0x%02h acknowledged", addr));
  endtask

  task automatic reg_read(input logic [7:0] addr, output word_t value);
    words_t words;
    bit ok;
    master.read_words(addr, 1, words, ok);
    check(ok, $sformatf("read 0x%02h acknowledged", addr));
    value = words[0];
  endtask

  task automatic expect_reg(input logic [7:0] addr, input word_t expected, input string what);
    word_t value;
    reg_read(addr, value);
    check(value == expected, $sformatf(
          "%s: 0x%02h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
  endtask

  task automatic settle();
    repeat (4) @(posedge clk);
  endtask

  // stand-in values
  task automatic stubs_reset();
    rx_counter = '0;
    rx_latched = '0;
    align_counter = '0;
    prbs_error_count = '0;
    prbs_lock_loss_count = '0;
    output_count = '0;
    share_stat.level = '0;
    share_stat.credits = '0;
    share_stat.run_held = '0;
    share_stat.receiving = '0;
    share_stat.flush_pending = '0;
    prbs.locked = '0;
    spy.armed = 1'b0;
    spy.triggered = 1'b0;
    spy.done = 1'b0;
    spy.trigger_bx = '0;
    tb_events = '0;
    apply_shadow = 1'b0;
    align_stat.state = '0;
    align_stat.timeout = 1'b0;
    align_stat.done = 1'b0;
    align_stat.reference_arrival = '0;
    align_stat.reference_bx = '0;
    align_stat.masked = '1;
    align_stat.out_of_range = '0;
    align_stat.delay = '0;
    align_stat.link_state = '0;
    align_stat.arrival = '0;
    coord_access.status_latched = 1'b0;
    coord_access.status_table = '0;
    coord_access.status_entry = '0;
    status.bx = '0;
    status.evt = '0;
    status.in_use = '0;
    status.throttle = 1'b0;
    status.pattern_playing = 1'b0;
    status.quiet = 1'b0;
  endtask

  task automatic core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    stubs_reset();
    @(negedge clk);
    rst_n = 1'b1;
    settle();
  endtask

  // commit and configuration change records
  int unsigned commit_crossing;
  bit commit_phase;
  int commit_count;
  int unsigned change_crossing;
  bit change_phase;
  realtime change_time;
  int change_count;
  logic [NumLinks-1:0] link_enable_seen;
  localparam int NumCommandBits = CmdBitFlushBase + NumOutputs;
  localparam int CrossingCycles = 2;

  int pulse_count[NumCommandBits];
  int unsigned pulse_crossing[NumCommandBits];
  bit pulse_phase[NumCommandBits];
  int clear_all_count;
  int latched_all_count;

  initial begin
    commit_count = 0;
    change_count = 0;
    clear_all_count = 0;
    latched_all_count = 0;
    link_enable_seen = '1;
  end

  always @(negedge clk) begin
    logic [NumCommandBits-1:0] pulses;
    if (rst_n) begin
      if (u_slow_control.u_target.write_o) begin
        commit_crossing = crossing;
        commit_phase = phase_q;
        commit_count++;
      end
      if (cfg.link_enable != link_enable_seen) begin
        change_crossing = crossing;
        change_phase = phase_q;
        change_time = $realtime;
        change_count++;
      end
      pulses = {
        cfg.output_flush[1],
        cfg.output_flush[0],
        cfg.spy_trigger,
        cfg.spy_arm,
        &rx_mon.latched_clear,
        cfg.clear_counters,
        cfg.pattern_stop,
        cfg.pattern_start,
        cfg.realign
      };
      for (int index = 0; index < NumCommandBits; index++) begin
        if (pulses[index]) begin
          pulse_count[index]++;
          pulse_crossing[index] = crossing;
          pulse_phase[index] = phase_q;
        end
      end
      if ((&rx_mon.counter_clear) && (&align_stat.counter_clear) && (&mon.counter_clear) &&
          (&prbs.error_clear) && (&prbs.lock_loss_clear) && (&share_stat.counter_clear)) begin
        clear_all_count++;
      end
      if (&rx_mon.latched_clear) latched_all_count++;
    end
    link_enable_seen = cfg.link_enable;
  end

  task automatic clear_pulse_records();
    for (int index = 0; index < NumCommandBits; index++) begin
      pulse_count[index] = 0;
      pulse_crossing[index] = 0;
      pulse_phase[index] = 1'b0;
    end
    clear_all_count   = 0;
    latched_all_count = 0;
  endtask

  // expected configuration seen by the units after a register write
  task automatic check_cfg(input logic [7:0] addr, input word_t value, input string what);
    unique case (addr)
      8'h02: check(cfg.link_enable == value[15:0], {what, ": link_enable"});
      8'h03: check(cfg.pattern_enable == value[15:0], {what, ": pattern_enable"});
      8'h08: begin
        check(32'(cfg.err_consecutive) == sey_effective_err_consecutive(value), {
              what, ": err_consecutive"});
        check(32'(cfg.err_in_span) == sey_effective_err_in_span(value), {what, ": err_in_span"});
      end
      8'h09: check(32'(cfg.order_slip) == sey_effective_order_slip(value), {what, ": order_slip"});
      8'h0A: check(32'(cfg.trunc_limit) == sey_effective_trunc(value), {what, ": trunc_limit"});
      8'h0B: begin
        check(cfg.throttle_high == value[6:0], {what, ": throttle_high"});
        check(cfg.throttle_low == value[14:8], {what, ": throttle_low"});
      end
      8'h0C: begin
        check(cfg.pattern_last == value[7:0], {what, ": pattern_last"});
        check(cfg.pattern_loop == value[8], {what, ": pattern_loop"});
        check(cfg.pattern_on_test_pulse == value[9], {what, ": pattern_on_test_pulse"});
      end
      8'h0D: check(cfg.align_timeout == value[15:0], {what, ": align_timeout"});
      8'h0E: check(32'(cfg.guard) == sey_align_guard(value), {what, ": guard"});
      8'h19: check(32'(mon.irq_mask) == (value & sey_alarm_mask()), {what, ": irq_mask"});
      8'h28: check(cfg.prbs_enable == value[15:0], {what, ": prbs_enable"});
      8'h30: check(cfg.coord_enable == value[15:0], {what, ": coord_enable"});
      8'h34: check(cfg.output_enable == value[1:0], {what, ": output_enable"});
      8'h2C: begin
        check(32'(cfg.spy_link) == sey_spy_link(value), {what, ": spy_link"});
        check(32'(cfg.spy_source) == sey_spy_source(value), {what, ": spy_source"});
        check(32'(cfg.spy_pretrigger) == sey_spy_pretrigger(value), {what, ": spy_pretrigger"});
      end
      default: ;
    endcase
  endtask

  task automatic check_active_shadow(input word_t depth, input word_t window, input word_t orbit,
                                     input word_t offset, input string what);
    check(32'(cfg.depth) == sey_effective_depth(depth), $sformatf("%s: depth %0d", what, cfg.depth
          ));
    check(32'(cfg.window) == sey_effective_window(window), $sformatf(
          "%s: window %0d", what, cfg.window));
    check(32'(cfg.orbit) == sey_effective_orbit(orbit), $sformatf("%s: orbit %0d", what, cfg.orbit
          ));
    check(32'(cfg.global_offset) == sey_effective_offset(offset), $sformatf(
          "%s: offset %0d", what, cfg.global_offset));
  endtask

  task automatic pulse_apply_shadow();
    @(negedge clk);
    apply_shadow = 1'b1;
    @(negedge clk);
    apply_shadow = 1'b0;
    settle();
  endtask

  // every mapped address, in the order of the map
  function automatic bit is_plain_rw(input int addr);
    return sey_reg_kind(addr) == KindRw && !(addr inside {32'h20, 32'h21, 32'h2E, 32'h31, 32'h32});
  endfunction

  task automatic test_reset_values(input string what);
    words_t words;
    bit ok;
    int ranges[8][2] = '{
        '{8'h00, 8'h0E},
        '{8'h10, 8'h1A},
        '{8'h20, 8'h24},
        '{8'h28, 8'h29},
        '{8'h2C, 8'h2F},
        '{8'h30, 8'h34},
        '{8'h36, 8'h37},
        '{8'h40, 8'h4F}
    };
    for (int range = 0; range < 8; range++) begin
      int first = ranges[range][0];
      int count = ranges[range][1] - ranges[range][0] + 1;
      master.read_words(8'(first), count, words, ok);
      check(ok, {what, ": burst read acknowledged"});
      for (int index = 0; index < count; index++) begin
        check(words[index] == sey_reg_reset(first + index), $sformatf(
              "%s: 0x%02h resets to 0x%08h, read 0x%08h",
              what,
              first + index,
              sey_reg_reset(
                  first + index
              ),
              words[index]
              ));
      end
    end
    master.read_words(8'h50, 16, words, ok);
    check(ok, {what, ": latched burst acknowledged"});
    for (int index = 0; index < 16; index++) begin
      check(words[index] == sey_reg_reset(8'h50 + index), $sformatf(
            "%s: latched %0d reset", what, index));
    end
  endtask

  task automatic test_read_write(input string what);
    word_t value;
    for (int addr = 0; addr <= 8'h34; addr++) begin
      if (is_plain_rw(addr)) begin
        value = $urandom();
        if (addr == 8'h0A && value[0]) value[7:0] = 8'd129 + 8'($urandom_range(0, 126));
        reg_write(8'(addr), value);
        settle();
        check_cfg(8'(addr), value, $sformatf("%s: 0x%02h", what, addr));
        expect_reg(8'(addr), value & sey_reg_rw_mask(addr), what);
      end
    end
    // read-only registers acknowledge writes and keep their value
    reg_write(8'h00, 32'hFFFF_FFFF);
    expect_reg(8'h00, sey_reg_reset(8'h00), {what, ": ID after write"});
    reg_write(8'h13, 32'h0000_0000);
    expect_reg(8'h13, 32'h0000_FFFF, {what, ": LINK_MASKED after write"});
  endtask

  task automatic test_burst(input string what);
    words_t written;
    words_t read_back;
    bit ok;
    int count;
    count = 8'h0D - 8'h02 + 1;
    for (int index = 0; index < count; index++) written[index] = $urandom();
    master.write_words(8'h02, written, count, ok);
    check(ok, {what, ": burst write acknowledged"});
    master.read_words(8'h02, count, read_back, ok);
    check(ok, {what, ": burst read acknowledged"});
    for (int index = 0; index < count; index++) begin
      check(read_back[index] == (written[index] & sey_reg_rw_mask(8'h02 + index)), $sformatf(
            "%s: burst 0x%02h", what, 8'h02 + index));
      if (sey_reg_kind(8'h02 + index) == KindRw) begin
        check_cfg(8'(8'h02 + index), written[index], {what, ": burst"});
      end
    end
    expect_reg(8'h10, sey_shadow_pending(), {what, ": burst leaves shadow pending"});
    pulse_apply_shadow();
    check_active_shadow(written[2], written[3], written[4], written[5], {what, ": burst apply"});
  endtask

  task automatic test_write_timing(input string what);
    word_t value;
    int commits;
    int changes;
    for (int trial = 0; trial < (quick ? 3 : 6); trial++) begin
      value = {16'h0, 16'($urandom())};
      if (value[15:0] == cfg.link_enable) value[0] = !value[0];
      commits = commit_count;
      changes = change_count;
      reg_write(8'h02, value);
      settle();
      check(commit_count == commits + 1, {what, ": one commit"});
      check(change_count == changes + 1, {what, ": one configuration change"});
      check(change_crossing == commit_crossing + 1 && change_phase == 1'b0, $sformatf(
            "%s: sampled in crossing %0d, effective in crossing %0d phase %0d",
            what,
            commit_crossing,
            change_crossing,
            change_phase
            ));
      check(change_time > master.last_data_rise && change_time - master.last_data_rise < 160.0,
            $sformatf(
            "%s: change %0.1f ns after the last data bit", what, change_time - master.last_data_rise
            ));
      check(cfg.link_enable == value[15:0], {what, ": link_enable value"});
    end
  endtask

  task automatic test_command(input string what);
    word_t bits;
    for (int trial = quick ? 5 : 0; trial < NumCommandBits + 2; trial++) begin
      if (trial < NumCommandBits) bits = 32'd1 << trial;
      else if (trial == NumCommandBits) bits = sey_command_bits();
      else bits = 32'hFFFF_FFFF;
      for (int link = 0; link < NumLinks; link++) begin
        rx_counter[link] = '1;
        rx_latched[link] = '1;
        align_counter[link] = '1;
      end
      clear_pulse_records();
      reg_write(8'h01, bits);
      settle();
      for (int index = 0; index < NumCommandBits; index++) begin
        if (bits[index]) begin
          check(
              pulse_count[index] == 1 && pulse_crossing[index] == commit_crossing + 1 &&
                    pulse_phase[index] == 1'b0,
              $sformatf("%s: command bit %0d pulses once at the next crossing", what, index));
        end else begin
          check(pulse_count[index] == 0, $sformatf("%s: command bit %0d quiet", what, index));
        end
      end
      check(clear_all_count == (bits[3] ? CrossingCycles : 0), $sformatf(
            "%s: clear all counters held for the crossing (%0d cycles)", what, clear_all_count));
      check(latched_all_count == (bits[4] ? 1 : 0), {what, ": clear latched strobes"});
      check((rx_counter == '0) == bits[3], {what, ": receiver counters cleared"});
      check((align_counter == '0) == bits[3], {what, ": aligner counters cleared"});
      check((rx_latched == '0) == bits[4], {what, ": latched statuses cleared"});
    end
    expect_reg(8'h01, 32'h0, {what, ": COMMAND reads 0"});
  endtask

  task automatic test_wrong_device(input string what);
    bit acked;
    int moves;
    word_t kept_value;
    logic [7:0] wrong;
    reg_read(8'h0D, kept_value);
    moves = dut_sda_moves;
    for (int trial = 0; trial < 3; trial++) begin
      wrong = (trial == 0) ? 8'h00 : {7'(sey_device_address(int'(dev_pins ^ 3'(trial)))), 1'b0};
      master.start();
      master.write_byte(wrong, acked);
      check(!acked, $sformatf("%s: device byte 0x%02h not acknowledged", what, wrong));
      master.write_byte(8'h0D, acked);
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        master.write_byte(8'h5A, acked);
        check(!acked, {what, ": data to another device not acknowledged"});
      end
      master.stop();
      master.start();
      master.write_byte(wrong | 8'h01, acked);
      check(!acked, {what, ": read of another device not acknowledged"});
      master.stop();
    end
    check(dut_sda_moves == moves, {what, ": SDA untouched for another device"});
    expect_reg(8'h0D, kept_value, {what, ": register kept"});
  endtask

  task automatic test_unmapped(input string what);
    logic [7:0] unmapped[14] = '{
        8'h0F,
        8'h1B,
        8'h1F,
        8'h25,
        8'h27,
        8'h2A,
        8'h2B,
        8'h35,
        8'h3F,
        8'h60,
        8'hA5,
        8'hFF,
        8'h26,
        8'h1C
    };
    bit acked;
    words_t words;
    bit ok;
    word_t value;
    for (int index = 0; index < (quick ? 3 : 14); index++) begin
      check(!sey_reg_mapped(int'(unmapped[index])), {what, ": address list unmapped"});
      master.start();
      master.write_byte(device_byte(1'b0), acked);
      check(acked, {what, ": device acknowledged"});
      master.write_byte(unmapped[index], acked);
      check(!acked, $sformatf("%s: register 0x%02h not acknowledged", what, unmapped[index]));
      master.restart();
      master.write_byte(device_byte(1'b1), acked);
      check(!acked, $sformatf("%s: read of 0x%02h not started", what, unmapped[index]));
      master.stop();
    end

    // auto-increment runs from the last configuration register into the hole after it
    words[0] = 32'h0000_1232;
    words[1] = 32'h0000_5678;
    master.write_words(8'h0E, words, 2, ok);
    check(!ok, {what, ": write into the unmapped register refused"});
    reg_read(8'h0E, value);
    check(value == (32'h0000_1232 & sey_reg_rw_mask(8'h0E)), {
          what, ": register before the hole written"});
    reg_write(8'h0E, 32'h0);

    // read bursts that run into the hole after a block and past the last link page
    master.read_words(8'h0E, 2, words, ok);
    check(ok && words[0] == 32'h0, {what, ": read before the hole"});
    check(words[1] == 32'hFFFF_FFFF, $sformatf("%s: read in the hole gives 0x%08h", what, words[1]
          ));
    master.read_words(8'h5F, 2, words, ok);
    check(ok && words[0] == 32'(rx_latched[NumLinks-1]), {what, ": last latched register"});
    check(words[1] == 32'hFFFF_FFFF, $sformatf("%s: read past the map gives 0x%08h", what, words[1]
          ));
  endtask

  task automatic test_abort(input string what);
    bit acked;
    word_t trunc_before;
    word_t value;
    words_t words;
    bit ok;
    reg_read(8'h0A, trunc_before);

    // stop after two data bytes
    master.start();
    master.write_byte(device_byte(1'b0), acked);
    master.write_byte(8'h0A, acked);
    master.write_byte(8'h11, acked);
    master.write_byte(8'h22, acked);
    check(acked, {what, ": partial bytes acknowledged"});
    master.stop();
    settle();
    expect_reg(8'h0A, trunc_before, {what, ": stop discards a partial register"});
    check(32'(cfg.trunc_limit) == sey_effective_trunc(trunc_before), {what, ": trunc kept"});

    // three bytes, then a repeated start into another write
    value = 32'h0000_A5C3;
    master.start();
    master.write_byte(device_byte(1'b0), acked);
    master.write_byte(8'h0A, acked);
    master.write_byte(8'h33, acked);
    master.write_byte(8'h44, acked);
    master.write_byte(8'h55, acked);
    master.restart();
    master.write_byte(device_byte(1'b0), acked);
    master.write_byte(8'h03, acked);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      master.write_byte(value[8*byte_index+:8], acked);
    end
    check(acked, {what, ": write after repeated start acknowledged"});
    master.stop();
    settle();
    expect_reg(8'h0A, trunc_before, {what, ": repeated start discards a partial register"});
    expect_reg(8'h03, value, {what, ": write after repeated start lands"});
    check(cfg.pattern_enable == value[15:0], {what, ": pattern_enable after repeated start"});

    // a burst stopped inside its second register
    master.start();
    master.write_byte(device_byte(1'b0), acked);
    master.write_byte(8'h02, acked);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      master.write_byte(8'h0F << byte_index, acked);
    end
    master.write_byte(8'h77, acked);
    master.write_byte(8'h66, acked);
    master.write_byte(8'h55, acked);
    master.stop();
    words[0] = 0;
    master.read_words(8'h02, 2, words, ok);
    check(ok && words[0] == 32'h0000_1E0F && words[1] == value, {
          what, ": burst stopped mid-register keeps the completed one only"});

    // write, repeated start, read in one transaction
    master.start();
    master.write_byte(device_byte(1'b0), acked);
    master.write_byte(8'h0D, acked);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      master.write_byte(8'h21 + 8'(byte_index), acked);
    end
    master.restart();
    master.write_byte(device_byte(1'b0), acked);
    master.write_byte(8'h0D, acked);
    master.restart();
    master.write_byte(device_byte(1'b1), acked);
    check(acked, {what, ": read after repeated starts acknowledged"});
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      logic [7:0] read_value;
      master.read_byte(byte_index != 3, read_value);
      value[8*byte_index+:8] = read_value;
    end
    master.stop();
    check(value == 32'h0000_2221, {what, ": write then read in one transaction"});
    reg_write(8'h0D, 32'h4000);
  endtask

  // a start whose SDA fall meets the first cycle out of reset
  task automatic test_reset_edge(input string what);
    words_t words;
    bit acked;
    bit ok;
    word_t value;
    for (int variant = 0; variant < 2; variant++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      stubs_reset();
      if (variant == 1) begin
        #1.0;
        bus.sda_low = 1'b1;
        @(negedge clk);
        rst_n = 1'b1;
      end else begin
        rst_n = 1'b1;
        #1.0;
        bus.sda_low = 1'b1;
      end
      #(master.t_hd_sta);
      bus.scl_low = 1'b1;
      value = 32'h0000_3C00 | 32'(variant);
      master.write_byte(device_byte(1'b0), acked);
      check(acked, $sformatf("%s: device acknowledged right after reset (%0d)", what, variant));
      master.write_byte(8'h02, acked);
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        master.write_byte(value[8*byte_index+:8], acked);
      end
      check(acked, {what, ": data acknowledged right after reset"});
      master.stop();
      settle();
      check(cfg.link_enable == value[15:0], {what, ": write right after reset lands"});
      master.read_words(8'h00, 1, words, ok);
      check(ok && words[0] == sey_reg_reset(8'h00), {what, ": ID after reset"});
    end

    // nothing is accepted while the core is held in reset
    @(negedge clk);
    rst_n = 1'b0;
    begin
      int moves = dut_sda_moves;
      master.start();
      master.write_byte(device_byte(1'b0), acked);
      check(!acked, {what, ": no acknowledge in reset"});
      master.stop();
      check(dut_sda_moves == moves, {what, ": SDA released in reset"});
      check(!dut_sda_oe, {what, ": SDA output low in reset"});
    end
    stubs_reset();
    @(negedge clk);
    rst_n = 1'b1;
    settle();
    expect_reg(8'h02, sey_reg_reset(8'h02), {what, ": reset value after reset"});
  endtask

  // single-copy upsets, forced for part of one cycle
  logic [NumLinks-1:0] upset_value;

  task automatic upset_link_enable(input int copy, input logic [15:0] value);
    @(negedge clk);
    upset_value = value;
    unique case (copy)
      0: force u_slow_control.u_regfile.u_link_enable.copy_q[0] = upset_value;
      1: force u_slow_control.u_regfile.u_link_enable.copy_q[1] = upset_value;
      default: force u_slow_control.u_regfile.u_link_enable.copy_q[2] = upset_value;
    endcase
    #5.0;
    unique case (copy)
      0: release u_slow_control.u_regfile.u_link_enable.copy_q[0];
      1: release u_slow_control.u_regfile.u_link_enable.copy_q[1];
      default: release u_slow_control.u_regfile.u_link_enable.copy_q[2];
    endcase
  endtask

  task automatic test_tmr(input string what);
    word_t seu_before;
    word_t value;
    logic [15:0] written;
    written = 16'hA55A;
    reg_write(8'h02, {16'h0, written});
    reg_write(8'h18, sey_alarm_mask());
    reg_read(8'h1A, seu_before);
    for (int copy = 0; copy < 3; copy++) begin
      upset_link_enable(copy, ~written);
      check(cfg.link_enable == written, {what, ": vote hides the upset"});
      @(negedge clk);
      check(cfg.link_enable == written, {what, ": vote after correction"});
      check(u_slow_control.u_regfile.u_link_enable.copy_q[copy] == written, $sformatf(
            "%s: copy %0d corrected", what, copy));
      settle();
    end
    expect_reg(8'h1A, seu_before + 3, {what, ": three upsets counted"});
    reg_read(8'h18, value);
    check(value[0], {what, ": SEU alarm set"});

    // upset a copy of the shadowed depth and of the pulse register
    @(negedge clk);
    force u_slow_control.u_regfile.u_shadow.u_depth_active.copy_q[1] = '0;
    force u_slow_control.u_regfile.u_pulse.copy_q[0] = '1;
    #5.0;
    release u_slow_control.u_regfile.u_shadow.u_depth_active.copy_q[1];
    release u_slow_control.u_regfile.u_pulse.copy_q[0];
    check(!cfg.realign && !cfg.clear_counters, {what, ": pulse copy upset gives no pulse"});
    check(cfg.depth >= LatencyAddrW'(DepthMin), {what, ": depth vote holds"});
    settle();
    expect_reg(8'h1A, seu_before + 4, {what, ": one upset cycle counted once"});

    // the target pointer and filter copies recover and the bus keeps working
    @(negedge clk);
    force u_slow_control.u_target.u_control.copy_q[2] = '0;
    #5.0;
    release u_slow_control.u_target.u_control.copy_q[2];
    @(negedge clk);
    force u_slow_control.u_target.u_scl_filter.u_state.copy_q[0] = '0;
    #5.0;
    release u_slow_control.u_target.u_scl_filter.u_state.copy_q[0];
    expect_reg(8'h02, {16'h0, written}, {what, ": bus works after target upsets"});
    expect_reg(8'h1A, seu_before + 6, {what, ": target upsets counted"});

    // a write in the cycle in which a copy is corrected wins
    fork
      reg_write(8'h02, 32'h0000_0FF0);
      begin
        @(negedge clk iff (u_slow_control.u_regfile.apply &&
                           u_slow_control.u_regfile.write_addr == 8'h02));
        force u_slow_control.u_regfile.u_link_enable.copy_q[1] = 16'h1234;
        #5.0;
        release u_slow_control.u_regfile.u_link_enable.copy_q[1];
      end
    join
    settle();
    check(cfg.link_enable == 16'h0FF0, {what, ": write wins over correction"});
    for (int copy = 0; copy < 3; copy++) begin
      check(u_slow_control.u_regfile.u_link_enable.copy_q[copy] == 16'h0FF0, $sformatf(
            "%s: copy %0d holds the write", what, copy));
    end
    reg_write(8'h18, sey_alarm_mask());
  endtask

  task automatic test_shadow(input string what);
    word_t depth;
    word_t window;
    word_t orbit;
    word_t offset;
    word_t status_value;
    pulse_apply_shadow();
    expect_reg(8'h10, sey_shadow_applied(), {what, ": applied after apply"});
    for (int trial = 0; trial < (quick ? 2 : 4); trial++) begin
      unique case (trial)
        0: begin
          depth  = 5;
          window = 0;
          orbit  = 100;
          offset = 17;
        end
        1: begin
          depth  = 1023;
          window = 12;
          orbit  = 4095;
          offset = 31;
        end
        2: begin
          depth  = 8;
          window = 8;
          orbit  = 128;
          offset = 0;
        end
        default: begin
          depth  = $urandom();
          window = $urandom();
          orbit  = $urandom();
          offset = $urandom();
        end
      endcase
      begin
        logic [LatencyAddrW-1:0] depth_before = cfg.depth;
        logic [WindowW-1:0] window_before = cfg.window;
        logic [BxW-1:0] orbit_before = cfg.orbit;
        logic [GlobalOffsetW-1:0] offset_before = cfg.global_offset;
        reg_write(8'h04, depth);
        expect_reg(8'h10, sey_shadow_pending(), {what, ": pending after a shadow write"});
        reg_write(8'h05, window);
        reg_write(8'h06, orbit);
        reg_write(8'h07, offset);
        check(
            cfg.depth == depth_before && cfg.window == window_before &&
                  cfg.orbit == orbit_before && cfg.global_offset == offset_before,
            {what, ": active values wait for apply"});
      end
      expect_reg(8'h04, depth & sey_reg_rw_mask(8'h04), {what, ": depth reads the shadow"});
      expect_reg(8'h05, window & sey_reg_rw_mask(8'h05), {what, ": window reads the shadow"});
      expect_reg(8'h06, orbit & sey_reg_rw_mask(8'h06), {what, ": orbit reads the shadow"});
      expect_reg(8'h07, offset & sey_reg_rw_mask(8'h07), {what, ": offset reads the shadow"});
      pulse_apply_shadow();
      check_active_shadow(depth, window, orbit, offset, $sformatf("%s: apply %0d", what, trial));
      expect_reg(8'h10, sey_shadow_applied(), {what, ": applied, not pending"});
    end

    // a shadow write landing in the apply cycle stays pending
    fork
      reg_write(8'h04, 32'd200);
      begin
        @(negedge clk iff u_slow_control.u_regfile.apply);
        apply_shadow = 1'b1;
        @(negedge clk);
        apply_shadow = 1'b0;
      end
    join
    settle();
    check(32'(cfg.depth) == sey_effective_depth(depth), {what, ": apply took the older shadow"});
    reg_read(8'h10, status_value);
    check(status_value == sey_shadow_pending(), {what, ": write in the apply cycle stays pending"});
    pulse_apply_shadow();
    check(cfg.depth == 10'd200, {what, ": pending write applied later"});
  endtask

  task automatic test_clamps(input string what);
    word_t values[9] = '{0, 1, 5, 127, 128, 129, 200, 255, 32'hFFFF_FF00};
    word_t value;
    for (int index = 0; index < 9; index++) begin
      reg_write(8'h0A, values[index]);
      settle();
      check(32'(cfg.trunc_limit) == sey_effective_trunc(values[index]), $sformatf(
            "%s: trunc %0d acts as %0d", what, values[index], cfg.trunc_limit));
    end
    reg_write(8'h08, 32'h0000_0000);
    settle();
    check_cfg(8'h08, 0, {what, ": zero error counts"});
    reg_write(8'h08, 32'h0000_00FF);
    settle();
    check_cfg(8'h08, 32'h0000_00FF, {what, ": zero span count"});
    reg_write(8'h09, 32'h0000_0010);
    settle();
    check_cfg(8'h09, 32'h0000_0010, {what, ": zero order slip"});
    value = 32'h0000_1008;
    reg_write(8'h08, value);
    reg_write(8'h09, 32'd4);
    reg_write(8'h0A, 32'd128);
  endtask

  task automatic test_pattern(input string what);
    word_t value;
    word_t words[4];
    int link;
    int word;
    link = $urandom_range(0, 15);
    word = $urandom_range(0, 200);
    for (int index = 0; index < 4; index++) words[index] = $urandom();

    // auto-incrementing download and readback within one link
    reg_write(8'h20, sey_pack_pattern_addr(link, word, 1));
    for (int index = 0; index < 4; index++) reg_write(8'h21, words[index]);
    settle();
    for (int index = 0; index < 4; index++) begin
      check(pattern_memory[link][word+index] == words[index], $sformatf(
            "%s: pattern word %0d written", what, index));
    end
    expect_reg(8'h20, sey_pack_pattern_addr(link, word + 4, 1), {what, ": address advanced"});
    reg_write(8'h20, sey_pack_pattern_addr(link, word, 1));
    for (int index = 0; index < 4; index++) begin
      expect_reg(8'h21, words[index], $sformatf("%s: pattern word %0d read", what, index));
    end

    // without auto-increment the address stays
    pattern_memory[link^1][word] = 32'hC0FF_EE00 ^ 32'(word);
    reg_write(8'h20, sey_pack_pattern_addr(link ^ 1, word, 0));
    expect_reg(8'h21, 32'hC0FF_EE00 ^ 32'(word), {what, ": fixed address read"});
    expect_reg(8'h21, 32'hC0FF_EE00 ^ 32'(word), {what, ": fixed address read again"});
    value = $urandom();
    reg_write(8'h21, value);
    settle();
    check(pattern_memory[link^1][word] == value, {what, ": fixed address write"});
    expect_reg(8'h20, sey_pack_pattern_addr(link ^ 1, word, 0), {what, ": address kept"});
    expect_reg(8'h21, value, {what, ": data register holds the write"});
  endtask

  task automatic test_coord(input string what);
    word_t values[6];
    word_t value;
    int table_index;
    int entry;
    int clears;
    table_index = $urandom_range(0, 14);
    for (int index = 0; index < 6; index++) values[index] = $urandom();

    // auto-incrementing download that carries from entry 255 into the next table
    reg_write(8'h31, sey_pack_coord_addr(table_index, 253, 1));
    check(coord_request_phase == 1'b0, {what, ": address read requested in the first cycle"});
    for (int index = 0; index < 6; index++) reg_write(8'h32, values[index]);
    settle();
    for (int index = 0; index < 6; index++) begin
      check(coord_memory[table_index+(253+index)/256][(253+index)%256] == values[index][11:0],
            $sformatf("%s: entry %0d written", what, index));
    end
    expect_reg(8'h31, sey_pack_coord_addr(table_index + 1, 3, 1), {
               what, ": address carried into the next table"});
    reg_write(8'h31, sey_pack_coord_addr(table_index, 253, 1));
    for (int index = 0; index < 6; index++) begin
      expect_reg(8'h32, values[index] & 32'hFFF, $sformatf("%s: entry %0d read", what, index));
    end

    // the last table wraps to the first
    reg_write(8'h31, sey_pack_coord_addr(15, 255, 1));
    reg_write(8'h32, values[0]);
    settle();
    check(coord_memory[15][255] == values[0][11:0], {what, ": last entry written"});
    expect_reg(8'h31, sey_pack_coord_addr(0, 0, 1), {what, ": address wraps to table 0"});

    // a double error read back sets bit 30, a data write clears it
    entry = $urandom_range(0, 255);
    coord_memory[table_index][entry] = 12'hA5C;
    coord_memory_error[table_index][entry] = 1'b1;
    reg_write(8'h31, sey_pack_coord_addr(table_index, entry, 0));
    expect_reg(8'h31, sey_pack_coord_addr(table_index, entry, 0) | sey_coord_read_error(), {
               what, ": double error flagged"});
    expect_reg(8'h32, 32'hA5C, {what, ": entry returned as stored"});
    coord_memory_error[table_index][entry] = 1'b0;
    value = $urandom();
    reg_write(8'h32, value);
    check(coord_request_phase == 1'b0, {what, ": write requested in the first cycle"});
    settle();
    check(coord_memory[table_index][entry] == value[11:0], {what, ": fixed address write"});
    expect_reg(8'h31, sey_pack_coord_addr(table_index, entry, 0), {
               what, ": data write clears the error flag"});
    expect_reg(8'h32, value & 32'hFFF, {what, ": data register holds the write"});

    // first uncorrectable entry, cleared only by a one in bit 31
    coord_access.status_table   = 4'(table_index);
    coord_access.status_entry   = 8'(entry);
    coord_access.status_latched = 1'b1;
    expect_reg(8'h33, sey_pack_coord_status(1, table_index, entry), {what, ": status latched"});
    clears = coord_clears;
    reg_write(8'h33, 32'h7FFF_FFFF);
    settle();
    check(coord_clears == clears, {what, ": zero in bit 31 leaves the status"});
    reg_write(8'h33, 32'h8000_0000);
    settle();
    check(coord_clears == clears + 1 && coord_clear_phase == 1'b0, {
          what, ": status clear pulsed once in the first cycle of a crossing"});
    expect_reg(8'h33, sey_pack_coord_status(0, 0, 0), {what, ": status cleared"});
  endtask

  task automatic test_counters(input string what);
    int indices  [22];
    int expected;

    // every counter from a known start
    reg_write(8'h01, 32'h8);
    for (int link = 0; link < NumLinks; link++) begin
      for (int kind = 0; kind < RxCountersPerLink; kind++) begin
        rx_counter[link][kind] = 16'(16'h1000 + 16'(sey_counter_rx(link, kind)));
      end
      for (int kind = 0; kind < AlignCountersPerLink; kind++) begin
        align_counter[link][kind] = 16'(16'h2000 + 16'(sey_counter_align(link, kind)));
      end
      prbs_error_count[link] = 16'(16'h3000 + 16'(sey_counter_prbs_error(link)));
      prbs_lock_loss_count[link] = 16'(16'h4000 + 16'(sey_counter_prbs_lock_loss(link)));
    end
    for (int output_index = 0; output_index < NumOutputs; output_index++) begin
      output_count[output_index] = 16'(16'h5000 + 16'(sey_counter_output_sent(output_index)));
      output_count[NumOutputs+output_index] =
          16'(16'h6000 + 16'(sey_counter_output_dropped(output_index)));
    end
    for (int pulse = 0; pulse < 5; pulse++) pulse_event(MonAccept);
    for (int pulse = 0; pulse < 2; pulse++) pulse_event(MonAlignTimeout);
    for (int pulse = 0; pulse < 3; pulse++) pulse_event(MonFramingUncorrectable);

    indices = '{
        0,
        5,
        6,
        95,
        96,
        99,
        159,
        160,
        173,
        189,
        194,
        199,
        200,
        215,
        216,
        231,
        232,
        233,
        234,
        235,
        236,
        255
    };
    for (int slot = 0; slot < 22; slot++) begin
      int index = indices[slot];
      expected = 0;
      if (index < 96) expected = 16'h1000 + index;
      else if (index < 160) expected = 16'h2000 + index;
      else if (index == sey_counter_mon(MonAccept)) expected = 5;
      else if (index == sey_counter_mon(MonAlignTimeout)) expected = 2;
      else if (index == sey_counter_mon(MonFramingUncorrectable)) expected = 3;
      for (int link = 0; link < NumLinks; link++) begin
        if (index == sey_counter_prbs_error(link)) expected = 16'h3000 + index;
        if (index == sey_counter_prbs_lock_loss(link)) expected = 16'h4000 + index;
      end
      for (int output_index = 0; output_index < NumOutputs; output_index++) begin
        if (index == sey_counter_output_sent(output_index)) expected = 16'h5000 + index;
        if (index == sey_counter_output_dropped(output_index)) expected = 16'h6000 + index;
      end
      reg_write(8'h22, 32'(index));
      expect_reg(8'h22, 32'(index), {what, ": select reads back"});
      expect_reg(8'h23, 32'(expected), $sformatf("%s: counter %0d", what, index));
    end
    reg_write(8'h22, 32'(sey_num_counters() + 1));
    expect_reg(8'h23, 32'h0, {what, ": index past the map reads 0"});

    // clear one, then all
    reg_write(8'h24, 32'(sey_counter_rx(7, 3)));
    settle();
    check(rx_counter[7][3] == '0 && rx_counter[7][2] != '0 && rx_counter[7][4] != '0, {
          what, ": one counter cleared"});
    reg_write(8'h24, 32'(sey_counter_align(15, 3)));
    reg_write(8'h24, 32'(sey_counter_mon(MonAccept)));
    settle();
    check(align_counter[15][3] == '0 && align_counter[15][2] != '0, {
          what, ": one aligner counter cleared"});
    reg_write(8'h22, 32'(sey_counter_mon(MonAccept)));
    expect_reg(8'h23, 32'h0, {what, ": monitor counter cleared"});
    reg_write(8'h22, 32'(sey_counter_mon(MonAlignTimeout)));
    expect_reg(8'h23, 32'h2, {what, ": neighbouring monitor counter kept"});
    reg_write(8'h24, 32'(sey_counter_prbs_error(9)));
    reg_write(8'h24, 32'(sey_counter_prbs_lock_loss(2)));
    reg_write(8'h24, 32'(sey_counter_output_dropped(1)));
    reg_write(8'h24, 32'd240);
    settle();
    check(
        output_count[NumOutputs+1] == '0 && output_count[NumOutputs] != '0 &&
          output_count[1] != '0 && output_count[0] != '0,
        {what, ": one output counter cleared"});
    check(
        prbs_error_count[9] == '0 && prbs_error_count[8] != '0 && prbs_error_count[10] != '0 &&
              prbs_lock_loss_count[9] != '0,
        {what, ": one PRBS error counter cleared"});
    check(
        prbs_lock_loss_count[2] == '0 && prbs_lock_loss_count[1] != '0 &&
              prbs_lock_loss_count[3] != '0 && prbs_error_count[2] != '0,
        {what, ": one PRBS lock-loss counter cleared"});
    check(prbs_lock_loss_count[15] != '0 && prbs_error_count[0] != '0, {
          what, ": clears outside the map touch nothing"});
    reg_write(8'h22, 32'(sey_counter_prbs_error(9)));
    expect_reg(8'h23, 32'h0, {what, ": cleared PRBS counter reads 0"});
    reg_write(8'h01, 32'h8);
    settle();
    check(rx_counter == '0 && align_counter == '0, {what, ": command clears every counter"});
    check(prbs_error_count == '0 && prbs_lock_loss_count == '0, {
          what, ": command clears the PRBS counters"});
    check(output_count == '0, {what, ": command clears the output counters"});
    expect_reg(8'h23, 32'h0, {what, ": command clears monitor counters"});
  endtask

  task automatic test_prbs(input string what);
    word_t value;
    prbs.locked = 16'($urandom());
    expect_reg(8'h29, 32'(prbs.locked), {what, ": PRBS_STATUS"});
    value = 32'(prbs.locked);
    reg_write(8'h29, ~value);
    expect_reg(8'h29, value, {what, ": PRBS_STATUS ignores a write"});
    prbs.locked = '0;
    reg_write(8'h28, 32'hFFFF_FFFF);
    settle();
    check(cfg.prbs_enable == '1, {what, ": every link in PRBS mode"});
    expect_reg(8'h28, sey_reg_rw_mask(8'h28), {what, ": PRBS_ENABLE unused bits read 0"});
    reg_write(8'h28, 32'h0);
    settle();
    check(cfg.prbs_enable == '0, {what, ": PRBS mode off"});
  endtask

  // expected SPY_ADDR after a read of word w that found the capture done
  function automatic word_t spy_addr_done(input int word, input bit auto_increment);
    return sey_pack_spy_addr(word, 32'(spy_memory[word].status), 0, 32'(spy_memory_error[word]),
                             32'(auto_increment));
  endfunction

  task automatic test_spy(input string what);
    int start;
    int reads;
    word_t value;

    // control and status
    reg_write(8'h2C, 32'hFFFF_FFFF);
    settle();
    check_cfg(8'h2C, 32'hFFFF_FFFF, {what, ": SPY_CONTROL all ones"});
    expect_reg(8'h2C, sey_reg_rw_mask(8'h2C), {what, ": SPY_CONTROL unused bits read 0"});
    reg_write(8'h2C, 32'h0);
    for (int trial = 0; trial < 4; trial++) begin
      spy.armed = 1'($urandom());
      spy.triggered = 1'($urandom());
      spy.done = 1'($urandom());
      spy.trigger_bx = 12'($urandom());
      expect_reg(8'h2D, sey_pack_spy_status(
                 32'(spy.armed), 32'(spy.triggered), 32'(spy.done), 32'(spy.trigger_bx)), {
                 what, ": SPY_STATUS"});
    end
    spy.armed = 1'b0;
    spy.triggered = 1'b0;
    spy.done = 1'b0;
    spy.trigger_bx = '0;

    for (int word = 0; word < SpyDepth; word++) begin
      spy_memory[word] = aligned_word_t'({$urandom(), $urandom()});
      spy_memory_error[word] = ($urandom_range(0, 3) == 0);
    end

    // a read while the capture runs answers not ready and leaves the memory alone
    spy_ready = 1'b0;
    reads = spy_reads;
    reg_write(8'h2E, 32'h0000_0005);
    expect_reg(8'h2E, sey_pack_spy_addr(5, 0, 1, 0, 0), {what, ": not ready"});
    expect_reg(8'h2F, 32'h0, {what, ": SPY_DATA reads 0 while not ready"});
    check(spy_reads == reads, {what, ": no memory read while not ready"});

    // auto-increment wraps from the last word to the first
    spy_ready = 1'b1;
    start = int'(sey_spy_depth()) - 3;
    reg_write(8'h2E, 32'h8000_0000 | 32'(start));
    for (int step = 0; step < 6; step++) begin
      int word = (start + step) % SpyDepth;
      expect_reg(8'h2E, spy_addr_done(word, 1'b1), $sformatf("%s: SPY_ADDR at word %0d", what, word
                 ));
      expect_reg(8'h2F, spy_memory[word].stub, $sformatf("%s: SPY_DATA word %0d", what, word));
    end
    settle();
    check(spy_reads == reads + 7, $sformatf(
          "%s: one memory read per address write and per data read (%0d)", what, spy_reads - reads
          ));

    // a fixed address reads the same word again
    reg_write(8'h2E, 32'h7FFF_FF00 | 32'd17);
    for (int step = 0; step < 2; step++) begin
      expect_reg(8'h2F, spy_memory[17].stub, {what, ": fixed address read"});
      expect_reg(8'h2E, spy_addr_done(17, 1'b0), {what, ": fixed address kept"});
    end
    reg_write(8'h2F, 32'h1234_5678);
    expect_reg(8'h2F, spy_memory[17].stub, {what, ": SPY_DATA ignores a write"});

    // not ready again after a new arm
    spy_ready = 1'b0;
    reg_write(8'h2E, 32'h8000_0000 | 32'd40);
    expect_reg(8'h2F, 32'h0, {what, ": not ready after a new arm"});
    expect_reg(8'h2E, sey_pack_spy_addr(41, 0, 1, 0, 1), {what, ": not ready moves the address"});
    reg_write(8'h2E, 32'h0);
  endtask

  task automatic test_latched(input string what);
    logic [5:0] bits;
    word_t value;
    for (int link = 0; link < NumLinks; link++) rx_latched[link] = 6'($urandom());
    for (int link = 0; link < NumLinks; link += 5) begin
      expect_reg(8'(8'h50 + link), 32'(rx_latched[link]), $sformatf("%s: latched %0d", what, link));
      bits  = 6'($urandom());
      value = 32'(rx_latched[link] & ~bits);
      reg_write(8'(8'h50 + link), {26'h3FF_FFFF, bits});
      settle();
      expect_reg(8'(8'h50 + link), value, $sformatf("%s: latched %0d after W1C", what, link));
    end
    reg_write(8'h01, 32'h10);
    settle();
    check(rx_latched == '0, {what, ": command clears every latched status"});
  endtask

  task automatic test_status(input string what);
    word_t enable_written;
    align_stat.state = 2'($urandom());
    align_stat.timeout = 1'($urandom());
    align_stat.done = 1'($urandom());
    align_stat.reference_arrival = 12'($urandom());
    align_stat.reference_bx = 12'($urandom());
    align_stat.masked = 16'($urandom());
    align_stat.out_of_range = 16'($urandom());
    for (int link = 0; link < NumLinks; link++) begin
      align_stat.delay[link] = 7'($urandom());
      align_stat.link_state[link] = 2'($urandom());
      align_stat.arrival[link] = 12'($urandom());
    end
    status.bx = 12'($urandom());
    status.evt = 24'($urandom());
    status.in_use = 7'($urandom());
    status.throttle = 1'($urandom());
    status.quiet = 1'($urandom());
    status.pattern_playing = 1'($urandom());
    expect_reg(8'h11, sey_pack_align_status(
               32'(align_stat.state), 32'(align_stat.timeout), 32'(align_stat.done)), {
               what, ": ALIGN_STATUS"});
    expect_reg(8'h12, sey_pack_align_reference(
               32'(align_stat.reference_arrival), 32'(align_stat.reference_bx)), {
               what, ": ALIGN_REFERENCE"});
    expect_reg(8'h13, 32'(align_stat.masked), {what, ": LINK_MASKED"});
    expect_reg(8'h14, 32'(align_stat.out_of_range), {what, ": LINK_OUT_OF_RANGE"});
    expect_reg(8'h15, 32'(status.bx), {what, ": CROSSING"});
    expect_reg(8'h16, 32'(status.evt), {what, ": EVENT_COUNTER"});
    expect_reg(
        8'h17, sey_pack_readout_status(
        32'(status.in_use), 32'(status.throttle), 32'(status.quiet), 32'(status.pattern_playing)), {
        what, ": READOUT_STATUS"});
    for (int output_index = 0; output_index < NumOutputs; output_index++) begin
      share_stat.level[output_index] = 10'($urandom());
      share_stat.credits[output_index] = 5'($urandom());
      share_stat.run_held[output_index] = 1'($urandom());
      share_stat.receiving[output_index] = 1'($urandom());
      share_stat.flush_pending[output_index] = 1'($urandom());
    end
    enable_written = $urandom();
    reg_write(8'h34, enable_written);
    settle();
    for (int output_index = 0; output_index < NumOutputs; output_index++) begin
      expect_reg(8'(8'h36 + output_index), sey_pack_output_status(
                 32'(share_stat.level[output_index]),
                 32'(share_stat.credits[output_index]),
                 32'(share_stat.run_held[output_index]),
                 32'(share_stat.receiving[output_index]),
                 32'(share_stat.flush_pending[output_index]),
                 32'(enable_written[output_index])
                 ), $sformatf("%s: OUTPUT_STATUS %0d", what, output_index));
    end
    for (int link = 0; link < NumLinks; link += 3) begin
      expect_reg(8'(8'h40 + link), sey_pack_link_status(
                 32'(align_stat.delay[link]),
                 32'(align_stat.link_state[link]),
                 32'(align_stat.arrival[link])
                 ), $sformatf("%s: LINK_STATUS %0d", what, link));
    end
  endtask

  task automatic pulse_event(input int event_index);
    @(negedge clk);
    tb_events[event_index] = 1'b1;
    @(negedge clk);
    tb_events[event_index] = 1'b0;
  endtask

  task automatic test_alarms(input string what);
    word_t value;
    reg_write(8'h19, sey_alarm_mask());
    reg_write(8'h18, sey_alarm_mask());
    expect_reg(8'h18, 32'h0, {what, ": alarms clear"});
    for (int event_index = 0; event_index < NumMonEvents; event_index++) begin
      if (quick && !(event_index inside {MonSeu, MonEccBase + 2 * MemRing + 1, MonAccept,
                                          MonThrottle, MonStrobeMisplaced, MonOutOfRange,
                                          MonPrbsLockLoss})) begin
        continue;
      end
      pulse_event(event_index);
      settle();
      expect_reg(8'h18, sey_alarm_for_event(event_index), $sformatf(
                 "%s: event %0d raises its alarm", what, event_index));
      check(!irq, {what, ": masked alarm keeps irq low"});
      reg_write(8'h18, sey_alarm_mask());
    end

    // masking and irq
    pulse_event(MonFcmdDouble);
    pulse_event(MonLost);
    settle();
    check(!irq, {what, ": all masked"});
    reg_write(8'h19, sey_alarm_mask() & ~sey_alarm_for_event(MonLost));
    settle();
    check(irq, {what, ": unmasked alarm raises irq"});
    reg_write(8'h18, sey_alarm_for_event(MonFcmdDouble));
    settle();
    check(irq, {what, ": clearing another alarm keeps irq"});
    expect_reg(8'h18, sey_alarm_for_event(MonLost), {what, ": W1C clears only its bit"});
    reg_write(8'h18, sey_alarm_for_event(MonLost));
    settle();
    check(!irq, {what, ": W1C drops irq"});

    // a source in the clear cycle wins
    fork
      reg_write(8'h18, sey_alarm_for_event(MonLost));
      begin
        @(negedge clk iff (mon.alarm_clear != '0));
        tb_events[MonLost] = 1'b1;
        @(negedge clk);
        tb_events[MonLost] = 1'b0;
      end
    join
    settle();
    expect_reg(8'h18, sey_alarm_for_event(MonLost), {what, ": source beats W1C"});
    check(irq, {what, ": irq stays with the source"});
    reg_write(8'h18, sey_alarm_mask());
    reg_write(8'h19, sey_alarm_mask());
    settle();
    check(!irq, {what, ": irq low at the end"});
  endtask

  // spikes shorter than 50 ns on both lines during transfers
  task automatic test_spikes(input string what);
    word_t value;
    master.spikes_on = 1'b1;
    for (int trial = 0; trial < (quick ? 2 : 4); trial++) begin
      value = $urandom();
      reg_write(8'h0D, value);
      expect_reg(8'h0D, value & 32'hFFFF, {what, ": transfer through spikes"});
    end
    master.spikes_on = 1'b0;
    reg_write(8'h0D, 32'h4000);
  endtask

  // monitor counter limits, independent of the bus rate
  task automatic test_monitor_counters(input string what);
    reg_write(8'h01, 32'h8);
    settle();
    @(negedge clk);
    tb_events[MonFragment] = 1'b1;
    repeat (65540) @(negedge clk);
    tb_events[MonFragment] = 1'b0;
    settle();
    check(mon.counter[MonFragment] == 16'hFFFF, {what, ": counter saturates"});
    reg_write(8'h22, 32'(sey_counter_mon(MonFragment)));
    expect_reg(8'h23, 32'hFFFF, {what, ": saturated counter read"});

    // clear and increment in one cycle
    fork
      reg_write(8'h24, 32'(sey_counter_mon(MonFragment)));
      begin
        @(negedge clk iff mon.counter_clear[MonFragment]);
        tb_events[MonFragment] = 1'b1;
        @(negedge clk);
        tb_events[MonFragment] = 1'b0;
      end
    join
    settle();
    check(mon.counter[MonFragment] == 16'h0, {what, ": clear wins over increment"});

    // an event in the last cycle of the clear's crossing is not counted either
    pulse_event(MonFragment);
    fork
      reg_write(8'h24, 32'(sey_counter_mon(MonFragment)));
      begin
        @(negedge clk iff mon.counter_clear[MonFragment]);
        @(negedge clk);
        tb_events[MonFragment] = 1'b1;
        @(negedge clk);
        tb_events[MonFragment] = 1'b0;
      end
    join
    settle();
    check(mon.counter[MonFragment] == 16'h0, {what, ": clear holds to the end of its crossing"});
    pulse_event(MonFragment);
    settle();
    check(mon.counter[MonFragment] == 16'h1, {what, ": counts again after clear"});
  endtask

  // the slower rates repeat the bus-level tests and leave out the register
  // contents that fast-mode plus already covers
  task automatic run_rate(input int rate, input string name, input bit quick_run);
    quick = quick_run;
    master.set_rate(rate);
    master.device = 7'(sey_device_address(int'(dev_pins)));
    master.setup_errors = 0;
    sda_delay_min = 1.0e9;
    sda_delay_max = 0.0;
    core_reset();
    test_reset_values(name);
    test_read_write(name);
    test_burst(name);
    test_write_timing(name);
    test_command(name);
    test_wrong_device(name);
    test_unmapped(name);
    test_abort(name);
    test_reset_edge(name);
    test_tmr(name);
    test_shadow(name);
    if (!quick) begin
      test_clamps(name);
      test_pattern(name);
      test_counters(name);
      test_latched(name);
      test_status(name);
      test_prbs(name);
      test_spy(name);
      test_coord(name);
    end
    test_alarms(name);
    test_spikes(name);
    check(master.setup_errors == 0, {name, ": SDA setup before every SCL rise"});
    $display("%s: target SDA moved %0.1f to %0.1f ns after SCL fall", name, sda_delay_min,
             sda_delay_max);
    $display("%s done: %0d passed, %0d failed so far", name, passed, failed);
  endtask

  localparam int PassRate[3] = '{RateFastPlus, RateFast, RateStandard};
  localparam logic [2:0] PassPins[3] = '{3'b101, 3'b010, 3'b000};
  string pass_name[3] = '{"fast-mode plus", "fast mode", "standard mode"};
  int pass_rate[3] = PassRate;
  logic [2:0] pass_pins[3] = PassPins;

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    bus.scl_low = 1'b0;
    bus.sda_low = 1'b0;
    bus.scl_glitch = 1'b0;
    bus.sda_glitch = 1'b0;
    dev_pins = 3'b101;
    master = new(bus);
    stubs_reset();
    for (int link = 0; link < NumLinks; link++) begin
      for (int word = 0; word < PatternDepth; word++) begin
        pattern_memory[link][word] = $urandom();
      end
    end
    #3.1;
    bus_checking = 1'b1;

    // one call site, so that the tests are compiled once rather than once per rate
    for (int pass = 0; pass < 3; pass++) begin
      if (pass > 0 && $test$plusargs("fast_plus_only")) break;
      dev_pins = pass_pins[pass];
      run_rate(pass_rate[pass], pass_name[pass], pass > 0);
      if (pass == 0) test_monitor_counters("monitor");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "slow control test failed");
    $finish;
  end

endmodule
