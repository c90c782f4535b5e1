module sey_aligner
  import sey_pkg::*;
#(
    parameter int Links = NumLinks
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
           sey_timing_if.unit        timing,
           sey_cfg_if.unit           cfg,
           sey_rx_if.aligner         rx,
           sey_aligned_if.src        aligned,
           sey_coord_if.aligner      coord,
           sey_inject_if.dst         inject,
           sey_align_stat_if.aligner stat,
    output logic                     ecc_single_o,
    output logic                     ecc_double_o,
    output logic                     link_error_o,
    output logic                     out_of_sync_o,
    output logic                     out_of_range_o,
    output logic                     timeout_o,
    output logic                     seu_o
);

  localparam int LinkW = $clog2(Links);
  localparam int TimerW = 16;
  localparam int IndexW = LinkW + 1;
  localparam int CountW = LinkW + 1;
  localparam int ExtentW = $clog2(AlignSpan);
  localparam int FillW = 7;
  // the dwell lets a restart request drop rx.locked before lock is judged
  localparam int LockDwell = 8;
  localparam int ThresholdW = 8;
  localparam logic [1:0] StateAligned = 2'd1;
  localparam logic [1:0] StateOutOfRange = 2'd2;

  typedef enum logic [2:0] {
    AlignWait      = 3'd0,
    AlignMeasure   = 3'd1,
    AlignScan      = 3'd2,
    AlignReference = 3'd3,
    AlignApply     = 3'd4,
    AlignAdmit     = 3'd5,
    AlignRunning   = 3'd6
  } align_fsm_e;

  typedef struct packed {
    align_fsm_e               fsm;
    logic [TimerW-1:0]        timer;
    logic [IndexW-1:0]        index;
    logic [CountW-1:0]        best_count;
    logic [LinkW-1:0]         best_link;
    logic [ExtentW-1:0]       best_extent;
    logic [BxW-1:0]           anchor;
    logic [BxW-1:0]           arrival_count;
    logic [BxW-1:0]           aligned_count;
    logic [DelayAddrW-1:0]    pointer;
    logic [GlobalOffsetW-1:0] offset;
    logic [BxW-1:0]           orbit;
    logic [AlignGuardW-1:0]   guard;
    logic [FillW-1:0]         fill;
    logic                     timeout;
    logic                     done;
    logic                     offset_changed;
    logic                     orbit_changed;
    logic                     discontinuity;
    logic                     started;
    logic [Links-1:0]         participating;
  } control_t;

  typedef struct packed {
    logic capture;
    logic realign;
    logic resync;
    logic restart;
    logic held;
    logic discontinuity;
  } pulse_t;

  localparam control_t ControlReset = '{
      fsm: AlignWait,
      timer: '0,
      index: '0,
      best_count: '0,
      best_link: '0,
      best_extent: '0,
      anchor: '0,
      arrival_count: '0,
      aligned_count: '0,
      pointer: '0,
      offset: '0,
      orbit: BxW'(OrbitDefault),
      guard: '0,
      fill: '0,
      timeout: 1'b0,
      done: 1'b0,
      offset_changed: 1'b0,
      orbit_changed: 1'b0,
      discontinuity: 1'b0,
      started: 1'b0,
      participating: '0
  };

  // Crossing schedule: the delay lines are written in the xing cycle, and every word
  // is checked and registered with its pattern word in the cycle after it. The row
  // goes out at the next xing, and waits through the third cycle of a stretched
  // crossing so that the latency buffer keeps its write in phase 0.
  pulse_t         pulse_q;
  pulse_t         pulse_d;
  control_t       control;
  control_t       next;
  logic     [2:0] mismatch;
  logic           tick;
  logic           write;
  logic           strobe;
  logic           realign_request;
  logic           resync_request;

  always_comb begin
    pulse_d.capture = timing.xing;
    pulse_d.restart = timing.rephase;
    pulse_d.held    = tick | (pulse_q.held & ~timing.xing);
    pulse_d.discontinuity = tick ? control.discontinuity : pulse_q.discontinuity;
    // a Resync comes in the tick cycle and acts from the next crossing
    pulse_d.resync  = timing.resync | (pulse_q.resync & ~tick);
    if (tick) begin
      pulse_d.realign = 1'b0;
    end else begin
      pulse_d.realign = pulse_q.realign | cfg.realign | timing.rephase;
    end
  end

  sey_tmr_reg #(
      .Width     ($bits(pulse_t)),
      .ResetValue('0)
  ) u_pulse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (pulse_d),
      .q_o       (pulse_q),
      .mismatch_o(mismatch[0])
  );

  assign tick            = pulse_q.capture;
  assign write           = timing.xing;
  assign strobe          = pulse_q.held & timing.xing;
  assign realign_request = pulse_q.realign | cfg.realign | timing.rephase;
  assign resync_request  = pulse_q.resync;

  // active configuration
  logic [       BxW-1:0] orbit_active;
  logic [       BxW-1:0] orbit_active_q;
  logic                  orbit_changed_q;
  logic [     Links-1:0] lane_enable;
  logic [ThresholdW-1:0] err_consecutive_q;
  logic [ThresholdW-1:0] err_in_span_q;
  logic [    TimerW-1:0] align_timeout_q;

  assign orbit_active = (cfg.orbit < BxW'(OrbitMin)) ? BxW'(OrbitMin) : cfg.orbit;

  // The thresholds and the timeout are registered to keep the configuration port
  // off the event pulse paths. A write takes effect in the first cycle of a
  // crossing and they are read only in its tick, so the copy is never stale there.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_consecutive_q <= ThresholdW'(1);
      err_in_span_q     <= ThresholdW'(1);
      align_timeout_q   <= '0;
    end else begin
      err_consecutive_q <= (cfg.err_consecutive == '0) ? ThresholdW'(1) : cfg.err_consecutive;
      err_in_span_q     <= (cfg.err_in_span == '0) ? ThresholdW'(1) : cfg.err_in_span;
      align_timeout_q   <= cfg.align_timeout;
    end
  end

  // The orbit with its change test and the link enables are copied in the same
  // way, through a voted register because an upset of one of them in the cycle
  // before a tick would start a realign-all or drop a link. A shadow apply also
  // takes effect in the first cycle of a crossing. The orbit taken at a tick is
  // the copy that the test saw, so a new orbit always starts a realign-all. A link
  // in PRBS mode is handled like a disabled link.
  typedef struct packed {
    logic [BxW-1:0]   orbit;
    logic             orbit_changed;
    logic [Links-1:0] enable;
  } settings_t;

  localparam settings_t SettingsReset = '{
      orbit: BxW'(OrbitDefault),
      orbit_changed: 1'b0,
      enable: '0
  };

  settings_t settings_d;
  settings_t settings_q;

  assign settings_d = '{
          orbit: orbit_active,
          orbit_changed: orbit_active != control.orbit,
          enable: cfg.link_enable[Links-1:0] & ~cfg.prbs_enable[Links-1:0]
      };

  sey_tmr_reg #(
      .Width     ($bits(settings_t)),
      .ResetValue(SettingsReset)
  ) u_settings (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (settings_d),
      .q_o       (settings_q),
      .mismatch_o(mismatch[2])
  );

  assign orbit_active_q  = settings_q.orbit;
  assign orbit_changed_q = settings_q.orbit_changed;
  assign lane_enable     = settings_q.enable;

  // lanes, their known arrivals and search errors for the bound checker only
  logic [Links-1:0]          lane_known;
  logic [Links-1:0]          lane_confirmed;
  logic [Links-1:0]          lane_search_errored;
  logic [Links-1:0][    1:0] lane_state;
  logic [Links-1:0][BxW-1:0] lane_arrival;
  logic [Links-1:0]          lane_errored;
  logic [Links-1:0]          lane_ecc_single;
  logic [Links-1:0]          lane_ecc_double;
  logic [Links-1:0]          lane_sync_loss;
  logic [Links-1:0]          lane_sync_cause;
  logic [Links-1:0]          lane_range_found;
  logic [Links-1:0]          lane_seu;
  logic [Links-1:0]          span;
  logic [  BxW-1:0]          orbit_last_q;
  logic                      realign_start;
  logic                      measure_start;
  logic                      measure_end;
  logic                      freeze;
  logic                      running;
  logic                      apply;
  logic                      admit;

  // The arrivals stay as they were at the start of the crossing that ends the
  // measurement, until the admission. The end term reaches the arrival enable of
  // every lane, but it comes from registered state only.
  assign running = control.fsm == AlignRunning;
  assign freeze = measure_end | (control.fsm == AlignScan) | (control.fsm == AlignReference) |
      (control.fsm == AlignApply) | (control.fsm == AlignAdmit);
  assign apply = (control.fsm == AlignApply) & ~realign_start;
  assign admit = (control.fsm == AlignAdmit) & ~realign_start;

  for (genvar link = 0; link < Links; link++) begin : g_link
    sey_aligner_lane u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .write_i          (write),
        .tick_i           (tick),
        .word_i           (rx.word[link]),
        .inject_i         (inject.replace[link]),
        .inject_word_i    (inject.row[link]),
        .enable_i         (lane_enable[link]),
        .participating_i  (control.participating[link]),
        .span_i           (span[link]),
        .orbit_i          (control.orbit),
        .orbit_last_i     (orbit_last_q),
        .arrival_count_i  (control.arrival_count),
        .aligned_count_i  (control.aligned_count),
        .reference_i      (control.anchor),
        .offset_i         (control.offset),
        .guard_i          (control.guard),
        .pointer_i        (control.pointer),
        .running_i        (running),
        .realign_i        (realign_start),
        .measure_i        (measure_start),
        .freeze_i         (freeze),
        .apply_i          (apply),
        .admit_i          (admit),
        .resync_i         (resync_request),
        .err_consecutive_i(err_consecutive_q),
        .err_in_span_i    (err_in_span_q),
        .counter_clear_i  (stat.counter_clear[link] | {AlignCountersPerLink{cfg.clear_counters}}),
        .word_o           (aligned.row[link]),
        .position_o       (coord.position[link]),
        .state_o          (lane_state[link]),
        .delay_o          (stat.delay[link]),
        .arrival_o        (lane_arrival[link]),
        .known_o          (lane_known[link]),
        .confirmed_o      (lane_confirmed[link]),
        .search_errored_o (lane_search_errored[link]),
        .errored_o        (lane_errored[link]),
        .ecc_single_o     (lane_ecc_single[link]),
        .ecc_double_o     (lane_ecc_double[link]),
        .sync_loss_o      (lane_sync_loss[link]),
        .sync_cause_o     (lane_sync_cause[link]),
        .range_found_o    (lane_range_found[link]),
        .counter_o        (stat.counter[link]),
        .seu_o            (lane_seu[link])
    );
  end

  // reference search over the recorded arrivals
  logic               load_span;
  logic [  LinkW-1:0] span_link;
  logic [ CountW-1:0] span_count;
  logic [ExtentW-1:0] span_extent;

  assign load_span = tick & (((control.fsm == AlignScan) & ~control.index[LinkW]) |
      (control.fsm == AlignReference));
  assign span_link = (control.fsm == AlignReference) ? control.best_link : control.index[LinkW-1:0];

  sey_aligner_span #(
      .Links(Links)
  ) u_span (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (load_span),
      .link_i         (span_link),
      .arrival_i      (lane_arrival),
      .participating_i(control.participating),
      .orbit_i        (control.orbit),
      .span_o         (span),
      .count_o        (span_count),
      .extent_o       (span_extent)
  );

  // arrival and aligned crossing counters
  logic [BxW-1:0] arrival_next;
  logic [  BxW:0] arrival_step;
  logic [BxW+1:0] aligned_raw;
  logic [BxW+1:0] aligned_once;
  logic [BxW-1:0] aligned_next;

  assign arrival_step = {1'b0, control.arrival_count} + (BxW + 1)'(1);
  assign arrival_next = (arrival_step >= {1'b0, control.orbit}) ? '0 : arrival_step[BxW-1:0];

  // the aligned counter of the next row: arrival - reference - offset, modulo the orbit
  assign aligned_raw = {2'b0, arrival_next} - {2'b0, control.anchor} - (BxW + 2)'(control.offset);
  assign aligned_once = aligned_raw[BxW+1] ? aligned_raw + {2'b0, control.orbit} : aligned_raw;
  assign aligned_next = aligned_once[BxW+1] ? BxW'(aligned_once + {2'b0, control.orbit}) :
      aligned_once[BxW-1:0];

  // reference from the best span
  logic [BxW-1:0] best_arrival;
  logic [  BxW:0] reference_raw;
  logic [BxW-1:0] reference_next;

  assign best_arrival = lane_arrival[control.best_link];
  assign reference_raw = {1'b0, best_arrival} + (BxW + 1)'(control.best_extent) +
      (BxW + 1)'(control.guard);
  assign reference_next = (reference_raw >= {1'b0, control.orbit}) ?
      BxW'(reference_raw - {1'b0, control.orbit}) : reference_raw[BxW-1:0];

  // sequencer
  logic [ Links-1:0] all_locked;
  logic [ Links-1:0] pending;
  logic [ Links-1:0] recorded;
  logic [TimerW-1:0] measure_limit;
  logic              timeout_event;
  logic [ LinkW-1:0] scanned_link;

  assign all_locked = rx.locked[Links-1:0] | ~lane_enable;
  assign pending = control.participating & lane_enable & ~lane_confirmed;
  assign recorded = control.participating & lane_enable & lane_confirmed;
  assign measure_limit = TimerW'({control.orbit, 1'b0});
  assign measure_end = (control.fsm == AlignMeasure) & (control.fill == '1) &
      ((pending == '0) | (control.timer > measure_limit));
  assign scanned_link = control.index[LinkW-1:0] - LinkW'(1);

  // a new orbit length invalidates every arrival, so it starts a realign-all
  assign realign_start = tick & (realign_request | orbit_changed_q);

  always_comb begin
    next                = control;
    measure_start       = 1'b0;
    timeout_event       = 1'b0;

    // every crossing
    next.arrival_count  = arrival_next;
    next.aligned_count  = aligned_next;
    next.pointer        = control.pointer + DelayAddrW'(1);
    next.fill           = (control.fill == '1) ? control.fill : control.fill + FillW'(1);
    next.orbit          = orbit_active_q;
    next.offset         = cfg.global_offset;
    next.offset_changed = cfg.global_offset != control.offset;
    next.orbit_changed  = orbit_changed_q;
    next.discontinuity  = control.offset_changed | control.orbit_changed;

    // the guard in force when a realign-all starts goes into its reference, and the
    // first tick after reset starts one
    next.started        = 1'b1;
    if (!control.started) begin
      next.guard = cfg.guard;
    end

    if (realign_start) begin
      next.fsm     = AlignWait;
      next.guard   = cfg.guard;
      next.timer   = '0;
      next.timeout = 1'b0;
      next.done    = 1'b0;
    end else begin
      case (control.fsm)
        AlignWait: begin
          if (control.timer != '1) begin
            next.timer = control.timer + TimerW'(1);
          end
          if (control.timer >= TimerW'(LockDwell) &&
              ((&all_locked) || control.timer >= align_timeout_q)) begin
            next.fsm           = AlignMeasure;
            next.timer         = '0;
            next.participating = rx.locked[Links-1:0] & lane_enable;
            next.timeout       = ~&all_locked;
            timeout_event      = ~&all_locked;
            measure_start      = 1'b1;
          end
        end

        // a confirmed arrival per locked link, or two orbits
        AlignMeasure: begin
          next.timer = control.timer + TimerW'(1);
          if (measure_end) begin
            next.participating = recorded;
            next.timer         = '0;
            next.index         = '0;
            next.best_count    = '0;
            next.best_link     = '0;
            next.best_extent   = '0;
            next.fsm           = (recorded == '0) ? AlignWait : AlignScan;
          end
        end

        // stage one loads link index, stage two judges link index - 1
        AlignScan: begin
          next.index = control.index + IndexW'(1);
          if (control.index != '0 && control.participating[scanned_link] &&
              span_count > control.best_count) begin
            next.best_count  = span_count;
            next.best_link   = scanned_link;
            next.best_extent = span_extent;
          end
          if (control.index[LinkW]) begin
            next.fsm = AlignReference;
          end
        end

        AlignReference: begin
          next.anchor = reference_next;
          next.fsm    = AlignApply;
        end

        AlignApply: begin
          next.fsm = AlignAdmit;
        end

        AlignAdmit: begin
          next.fsm           = AlignRunning;
          next.done          = 1'b1;
          next.discontinuity = 1'b1;
        end

        AlignRunning: begin
        end

        default: begin
          next.fsm = AlignWait;
        end
      endcase
    end
  end

  sey_tmr_reg #(
      .Width     ($bits(control_t)),
      .ResetValue(ControlReset)
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (tick),
      .d_i       (next),
      .q_o       (control),
      .mismatch_o(mismatch[1])
  );

  // The last crossing of the orbit is registered to take the decrement off the
  // lanes' check paths. The orbit changes only at a tick and is read at the
  // next one, at least two cycles later.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      orbit_last_q <= BxW'(OrbitDefault - 1);
    end else begin
      orbit_last_q <= control.orbit - BxW'(1);
    end
  end

  // crossing counter of the row that holds aligned crossing 0
  logic [  BxW:0] reference_bx_raw;
  logic [BxW-1:0] reference_bx_next;

  // the crossing counter is taken in the xing cycle, before a crossing-counter
  // reset of the same crossing has cleared it
  logic [BxW-1:0] bx_xing_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bx_xing_q <= '0;
    end else if (write) begin
      bx_xing_q <= timing.bx;
    end
  end

  assign reference_bx_raw = {1'b0, bx_xing_q} - {1'b0, control.aligned_count};
  assign reference_bx_next = reference_bx_raw[BxW] ?
      BxW'(reference_bx_raw + {1'b0, control.orbit}) : reference_bx_raw[BxW-1:0];

  // row markers travel with the row registered in the same tick
  logic [Links-1:0] row_out_of_sync_q;
  logic [  BxW-1:0] bx_q;
  logic [  BxW-1:0] reference_bx_q;

  // the mapping is taken from every row from the admitting tick on, so a
  // crossing-counter reset or an offset change shows with its first row
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_out_of_sync_q <= '0;
      bx_q              <= '0;
      reference_bx_q    <= '0;
    end else if (tick) begin
      row_out_of_sync_q <= lane_sync_loss & ~{Links{realign_start}};
      bx_q              <= bx_xing_q;
      if (running || admit) begin
        reference_bx_q <= reference_bx_next;
      end
    end
  end

  // the tables take the positions at the edge that loads the row
  assign coord.load = tick;

  assign aligned.strobe = strobe;
  assign aligned.bx = bx_q;
  assign aligned.discontinuity = strobe & pulse_q.discontinuity;
  assign aligned.out_of_sync[Links-1:0] = row_out_of_sync_q;

  assign rx.restart_req = {NumLinks{pulse_q.restart}};

  // status
  always_comb begin
    case (control.fsm)
      AlignWait:    stat.state = 2'd0;
      AlignRunning: stat.state = 2'd2;
      default:      stat.state = 2'd1;
    endcase
  end

  assign stat.timeout = control.timeout;
  assign stat.done = control.done;
  assign stat.reference_arrival = control.anchor;
  assign stat.reference_bx = reference_bx_q;

  for (genvar link = 0; link < Links; link++) begin : g_status
    assign stat.arrival[link]      = lane_arrival[link];
    assign stat.link_state[link]   = lane_state[link];
    assign stat.masked[link]       = lane_state[link] != StateAligned;
    assign stat.out_of_range[link] = lane_state[link] == StateOutOfRange;
  end

  // links left out of a reduced instance
  for (genvar link = Links; link < NumLinks; link++) begin : g_unused
    assign aligned.row[link]         = '{status: StatusMasked, stub: '0};
    assign aligned.out_of_sync[link] = 1'b0;
    assign coord.position[link]      = '0;
    assign stat.delay[link]          = '0;
    assign stat.arrival[link]        = '0;
    assign stat.link_state[link]     = '0;
    assign stat.masked[link]         = 1'b1;
    assign stat.out_of_range[link]   = 1'b0;
    assign stat.counter[link]        = '0;
  end

  // the link scan and the tree of maxima need a power of two
  if (Links != 2 ** LinkW) begin : g_links_check
    $error("sey_aligner: Links must be a power of two");
  end

  // event pulses, in the tick of the row they belong to
  assign ecc_single_o   = |lane_ecc_single;
  assign ecc_double_o   = |lane_ecc_double;
  assign out_of_sync_o  = (|lane_sync_loss) & ~realign_start;
  // an errored word is a link error by itself, so only the out-of-sync causes
  // without one join here, which keeps the error counts off this port path
  assign link_error_o   = (|lane_errored) | ((|lane_sync_cause) & ~realign_start);
  assign out_of_range_o = (|lane_range_found) & ~realign_start;
  assign timeout_o      = tick & timeout_event & ~realign_start;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seu_o <= 1'b0;
    end else begin
      seu_o <= (|mismatch) | (|lane_seu);
    end
  end

endmodule
