module tb_formal_readout;
  import sey_pkg::*;

  parameter int Credits = 4;

  // both harnesses track a limited history, so a run stays short
  localparam int Cycles = 480;
  localparam int Track = 32;
  localparam int MaxWindow = 2;
  localparam int ReadoutReaches = 12;
  localparam int EbufReaches = 8;
  localparam int MatcherReaches = 5;
  localparam int MatcherTrack = 16;
  localparam int QuietCrossings = 16;

  logic clk = 1'b0;

  always #6.25 clk = ~clk;

  // readout harness
  logic                               l1a;
  logic                               ecr;
  logic                               resync;
  aligned_word_t [               1:0] row;
  logic                               stale;
  logic                               desc_ready;
  logic                               item_ready;
  logic          [       WindowW-1:0] window_seed;
  logic          [               6:0] throttle_high_seed;
  logic          [               6:0] throttle_low_seed;
  logic          [               7:0] watch_seed;
  logic          [ReturnCreditsW-1:0] credits_back;
  logic          [   ReturnRunsW-1:0] runs_back;

  sey_readout_formal #(
      .Credits  (Credits),
      .MaxWindow(MaxWindow)
  ) u_readout (
      .clk_i             (clk),
      .l1a_in            (l1a),
      .ecr_in            (ecr),
      .resync_in         (resync),
      .row_in            (row),
      .stale_in          (stale),
      .desc_ready_in     (desc_ready),
      .item_ready_in     (item_ready),
      .window_seed       (window_seed),
      .throttle_high_seed(throttle_high_seed),
      .throttle_low_seed (throttle_low_seed),
      .watch_seed        (watch_seed),
      .credits_back_in   (credits_back),
      .runs_back_in      (runs_back)
  );

  // event buffer harness
  logic                         ebuf_row_write;
  status_e [               1:0] ebuf_status;
  logic                         ebuf_credit;
  logic                         ebuf_desc_write;
  logic                         ebuf_desc_run;
  logic    [       WindowW-1:0] ebuf_rows;
  logic    [     RingAddrW-1:0] ebuf_start;
  desc_t                        ebuf_desc_seed;
  logic                         ebuf_desc_ready;
  logic                         ebuf_item_ready;
  logic    [               6:0] ebuf_throttle_high_seed;
  logic    [               6:0] ebuf_throttle_low_seed;
  logic    [ReturnCreditsW-1:0] ebuf_credits_back;
  logic    [   ReturnRunsW-1:0] ebuf_runs_back;

  sey_ebuf_formal #(
      .Credits  (Credits),
      .MaxWindow(MaxWindow)
  ) u_ebuf (
      .clk_i             (clk),
      .row_write_in      (ebuf_row_write),
      .status_in         (ebuf_status),
      .credit_in         (ebuf_credit),
      .desc_write_in     (ebuf_desc_write),
      .desc_run_in       (ebuf_desc_run),
      .rows_in           (ebuf_rows),
      .start_in          (ebuf_start),
      .desc_seed         (ebuf_desc_seed),
      .desc_ready_in     (ebuf_desc_ready),
      .item_ready_in     (ebuf_item_ready),
      .throttle_high_seed(ebuf_throttle_high_seed),
      .throttle_low_seed (ebuf_throttle_low_seed),
      .credits_back_in   (ebuf_credits_back),
      .runs_back_in      (ebuf_runs_back)
  );

  // matcher harness
  logic                      matcher_l1a;
  logic                      matcher_ecr;
  logic                      matcher_resync;
  logic [ReturnCreditsW-1:0] matcher_credits_back;
  logic [   ReturnRunsW-1:0] matcher_runs_back;
  logic [       WindowW-1:0] matcher_window_seed;

  sey_matcher_formal #(
      .Credits  (Credits),
      .Runs     (Credits == 1 ? 1 : 2),
      .MaxWindow(MaxWindow),
      .Track    (MatcherTrack)
  ) u_matcher (
      .clk_i          (clk),
      .l1a_in         (matcher_l1a),
      .ecr_in         (matcher_ecr),
      .resync_in      (matcher_resync),
      .credits_back_in(matcher_credits_back),
      .runs_back_in   (matcher_runs_back),
      .window_seed    (matcher_window_seed)
  );

  // knobs, drawn once per seed
  int unsigned accept_percent;
  int unsigned command_percent;
  int unsigned stale_percent;
  int unsigned desc_ready_percent;
  int unsigned item_ready_percent;
  int unsigned row_write_percent;
  int unsigned credit_percent;
  int unsigned desc_write_percent;
  int unsigned run_percent;
  int unsigned ebuf_desc_ready_percent;
  int unsigned ebuf_item_ready_percent;
  int unsigned matcher_accept_percent;
  int unsigned matcher_back_percent;
  int unsigned back_percent;

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic aligned_word_t random_word();
    aligned_word_t word;
    word.status = status_e'($urandom_range(3));
    word.stub   = $urandom();
    return word;
  endfunction

  // reach counts
  int unsigned readout_hits[ReadoutReaches];
  int unsigned ebuf_hits[EbufReaches];
  int unsigned matcher_hits[MatcherReaches];

  always @(posedge clk) begin
    if (u_readout.rst_n) begin
      for (int index = 0; index < ReadoutReaches; index++) begin
        if (u_readout.reach[index]) readout_hits[index] <= readout_hits[index] + 1;
      end
    end
    if (u_ebuf.rst_n) begin
      for (int index = 0; index < EbufReaches; index++) begin
        if (u_ebuf.reach[index]) ebuf_hits[index] <= ebuf_hits[index] + 1;
      end
    end
    if (u_matcher.rst_n) begin
      for (int index = 0; index < MatcherReaches; index++) begin
        if (u_matcher.reach[index]) matcher_hits[index] <= matcher_hits[index] + 1;
      end
    end
  end

  // The watched crossing is steered into a window: an accept MatchOffsetK crossings ahead of it (or
  // one more, for the second row), after a quiet stretch that lets the credits come back. Its row
  // carries a stub on the second link and often a valid word on the first.
  logic [7:0] target;

  task automatic drive();
    logic [7:0] crossing;
    logic [7:0] ahead;

    crossing = u_readout.crossing_q;
    ahead = target - crossing;
    if (crossing == target) begin
      l1a = 8'(u_readout.accepts_q - u_readout.covered_q) < 8'(Track - 2);
    end else if (ahead <= 8'(QuietCrossings)) begin
      l1a = 1'b0;
    end else begin
      l1a = chance(accept_percent) && 8'(u_readout.accepts_q - u_readout.covered_q) < 8'(Track - 3);
    end
    ecr = chance(command_percent);
    resync = chance(command_percent);
    row = {random_word(), random_word()};
    if (crossing == watch_seed) begin
      row[1].status = chance(50) ? StatusValid : StatusErrored;
      if (chance(75)) row[0].status = StatusValid;
    end
    stale = chance(stale_percent);
    desc_ready = chance(desc_ready_percent);
    item_ready = chance(item_ready_percent);
    // the harnesses give back at most what their builder side has read
    credits_back = chance(back_percent) ? ReturnCreditsW'($urandom_range(3)) : '0;
    runs_back = chance(back_percent) ? ReturnRunsW'($urandom_range(2)) : '0;

    ebuf_row_write = chance(row_write_percent);
    ebuf_status = {status_e'($urandom_range(3)), status_e'($urandom_range(3))};
    ebuf_credit = chance(credit_percent);
    ebuf_desc_write = chance(desc_write_percent);
    ebuf_desc_run = chance(run_percent);
    ebuf_rows = WindowW'($urandom_range(MaxWindow, 1));
    ebuf_start = RingAddrW'($urandom());
    ebuf_desc_seed = desc_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    ebuf_desc_ready = chance(ebuf_desc_ready_percent);
    ebuf_item_ready = chance(ebuf_item_ready_percent);
    ebuf_credits_back = chance(back_percent) ? ReturnCreditsW'($urandom_range(3)) : '0;
    ebuf_runs_back = chance(back_percent) ? ReturnRunsW'($urandom_range(2)) : '0;

    matcher_l1a = chance(matcher_accept_percent) && u_matcher.outstanding < 8'(MatcherTrack - 3);
    matcher_ecr = chance(command_percent + 2);
    matcher_resync = chance(command_percent);
    matcher_credits_back = chance(matcher_back_percent) ? ReturnCreditsW'($urandom_range(2, 1)) :
        '0;
    matcher_runs_back = chance(matcher_back_percent) ? ReturnRunsW'($urandom_range(2, 1)) : '0;
  endtask

  initial begin
    accept_percent = $urandom_range(60, 10);
    command_percent = $urandom_range(4);
    stale_percent = $urandom_range(20);
    desc_ready_percent = $urandom_range(100, 30);
    item_ready_percent = $urandom_range(100, 30);
    row_write_percent = $urandom_range(100, 20);
    credit_percent = $urandom_range(80, 10);
    desc_write_percent = $urandom_range(80, 10);
    run_percent = $urandom_range(40);
    ebuf_desc_ready_percent = $urandom_range(100, 30);
    ebuf_item_ready_percent = $urandom_range(100, 30);
    matcher_accept_percent = $urandom_range(90, 20);
    matcher_back_percent = $urandom_range(40, 5);
    back_percent = $urandom_range(60, 10);

    // the harnesses take these in their reset cycle
    window_seed = WindowW'($urandom());
    throttle_high_seed = 7'($urandom());
    throttle_low_seed = 7'($urandom());
    // the watched crossing falls where the accepts are
    watch_seed = 8'($urandom_range(accept_percent < 16 ? 200 : 3000 / accept_percent, 24));
    target = watch_seed - 8'(MatchOffsetK) - 8'($urandom_range(1));
    ebuf_throttle_high_seed = 7'($urandom());
    ebuf_throttle_low_seed = 7'($urandom());
    matcher_window_seed = WindowW'($urandom());
    drive();

    $display("credits %0d, accepts %0d%%, item ready %0d%%, window %0d, watch %0d", Credits,
             accept_percent, item_ready_percent, window_seed, watch_seed);

    // every reach condition is named up front, so that one never hit shows even if a run stops
    for (int index = 0; index < ReadoutReaches; index++) begin
      $display("reach readout %0d hits 0", index);
    end
    for (int index = 0; index < EbufReaches; index++) begin
      $display("reach ebuf %0d hits 0", index);
    end
    for (int index = 0; index < MatcherReaches; index++) begin
      $display("reach matcher %0d hits 0", index);
    end
    repeat (Cycles) begin
      @(negedge clk);
      drive();
    end

    for (int index = 0; index < ReadoutReaches; index++) begin
      $display("reach readout %0d hits %0d", index, readout_hits[index]);
    end
    for (int index = 0; index < EbufReaches; index++) begin
      $display("reach ebuf %0d hits %0d", index, ebuf_hits[index]);
    end
    for (int index = 0; index < MatcherReaches; index++) begin
      $display("reach matcher %0d hits %0d", index, matcher_hits[index]);
    end
    $display("run done, accepts %0d", u_readout.accepts_q);
    $finish;
  end

  // watchdog
  initial begin
    #(20us);
    $fatal(1, "watchdog: run did not end");
  end

endmodule
