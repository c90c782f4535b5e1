  // random traffic of credit fragments and runs
  function automatic void send_mix(int count, int run_percent);
    for (int index = 0; index < count; index++) begin
      if (chance(run_percent)) send_run($urandom_range(5, 1));
      else send(ReturnCredit, random_length());
    end
  endfunction

  task automatic case_first_after_reset();
    begin_case();
    reset_noise = 1'b1;
    ready_mode[0] = ReadyRandom;
    ready_mode[1] = ReadyRandom;
    ready_percent[0] = 50;
    ready_percent[1] = 50;
    send(ReturnCredit, 12);
    core_reset(ResetCycles + 8);
    ready_mode[0] = ReadyHigh;
    ready_mode[1] = ReadyHigh;
    drain("first word after reset");
    if (find_macros()) begin
      check(1'b1, "two FIFO macro pairs found");
    end else begin
      check(1'b0, $sformatf("FIFO macros: %0d data, %0d side of %0d words", data_macros.size(),
                            side_macros.size(), OutFifoDepth));
    end
    end_case("first word after reset", seen_first_cycle_take > 0);
  endtask

  task automatic case_ready(string what, ready_mode_e mode0, int percent0, ready_mode_e mode1,
                            int percent1, int gap);
    begin_case();
    cfg.output_enable = 2'b11;
    builder_gap_percent = gap;
    ready_mode[0] = mode0;
    ready_mode[1] = mode1;
    ready_percent[0] = percent0;
    ready_percent[1] = percent1;
    send_mix(40, 15);
    wait_sent();
    wait_cycles(200);
    drain(what);
    builder_gap_percent = 0;
    end_case(what, seen_take[0] > 0 && seen_take[1] > 0);
  endtask

  // one output stalled for good while the other pauses and resumes
  task automatic case_one_stalled();
    int credits_seen;
    begin_case();
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyBursts;
    ready_percent[0] = 60;
    ready_mode[1] = ReadyLow;
    credits_seen = 0;
    send_mix(120, 10);
    wait_sent();
    credits_seen = credits[1];
    drain("one output stalled");
    end_case($sformatf("output 1 stalled, output 0 bursts (output 1 held %0d credits)", credits_seen),
             seen_stall[1] > 0 && credits_seen <= OutCreditsMax);
  endtask

  task automatic case_ties();
    int ties;
    begin_case();
    ties = seen_tie;
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyHigh;
    ready_mode[1] = ReadyHigh;
    for (int index = 0; index < 12; index++) begin
      send(ReturnCredit, $urandom_range(12, FragmentMin));
      wait_sent();
      wait_cycles(20);
    end
    drain("ties");
    end_case("ties at low load alternate", seen_tie - ties >= 10);
  endtask

  task automatic case_full_by_words();
    int waits;
    begin_case();
    waits = seen_wait_level;
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyLow;
    ready_mode[1] = ReadyLow;
    for (int index = 0; index < 7; index++) send(ReturnCredit, FragmentMax);
    wait_cycles(6 * FragmentMax + 200);
    check(frag.valid && !frag.ready && held[0].size() > LevelLimit && held[1].size() > LevelLimit,
          "both outputs above 371 words hold the next fragment");
    drain("both full");
    end_case("no eligible output: both full", seen_wait_level > waits);
  endtask

  task automatic case_full_by_credits();
    int waits;
    begin_case();
    waits = seen_wait_credits;
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyLow;
    ready_mode[1] = ReadyLow;
    for (int index = 0; index < 2 * OutCreditsMax + 1; index++) send(ReturnCredit, FragmentMin);
    wait_cycles(2 * OutCreditsMax * FragmentMin + 100);
    check(frag.valid && !frag.ready && credits[0] == OutCreditsMax && credits[1] == OutCreditsMax,
          "both outputs at 16 credits hold the next fragment");
    drain("both at 16 credits");
    end_case("no eligible output: 16 credits each", seen_wait_credits > waits);
  endtask

  task automatic case_run_held();
    int waits;
    begin_case();
    waits = seen_wait_run;
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyLow;
    ready_mode[1] = ReadyLow;
    send_run(3);
    send_run(1);
    send(ReturnCredit, 20);
    wait_cycles(300);
    check(frag.valid && !frag.ready && run_held[0] && run_held[1],
          "both outputs holding a run entry hold the next fragment");
    drain("run entries held");
    end_case("no eligible output: run entries held", seen_wait_run > waits);
  endtask

  task automatic case_both_disabled();
    int waits;
    begin_case();
    waits = seen_wait_disabled;
    cfg.output_enable = 2'b00;
    ready_mode[0] = ReadyHigh;
    ready_mode[1] = ReadyHigh;
    send_mix(3, 0);
    wait_cycles(100);
    check(frag.valid && !frag.ready && idle_ports(), "both outputs disabled hold the first word");
    cfg.output_enable = 2'b10;
    wait_sent();
    drain("both disabled");
    cfg.output_enable = 2'b11;
    end_case("no eligible output: both disabled", seen_wait_disabled > waits);
  endtask

  function automatic bit idle_ports();
    return held[0].size() == 0 && held[1].size() == 0;
  endfunction

  task automatic case_enable_inside();
    begin_case();
    cfg.output_enable = 2'b01;
    ready_mode[0] = ReadyRandom;
    ready_percent[0] = 70;
    ready_mode[1] = ReadyHigh;
    builder_gap_percent = 20;
    send(ReturnCredit, FragmentMax);
    send(ReturnCredit, 30);
    send(ReturnCredit, 30);
    while (!(writing_to == 0 && builder_index > 30)) step();
    cfg.output_enable = 2'b10;
    seen_enable_in_fragment++;
    wait_sent();
    check(fragment_output[next_serial-3] == 0 && fragment_output[next_serial-2] == 1,
          "a started fragment finishes on its output");
    drain("enable inside a fragment");
    builder_gap_percent = 0;
    cfg.output_enable = 2'b11;
    end_case("enable changed inside a fragment", 1'b1);
  endtask

  // enables changed every few cycles, often in the cycle of a first word
  task automatic case_enable_between();
    begin_case();
    ready_mode[0] = ReadyRandom;
    ready_mode[1] = ReadyRandom;
    ready_percent[0] = 80;
    ready_percent[1] = 80;
    send_mix(60, 15);
    while (send_q.size() > 0 || builder_active) begin
      step();
      if (chance(10)) cfg.output_enable = 2'($urandom_range(3, 1));
    end
    cfg.output_enable = 2'b11;
    drain("enable between fragments");
    end_case("enable changed between fragments", 1'b1);
  endtask

  task automatic pulse_flush(int output_index);
    cfg.output_flush[output_index] = 1'b1;
  endtask

  task automatic case_flush_ignored();
    int ignored;
    begin_case();
    ignored = seen_flush_ignored;
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyLow;
    ready_mode[1] = ReadyLow;
    send_mix(4, 0);
    wait_sent();
    step();
    pulse_flush(0);
    pulse_flush(1);
    wait_cycles(5);
    check(counter[2] == 0 && counter[3] == 0 && held[0].size() > 0 && held[1].size() > 0,
          "flush of an enabled output is ignored");
    drain("flush ignored");
    end_case("flush ignored while enabled", seen_flush_ignored > ignored);
  endtask

  task automatic case_flush_pending();
    int waited;
    int dropped_before;
    begin_case();
    waited = seen_flush_waited;
    cfg.output_enable = 2'b01;
    ready_mode[0] = ReadyLow;
    ready_mode[1] = ReadyHigh;
    builder_gap_percent = 40;
    send(ReturnCredit, 25);
    send(ReturnCredit, FragmentMax);
    while (!(writing_to == 0 && builder_current.length == FragmentMax && builder_index > 20)) step();
    cfg.output_enable = 2'b00;
    pulse_flush(0);
    step();
    check(flush_pending[0] && writing_to == 0, "flush pending while the builder writes the output");
    dropped_before = counter[2];
    wait_sent();
    check(!flush_pending[0] && held[0].size() == 0 && counter[2] == dropped_before + 2,
          "pending flush acted after the last word and dropped both fragments");
    builder_gap_percent = 0;
    cfg.output_enable = 2'b11;
    drain("flush pending");
    end_case("flush pending while the builder writes", seen_flush_waited > waited);
  endtask

  task automatic case_flush_cancelled();
    int cancelled;
    int dropped_before;
    begin_case();
    cancelled = seen_flush_cancelled;
    dropped_before = counter[2];
    cfg.output_enable = 2'b01;
    ready_mode[0] = ReadyLow;
    builder_gap_percent = 60;
    send(ReturnCredit, FragmentMax);
    while (!(writing_to == 0 && builder_index > 10)) step();
    cfg.output_enable = 2'b00;
    pulse_flush(0);
    wait_cycles(7);
    cfg.output_enable = 2'b01;
    wait_sent();
    check(held[0].size() == FragmentMax && counter[2] == dropped_before,
          "an output enabled again keeps its fragment");
    builder_gap_percent = 0;
    cfg.output_enable = 2'b11;
    drain("flush cancelled");
    end_case("flush dropped when the output is enabled again", seen_flush_cancelled > cancelled);
  endtask

  // flush of output 1 holding fragments, with or without a word accepted in its cycle
  task automatic case_flush_act(bit handshake);
    int earlier;
    begin_case();
    earlier = handshake ? seen_flush_handshake : seen_flush_quiet;
    cfg.output_enable = 2'b10;
    ready_mode[1] = ReadyLow;
    send(ReturnCredit, 40);
    send(ReturnCredit, FragmentMax);
    send_run(2);
    wait_sent();
    ready_mode[1] = ReadyRandom;
    ready_percent[1] = 50;
    wait_cycles($urandom_range(30, 1));
    ready_mode[1] = handshake ? ReadyHigh : ReadyLow;
    cfg.output_enable = 2'b01;
    step();
    pulse_flush(1);
    wait_cycles(4);
    check(held[1].size() == 0 && credits[1] == 0 && !run_held[1], handshake ?
          "flush with a handshake in its cycle empties the output" :
          "flush without a handshake empties the output");
    cfg.output_enable = 2'b11;
    drain("flush acting");
    end_case(handshake ? "flush acting with a handshake" : "flush acting without a handshake",
             (handshake ? seen_flush_handshake : seen_flush_quiet) > earlier);
  endtask

  // returns of both outputs in one cycle, from two last words or a last word and a flush
  task automatic case_two_returns();
    int earlier;
    begin_case();
    earlier = seen_two_returns;
    for (int round = 0; round < 3; round++) begin
      cfg.output_enable = 2'b11;
      ready_mode[0] = ReadyStopAtLast;
      ready_mode[1] = ReadyStopAtLast;
      if (round == 1) send_run(1);
      else send(ReturnCredit, 16);
      send(ReturnCredit, 16);
      wait_sent();
      wait_stopped_at_last(0);
      wait_stopped_at_last(1);
      ready_mode[0] = ReadyHigh;
      ready_mode[1] = ReadyHigh;
      step();
      wait_cycles(3);
    end
    drain("two last words");

    // a last word on output 0 and a flush of output 1
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyStopAtLast;
    ready_mode[1] = ReadyLow;
    send(ReturnCredit, 16);
    send(ReturnCredit, 16);
    send(ReturnCredit, 16);
    wait_sent();
    wait_stopped_at_last(0);
    ready_mode[0] = ReadyLow;
    cfg.output_enable = 2'b01;
    step();
    pulse_flush(1);
    ready_mode[0] = ReadyHigh;
    step();
    wait_cycles(4);
    drain("last word and flush");

    // both outputs flushed in one cycle
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyLow;
    ready_mode[1] = ReadyLow;
    send(ReturnCredit, 30);
    send(ReturnCredit, 30);
    send_run(1);
    send(ReturnCredit, 30);
    wait_sent();
    cfg.output_enable = 2'b00;
    step();
    pulse_flush(0);
    pulse_flush(1);
    wait_cycles(4);
    check(idle_ports() && credits[0] == 0 && credits[1] == 0, "both outputs flushed in one cycle");
    cfg.output_enable = 2'b11;
    drain("two flushes");
    end_case("two returns in one cycle", seen_two_returns - earlier >= 5);
  endtask

  // one, two and three flips in the framing field of the first, middle and last words, and
  // single and double errors in data and check bits
  task automatic case_upsets(int output_index);
    int first_target;
    int framing_before;
    int uncorrectable_before;
    int single_before;
    int double_before;
    int stranded;
    begin_case();
    framing_before = seen_framing_corrected;
    uncorrectable_before = seen_framing_uncorrectable;
    single_before = seen_data_single;
    double_before = seen_data_double;
    cfg.output_enable = 2'(1 << output_index);
    ready_mode[output_index] = ReadyLow;
    send(ReturnCredit, 14);
    first_target = next_serial;
    for (int index = 0; index < 14; index++) send(ReturnCredit, 8);
    send_run(1);
    wait_sent();
    for (int target = 0; target < 9; target++) begin
      int word_index = target % 3 == 0 ? 0 : target % 3 == 1 ? 4 : 7;
      int position = position_of(output_index, first_target + target, word_index);
      upset(output_index, position, '0, '0, FramingW'(random_bits(FramingW, target / 3 + 1)));
    end
    upset(output_index, position_of(output_index, first_target + 9, 3), random_bits(StreamW, 1), '0,
          '0);
    upset(output_index, position_of(output_index, first_target + 10, 5), '0,
          OutDataCheckW'(random_bits(OutDataCheckW, 1)), '0);
    upset(output_index, position_of(output_index, first_target + 11, 0), random_bits(StreamW, 2), '0,
          '0);
    upset(output_index, position_of(output_index, first_target + 12, 7), '0,
          OutDataCheckW'(random_bits(OutDataCheckW, 2)), '0);
    upset(output_index, position_of(output_index, first_target + 13, 2), random_bits(StreamW, 1),
          OutDataCheckW'(random_bits(OutDataCheckW, 1)), '0);
    upset(output_index, position_of(output_index, first_target + 14, sent[first_target+14].length - 1),
          '0, '0, FramingW'(random_bits(FramingW, 3)));
    ready_mode[output_index] = ReadyRandom;
    ready_percent[output_index] = 70;
    while (held[output_index].size() > 0) step();
    wait_cycles(3);
    stranded = credits[output_index];
    check(stranded == 1 && run_held[output_index],
          $sformatf("output %0d keeps the credit and run entry of the undecodable last words",
                    output_index));
    cfg.output_enable = 2'b00;
    step();
    pulse_flush(output_index);
    wait_cycles(3);
    check(credits[output_index] == 0 && !run_held[output_index],
          $sformatf("flush of output %0d returns the stranded credit and run entry", output_index));
    cfg.output_enable = 2'b11;
    drain("upsets");
    end_case($sformatf("framing and data upsets on output %0d", output_index),
             seen_framing_corrected - framing_before >= 6 &&
             seen_framing_uncorrectable - uncorrectable_before >= 4 &&
             seen_data_single - single_before >= 2 && seen_data_double - double_before >= 3);
  endtask

  // a middle word taken as a last word, then a flush with the rest of its fragment held
  task automatic case_flush_after_undecodable();
    int target;
    int dropped_before;
    begin_case();
    cfg.output_enable = 2'b01;
    ready_mode[0] = ReadyLow;
    send(ReturnCredit, 14);
    target = next_serial;
    send(ReturnCredit, 12);
    send(ReturnCredit, 10);
    wait_sent();
    upset(0, position_of(0, target, 5), '0, '0, FramingW'(random_bits(FramingW, 3)));
    ready_mode[0] = ReadyHeld;
    for (int waited = 0; waited < 200; waited++) begin
      tready[0] = !(held[0].size() > 0 && held[0][0].fragment == target && held[0][0].index == 6);
      step();
      if (!tready[0]) break;
    end
    dropped_before = counter[2];
    cfg.output_enable = 2'b00;
    pulse_flush(0);
    wait_cycles(4);
    check(counter[2] == dropped_before + 1 && credits[0] == 0 && idle_ports(),
          "flush after a middle word taken as last counts one fragment fewer");

    // the count stops at 0 when a fragment with such a word ends, so a later fragment still counts
    cfg.output_enable = 2'b01;
    ready_mode[0] = ReadyLow;
    target = next_serial;
    send(ReturnCredit, 12);
    wait_sent();
    upset(0, position_of(0, target, 5), '0, '0, FramingW'(random_bits(FramingW, 3)));
    ready_mode[0] = ReadyHigh;
    while (held[0].size() > 0) step();
    ready_mode[0] = ReadyLow;
    send(ReturnCredit, 10);
    wait_sent();
    dropped_before = counter[2];
    cfg.output_enable = 2'b00;
    pulse_flush(0);
    wait_cycles(4);
    check(counter[2] == dropped_before + 1 && idle_ports(),
          "the dropped count steps down no further than 0");
    cfg.output_enable = 2'b11;
    drain("flush after an undecodable middle word");
    end_case("flush after an undecodable framing field", 1'b1);
  endtask

  task automatic case_counters();
    int earlier;
    begin_case();
    earlier = seen_clear_with_increment;
    cfg.output_enable = 2'b11;
    ready_mode[0] = ReadyRandom;
    ready_mode[1] = ReadyRandom;
    ready_percent[0] = 60;
    ready_percent[1] = 60;
    send_mix(80, 10);
    while (send_q.size() > 0 || builder_active) begin
      step();
      if (chance(3)) stat.counter_clear = OutputCounters'($urandom());
      if (expect_fragment_next_cycle()) stat.counter_clear = OutputCounters'($urandom());
    end
    drain("counters");

    // a clear in the cycle of an increment
    ready_mode[0] = ReadyStopAtLast;
    ready_mode[1] = ReadyLow;
    cfg.output_enable = 2'b01;
    send(ReturnCredit, 10);
    wait_sent();
    wait_stopped_at_last(0);
    ready_mode[0] = ReadyHigh;
    step();
    stat.counter_clear = '1;
    step();
    stat.counter_clear = '1;
    wait_cycles(3);
    cfg.output_enable = 2'b11;
    drain("counter clear");
    end_case("counters and their clears", seen_clear_with_increment > earlier);
  endtask

  function automatic bit expect_fragment_next_cycle();
    for (int n = 0; n < Outputs; n++) begin
      if (held[n].size() > 0 && held[n][0].last && tready[n] && cycle + 1 - held[n][0].taken >=
          PortLatency)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic case_reset_traffic();
    int earlier;
    begin_case();
    earlier = seen_first_cycle_take;
    for (int round = 0; round < 3; round++) begin
      cfg.output_enable = 2'b11;
      ready_mode[0] = ReadyRandom;
      ready_mode[1] = ReadyRandom;
      ready_percent[0] = 40;
      ready_percent[1] = 40;
      send_mix(30, 20);
      wait_cycles($urandom_range(600, 100));
      for (int waited = 0; waited < 5000; waited++) begin
        if (writing_to >= 0 && held[0].size() > 0 && held[1].size() > 0) break;
        step();
      end
      send_q.delete();
      send(ReturnCredit, 20);
      send_mix(5, 20);
      core_reset(ResetCycles + $urandom_range(8, 0));
      wait_sent();
      drain("reset in traffic");
    end
    end_case("core reset in traffic, access in the first cycle after it",
             seen_first_cycle_take - earlier >= 3 && seen_reset_valid > 0);
  endtask

  // long random run of every kind of traffic, ready pattern, enable and flush
  task automatic case_random(int fragments);
    int sent_count;
    int phase;
    begin_case();
    sent_count = 0;
    phase = 0;
    while (sent_count < fragments) begin
      if (send_q.size() < 4) begin
        send_mix(4, 25);
        sent_count += 4;
      end
      step();
      phase++;
      if (phase % 1500 == 0) begin
        for (int n = 0; n < Outputs; n++) begin
          ready_mode[n] = ready_mode_e'($urandom_range(ReadyBursts, ReadyHigh));
          ready_percent[n] = $urandom_range(95, 5);
        end
        builder_gap_percent = $urandom_range(3, 0) * 20;
      end
      if (chance(1) && chance(30)) cfg.output_enable = 2'($urandom_range(3, 0));
      if (cfg.output_enable == 2'b00 && chance(5)) cfg.output_enable = 2'($urandom_range(3, 1));
      if (chance(1) && chance(20)) pulse_flush($urandom_range(1, 0));
      if (chance(1) && chance(10)) stat.counter_clear = OutputCounters'($urandom());
    end
    cfg.output_enable = 2'b11;
    builder_gap_percent = 0;
    wait_sent();
    drain("random");
    end_case($sformatf("random traffic, %0d fragments", fragments),
             seen_take[0] > 0 && seen_take[1] > 0);
  endtask

  // the fragment counters of both outputs run into saturation
  task automatic case_saturation();
    begin_case();
    ready_mode[0] = ReadyHigh;
    ready_mode[1] = ReadyHigh;
    builder_gap_percent = 0;
    step();
    stat.counter_clear = '1;
    step();
    stat.counter_clear = '1;
    for (int n = 0; n < Outputs; n++) begin
      cfg.output_enable = 2'(1 << n);
      for (int index = 0; index < CounterMax + 4; index++) send(ReturnCredit, FragmentMin);
      wait_sent();
      drain("saturation");
    end
    cfg.output_enable = 2'b11;
    end_case("fragment counters saturate at 65535", counter[0] == CounterMax && counter[1] == CounterMax);
  endtask

  task automatic run_cases();
    int random_fragments;
    if (!$value$plusargs("fragments=%d", random_fragments)) random_fragments = 20000;
    watchdog_cycles += WatchdogPerFragment * random_fragments;
    if ($test$plusargs("saturate")) watchdog_cycles += 8 * FragmentMin * (CounterMax + 4);
    case_first_after_reset();
    case_ready("ready high on both", ReadyHigh, 100, ReadyHigh, 100, 0);
    case_ready("ready low, then high", ReadyLow, 0, ReadyLow, 0, 0);
    case_ready("ready random 10% and 90%", ReadyRandom, 10, ReadyRandom, 90, 20);
    case_ready("ready random 50%", ReadyRandom, 50, ReadyRandom, 50, 40);
    case_ready("ready alternating", ReadyAlternate, 0, ReadyAlternate, 0, 0);
    case_ready("ready alternating and high", ReadyAlternate, 0, ReadyHigh, 100, 0);
    case_ready("ready in bursts", ReadyBursts, 30, ReadyBursts, 70, 20);
    case_one_stalled();
    case_ties();
    case_full_by_words();
    case_full_by_credits();
    case_run_held();
    case_both_disabled();
    case_enable_inside();
    case_enable_between();
    case_flush_ignored();
    case_flush_pending();
    case_flush_cancelled();
    case_flush_act(1'b1);
    case_flush_act(1'b0);
    case_two_returns();
    case_upsets(0);
    case_upsets(1);
    case_flush_after_undecodable();
    case_counters();
    case_reset_traffic();
    case_random(random_fragments);
    if ($test$plusargs("saturate")) case_saturation();
    check(mismatches == 0, $sformatf("%0d mismatches against the reference in all", mismatches));
    $display("cover: takes %0d %0d, ties %0d, fewer words %0d, waits level %0d credits %0d run %0d disabled %0d",
             seen_take[0], seen_take[1], seen_tie, seen_fewer, seen_wait_level, seen_wait_credits,
             seen_wait_run, seen_wait_disabled);
    $display("cover: two returns %0d, flushes with handshake %0d without %0d ignored %0d waited %0d cancelled %0d",
             seen_two_returns, seen_flush_handshake, seen_flush_quiet, seen_flush_ignored,
             seen_flush_waited, seen_flush_cancelled);
    $display("cover: framing corrected %0d uncorrectable %0d, data single %0d double %0d, clear with increment %0d",
             seen_framing_corrected, seen_framing_uncorrectable, seen_data_single, seen_data_double,
             seen_clear_with_increment);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask
