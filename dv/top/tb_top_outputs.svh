  // Throughput traffic shared by two outputs, each ready in only 30% of cycles, so that neither alone
  // carries the load. With output 1 left disabled the same traffic shows the throttle that sharing
  // removes, which is reported and not judged.
  task automatic test_share(input bit both);
    longint c0, thr0, c1, thr1, acc0, frags0, exact0, lost0, merge0, status0;
    longint frag0[2];
    longint accepts, fragments, exact, lost;
    real pct;
    string tag;
    tag = both ? "share" : "share_single";
    bring_up();
    if (both) set_outputs(2'b11);
    check(sm_output_enable() == (both ? 3 : 1), $sformatf(
          "OUTPUT_ENABLE %0d in the model", sm_output_enable()));
    wait_x(sm_active(ActDepth) + 16);
    set_tready(0, 70);
    set_tready(1, 70);
    c0 = smd_stat(StatCrossings);
    thr0 = smd_stat(StatThrottleCrossings);
    acc0 = smd_stat(StatAccepts);
    frags0 = smd_stat(StatFragments);
    exact0 = smd_stat(StatFragmentsExact);
    lost0 = smd_stat(StatLost);
    merge0 = smd_stat(StatMergeRule);
    status0 = smd_stat(StatMergeStatus);
    for (int port = 0; port < 2; port++) frag0[port] = smd_output_stat(port, OutFragments);
    accept_ppm = 25000;
    wait_x(100000);
    c1 = smd_stat(StatCrossings);
    thr1 = smd_stat(StatThrottleCrossings);
    accept_ppm = 0;
    drain();
    accepts = smd_stat(StatAccepts) - acc0;
    fragments = smd_stat(StatFragments) - frags0;
    exact = smd_stat(StatFragmentsExact) - exact0;
    lost = smd_stat(StatLost) - lost0;
    pct = 100.0 * real'(thr1 - thr0) / real'(c1 - c0);
    report_outputs(tag, c1 - c0, thr1 - thr0, frag0);
    $display("[tb] %s: %0d accepts, %0d fragments, %0d compared word for word, %0d lost events", tag,
             accepts, fragments, exact, lost);
    $display("[tb] %s: merge rule decisions %0d, by output status %0d, returns placed exactly %0d", tag,
             smd_stat(StatMergeRule) - merge0, smd_stat(StatMergeStatus) - status0, smd_stat(
             StatReturnsExact));
    check(fragments == accepts, $sformatf("%0d fragments for %0d accepts", fragments, accepts));
    check(smd_stat(StatMissing) == 0 && smd_stat(StatDropped) == 0, $sformatf(
          "%0d accepts without a fragment, %0d dropped", smd_stat(StatMissing), smd_stat(StatDropped)));
    check(exact + lost == fragments, $sformatf(
          "%0d of %0d fragments exact against the model (%0d lost-event fragments among them)",
          exact + lost, fragments, lost));
    check(smd_stat(StatReturnsBounded) == 0, $sformatf(
          "%0d credit or run-entry returns placed only within bounds", smd_stat(StatReturnsBounded)));
    check(fragments > 2000, "fragments of the run received");
    if (both) begin
      check(smd_output_stat(0, OutFragments) - frag0[0] > 500 &&
                smd_output_stat(1, OutFragments) - frag0[1] > 500, "both outputs carried fragments");
      check(smd_stat(StatMergeRule) - merge0 > 100, "the merge rule decided between two heads");
      check(lost == 0, $sformatf("%0d events lost", lost));
      check(pct < 1.0, $sformatf("throttle in %.3f%% of crossings, target under 1%%", pct));
    end else begin
      check(smd_output_stat(1, OutFragments) == frag0[1], "no fragment on the disabled output");
    end
    check_output_counters();
  endtask

  // top_throughput with both outputs enabled
  task automatic test_throughput_both();
    longint c0, thr0, c1, thr1, lost0;
    longint frag0[2];
    real pct;
    bring_up();
    set_outputs(2'b11);
    wait_x(sm_active(ActDepth) + 16);
    set_tready(0, 10);
    set_tready(1, 10);
    accept_ppm = 25000;
    c0 = smd_stat(StatCrossings);
    thr0 = smd_stat(StatThrottleCrossings);
    lost0 = smd_stat(StatLost);
    for (int port = 0; port < 2; port++) frag0[port] = smd_output_stat(port, OutFragments);
    wait_x(100000);
    c1 = smd_stat(StatCrossings);
    thr1 = smd_stat(StatThrottleCrossings);
    accept_ppm = 0;
    drain();
    pct = 100.0 * real'(thr1 - thr0) / real'(c1 - c0);
    report_outputs("throughput_both", c1 - c0, thr1 - thr0, frag0);
    check(smd_stat(StatLost) == lost0, $sformatf("%0d events lost", smd_stat(StatLost) - lost0));
    check(pct < 1.0, $sformatf("throttle in %.3f%% of crossings, target under 1%%", pct));
    check(smd_output_stat(0, OutFragments) - frag0[0] + smd_output_stat(1, OutFragments) - frag0[1] > 2000,
          "fragments of the run received");
    check(smd_output_stat(1, OutFragments) - frag0[1] > 500, "output 1 carried fragments");
  endtask
