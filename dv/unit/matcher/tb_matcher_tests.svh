// test sequences of tb_matcher

// a new window size through the shadow path: Resync, then the first quiet crossing
task automatic change_window(int size, int quiet_percent);
  int saved;
  int waited;
  saved = accept_percent;
  window_shadow = size;
  pending_command = 2;
  wait_crossings(2);
  accept_percent = quiet_percent;
  waited = 0;
  while (int'(cfg.window) != size && waited < 10000) begin
    wait_crossings(1);
    waited++;
  end
  check(int'(cfg.window) == size, $sformatf("window size %0d applied", size));
  accept_percent = saved;
endtask

task automatic wait_run(int limit);
  int waited;
  waited = 0;
  while (!model.run_active && waited < limit) begin
    wait_crossings(1);
    waited++;
  end
endtask

// accepts in every crossing with overlapping windows of eight
task automatic test_consecutive();
  change_window(8, 0);
  accept_every = 1;
  wait_crossings(300);
  accept_every = 0;

  // zero suppression keeps up with a sink that is always ready
  check(item_beats * 100 >= item_cycles * 90, $sformatf(
        "items in %0d of %0d cycles", item_beats, item_cycles));
  repeat (30) begin
    wait_crossings($urandom_range(0, 30));
    accept_every = 1;
    wait_crossings($urandom_range(1, 12));
    accept_every = 0;
  end
  stretch_percent = 20;
  item_ready_percent = 70;
  repeat (20) begin
    wait_crossings($urandom_range(0, 20));
    accept_every = 1;
    wait_crossings($urandom_range(1, 16));
    accept_every = 0;
  end
endtask

// buffers full under backpressure while accepts continue
task automatic test_backpressure();
  accept_percent = 30;
  sink_stop = 1;
  wait_crossings(600);
  check(model.credits_used == WindowCredits, "every credit taken under backpressure");
  sink_stop = 0;
  desc_ready_percent = 30;
  item_ready_percent = 40;
  wait_crossings(1500);

  // fragments held behind slow outputs keep their credits after the reads
  return_delay_max = 120;
  desc_ready_percent = 100;
  item_ready_percent = 100;
  wait_crossings(1500);
  return_delay_max = 0;
  sink_stop = 1;
  stretch_percent = 10;
  wait_crossings(400);
  sink_stop = 0;
  wait_crossings(800);
endtask

// event-counter reset and Resync with events queued, windows open and runs active
task automatic test_resets();
  change_window(4, 0);
  accept_percent = 40;
  desc_ready_percent = 20;
  item_ready_percent = 30;
  repeat (40) begin
    wait_crossings($urandom_range(3, 40));
    pending_command = $urandom_range(1, 2);
  end

  // more resets than run entries during a full stall, so a run goes on through one
  sink_stop = 1;
  accept_percent = 60;
  wait_crossings(300);
  repeat (8) begin
    pending_command = $urandom_range(1, 2);
    wait_crossings($urandom_range(2, 10));
  end
  wait_crossings(100);
  sink_stop = 0;
  wait_crossings(300);

  // resets in consecutive crossings, each with an accept
  accept_every = 1;
  repeat (6) begin
    pending_command = $urandom_range(1, 2);
    wait_crossings(1);
  end
  accept_every = 0;
  wait_crossings(200);
  check(model.cover_run_continues > 0, "a run continued through a reset");
endtask

// a credit freed in the crossing where a window closes while a run is waiting
task automatic test_credit_close();
  int close;
  int first;
  change_window(3, 0);

  // the first window is read except its last item, which keeps its credit
  hold_last = 1;
  accept_requests = 1;
  wait_crossings(30);
  accept_every = 1;
  wait_run(500);
  check(model.run_active, "run started with every credit taken");
  first = model.run.first;
  close = first - 1 + MatchOffsetK + 3 - 1;
  release_crossing = close;
  wait_crossings(12);
  accept_every = 0;
  check(model.cover_credit_return_at_close > 0, "credit returned at a close during a run");
  check(model.cover_run_end_credit > 0, "run ended by the returned credit");
  wait_crossings(200);

  // the same with the run ended in a later crossing than the close
  hold_last = 1;
  desc_ready_percent = 100;
  wait_crossings(200);
  accept_every = 1;
  wait_run(500);
  first = model.run.first;
  release_crossing = first + 8;
  wait_crossings(20);
  accept_every = 0;
endtask

// sixty windows held, accepts go on, the output drains slowly
task automatic test_overload();
  accept_percent = 70;
  desc_ready_percent = 3;
  item_ready_percent = 15;
  wait_crossings(4000);
  check(model.cover_run_end_credit > 0, "runs ended by freed credits");
  accept_every = 1;
  wait_crossings(500);
endtask

// window size changes through Resync with accepts around it, and stale rows after each change
task automatic test_shadow();
  accept_percent = 50;
  stale_after_apply = 12;
  wait_crossings(50);
  change_window(8, 8);
  wait_crossings(100);
  accept_every = 1;
  wait_crossings(5);
  accept_every = 0;
  change_window(1, 5);
  wait_crossings(100);
  change_window(5, 10);
  wait_crossings(100);
  stretch_percent = 15;
  change_window(0, 10);
  wait_crossings(60);
  change_window(12, 10);
  wait_crossings(60);
  check(model.model_errors == 0, "no window straddles a change");
endtask

// single and double errors in one or both descriptor copies, and in the row ring
task automatic test_ecc();
  int first_row;
  int address;
  change_window(2, 0);
  sink_stop = 1;

  // sixty windows without overlap, then a run of four ended by an event-counter reset
  repeat (WindowCredits + 4) begin
    accept_requests = 1;
    wait_crossings(3);
  end
  pending_command = 1;
  wait_crossings(12);
  check(model.expected.size() == WindowCredits + 1, $sformatf(
        "descriptors written before the injection: %0d", model.expected.size()));

  @(negedge clk);
  // entry 2: single error in the first copy
  flip_desc(0, 2, 5);
  // entry 3: single error in the second copy
  flip_desc(1, 3, 70);
  // entry 4: double error in the first copy
  flip_desc(0, 4, 3);
  flip_desc(0, 4, 9);
  // entry 5: double errors in both copies
  flip_desc(0, 5, 1);
  flip_desc(0, 5, 2);
  flip_desc(1, 5, 60);
  flip_desc(1, 5, 61);
  // entry 6: double error in the second copy, single in the first
  flip_desc(1, 6, 64);
  flip_desc(1, 6, 100);
  flip_desc(0, 6, 7);
  // entry 7: double error in the upper half of the first copy
  flip_desc(0, 7, 80);
  flip_desc(0, 7, 81);
  // entry 60, the run: double errors in both copies
  flip_desc(0, WindowCredits, 20);
  flip_desc(0, WindowCredits, 30);
  flip_desc(1, WindowCredits, 90);
  flip_desc(1, WindowCredits, 91);
  model.expected[5].both_copies_bad = 1;
  model.expected[WindowCredits].both_copies_bad = 1;

  // ring: two check bits of link 5 in the first row of window 8, one data bit of link 0 in window 9
  first_row = model.expected[8].first;
  address = ring_address_of[first_row];
  flip_ring(address, 5 * EccWordW + AlignedW);
  flip_ring(address, 5 * EccWordW + AlignedW + 1);
  ring_double_links[first_row] = 1 << 5;
  first_row = model.expected[9].first;
  address = ring_address_of[first_row];
  flip_ring(address, 3);

  sink_stop = 0;
  drain();
  check(desc_errors_received == 2, $sformatf("descriptor errors %0d", desc_errors_received));
  check(ecc_single_count[1] == 3, $sformatf("descriptor single errors %0d", ecc_single_count[1]));
  check(ecc_double_count[1] == 5, $sformatf("descriptor double errors %0d", ecc_double_count[1]));
  check(ecc_single_count[0] == 1, $sformatf("ring single errors %0d", ecc_single_count[0]));
  check(ecc_double_count[0] == 1, $sformatf("ring double errors %0d", ecc_double_count[0]));

  // traffic goes on with every credit returned
  check(model.in_use() == 0, "every entry returned after the errors");
  accept_percent = 30;
  desc_ready_percent = 60;
  wait_crossings(300);

  upset_held_rows();
endtask

// single upsets of the raw row that the ring holds between the read and the decode
task automatic flip_held(int bit_index);
  logic [NumLinks*EccWordW-1:0] value;
  value = u_buffer.u_ring.held_code_q;
  value ^= ($bits(value))'(1) << bit_index;
  force u_buffer.u_ring.held_code_q = value;
  @(posedge clk);
  #1 release u_buffer.u_ring.held_code_q;
endtask

// each is corrected and counted once as a ring event when the row moves on
task automatic upset_held_rows();
  int singles;
  int upsets;
  drain();
  change_window(8, 0);
  drain();
  singles = ecc_single_count[0];
  upsets  = 0;
  repeat (8) begin
    item_ready_percent = 0;
    accept_requests = 1;
    wait_crossings(14);
    @(negedge clk);
    if (u_buffer.u_ring.read_q.held_valid) begin
      flip_held($urandom_range(NumLinks * EccWordW - 1));
      upsets++;
    end
    drain();
  end
  $display("held row: %0d single upsets, %0d ring single errors counted", upsets,
           ecc_single_count[0] - singles);
  check(upsets > 0, "raw rows held behind a stalled sink");
  check(ecc_single_count[0] - singles == upsets, $sformatf(
        "ring single errors %0d after %0d upsets of the held row",
        ecc_single_count[0] - singles,
        upsets
        ));
endtask

// everything at random, the knobs changing every few hundred crossings
task automatic test_random();
  repeat (16) begin
    return_delay_max = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 300);
    accept_percent = $urandom_range(2, 60);
    desc_ready_percent = $urandom_range(5, 100);
    item_ready_percent = $urandom_range(5, 100);
    stretch_percent = $urandom_range(0, 20);
    sink_stop = $urandom_range(9) == 0;
    repeat ($urandom_range(
        1, 4
    )) begin
      wait_crossings($urandom_range(20, 150));
      if ($urandom_range(3) == 0) pending_command = $urandom_range(1, 2);
      if ($urandom_range(5) == 0) begin
        accept_every = 1;
        wait_crossings($urandom_range(1, 10));
        accept_every = 0;
      end
    end
    if ($urandom_range(3) == 0) begin
      sink_stop = 0;
      desc_ready_percent = $urandom_range(50, 100);
      item_ready_percent = $urandom_range(50, 100);
      stale_after_apply = $urandom_range(0, 20);
      change_window($urandom_range(0, 10), 5);
    end
  end
endtask

// The count of the open run is moved to just below its largest value, in the design, its checker
// and the model, in a phase-1 cycle where all three agree. The event counter moves on with it.
task automatic move_run_count(int target);
  logic [127:0] value[3];
  int moved;
  do @(negedge clk); while (cycle_kind != CycleFirst);
  check(model.run_active && int'(u_matcher.u_runs.run_q.count) == model.run.count,
        "open run before the count is moved");
  moved = target - model.run.count;
  for (int copy = 0; copy < 3; copy++) begin
    value[copy] = 128'(u_matcher.u_runs.u_run.copy_q[copy]);
    value[copy][RunCountW-1:0] = RunCountW'(target);
  end
  force u_matcher.u_runs.u_run.copy_q[0] = value[0][$bits(u_matcher.u_runs.u_run.copy_q[0])-1:0];
  force u_matcher.u_runs.u_run.copy_q[1] = value[1][$bits(u_matcher.u_runs.u_run.copy_q[1])-1:0];
  force u_matcher.u_runs.u_run.copy_q[2] = value[2][$bits(u_matcher.u_runs.u_run.copy_q[2])-1:0];
  u_matcher.u_trigger_matcher_chk.group_q[u_matcher.u_trigger_matcher_chk.tail_q-1'b1].count =
      RunCountW'(target);
  model.run.count = target;
  evt_counter = (evt_counter + moved) % (1 << EvtW);
  accepts_added += moved;
  @(posedge clk);
  #1;
  release u_matcher.u_runs.u_run.copy_q[0];
  release u_matcher.u_runs.u_run.copy_q[1];
  release u_matcher.u_runs.u_run.copy_q[2];
endtask

// a run that reaches the largest count ends by itself, with and without a free run entry
task automatic test_run_full();
  change_window(2, 0);
  sink_stop = 1;
  accept_every = 1;
  wait_run(1000);
  wait_crossings(5);
  move_run_count(RunFull - 3);
  wait_crossings(20);
  check(model.cover_run_end_full == 1, "a full run ended with run entries free");

  // resets take every run entry, so the next full run stays open and stops counting
  repeat (3) begin
    pending_command = 1;
    wait_crossings(2);
  end
  wait_crossings(10);
  move_run_count(RunFull - 2);
  wait_crossings(20);
  check(model.unsent > 0, "accepts of a full run without a free entry not counted");
  accept_every = 0;
  sink_stop = 0;
  wait_crossings(200);
  accept_percent = 30;
  wait_crossings(400);
endtask

// one copy of a triplicated register upset for a cycle now and then, under traffic
`define TB_UPSET(path) \
  begin \
    upset_value = $bits(upset_value)'(path); \
    force path = $bits(path)'(~upset_value); \
    @(posedge clk); \
    #1 release path; \
  end

task automatic test_seu();
  logic [127:0] upset_value;
  accept_percent = 30;
  desc_ready_percent = 50;
  item_ready_percent = 60;
  // every register in turn, twice
  for (int upset = 0; upset < 18; upset++) begin
    wait_crossings($urandom_range(10, 40));
    @(negedge clk);
    case (upset % 9)
      0: `TB_UPSET(u_matcher.gen_slot[0].u_slot.copy_q[1])
      1: `TB_UPSET(u_matcher.u_write_address.copy_q[0])
      2: `TB_UPSET(u_matcher.u_runs.u_run.copy_q[2])
      3: `TB_UPSET(u_matcher.u_command.copy_q[1])
      4: `TB_UPSET(u_buffer.u_credit.copy_q[2])
      5: `TB_UPSET(u_buffer.u_desc_queue.u_queue.copy_q[0])
      6: `TB_UPSET(u_buffer.u_desc_queue.u_kind.copy_q[1])
      7: `TB_UPSET(u_buffer.u_ring.u_framing.copy_q[1])
      default: `TB_UPSET(u_buffer.u_ring.u_read.copy_q[2])
    endcase
    seu_upsets++;
    wait_crossings(4);
  end
endtask

`undef TB_UPSET

task automatic run_test(string name);
  case (name)
    "consecutive": test_consecutive();
    "backpressure": test_backpressure();
    "resets": test_resets();
    "credit_close": test_credit_close();
    "overload": test_overload();
    "shadow": test_shadow();
    "ecc": test_ecc();
    "random": test_random();
    "seu": test_seu();
    "run_full": test_run_full();
    default: check(0, {"unknown test ", name});
  endcase
endtask
