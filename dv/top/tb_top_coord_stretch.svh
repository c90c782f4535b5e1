// coordinate tables over stretched crossings

localparam int StretchCoordLinks = 3;
localparam int StretchCoordWords = 3;
localparam int StretchCoordLead = 14;
localparam int StretchCoordRounds = 3;
// round kinds: a write-back at the free edge of the stretched crossing, a scrubber read at it, and a
// slow-control write at it followed by the auto-increment read
localparam int StretchKindWriteBack = 0;
localparam int StretchKindRead = 1;
localparam int StretchKindWrite = 2;

import "DPI-C" function int sm_coord_status_candidates(input longint w);
import "DPI-C" function int unsigned sm_coord_status_candidate(input int index);

// kept in the module, because a task that forks reads an inout argument stale
int unsigned stretch_coord_rng;
int stretch_coord_link[StretchCoordLinks];
logic [NumLinks-1:0] stretch_coord_mask;

// entries upset by the rounds, in the order the scrubber reads them
int stretch_upset_link[$];
int stretch_upset_entry[$];
int stretch_upset_errors[$];
// the entry that the write of the last round rewrites
int stretch_written_key = -1;

// macro words expected on either side of the free edge of a crossing in the round
longint stretch_edge_w[$];
int stretch_edge_link[$];
int stretch_edge_entry[$];
logic [CoordMacroBits-1:0] stretch_edge_before[$];
logic [CoordMacroBits-1:0] stretch_edge_after[$];

function automatic void stretch_expect_edge(input longint w, input int link, input int entry,
                                            input logic [CoordMacroBits-1:0] word_before,
                                            input logic [CoordMacroBits-1:0] word_after);
  stretch_edge_w.push_back(w);
  stretch_edge_link.push_back(link);
  stretch_edge_entry.push_back(entry);
  stretch_edge_before.push_back(word_before);
  stretch_edge_after.push_back(word_after);
endfunction

// The free edge of crossing w0 + i ends its first cycle. The strobe edge of w0 ends that cycle
// for i up to 4, and the stretch moves the later ones by a cycle.
function automatic longint stretch_free_edge(input longint e0, input longint w0, input longint w);
  return e0 + (2 * (w - w0) + longint'(w - w0 > 4)) * CyclePs;
endfunction

// every expected word read from the macro model half a cycle before and after its free edge
task automatic stretch_check_edges(input longint e0, input longint w0);
  logic [63:0] image[];
  longint times[$];
  longint at_ps;
  int checked;
  checked = 0;
  foreach (stretch_edge_w[i]) begin
    times.push_back(stretch_free_edge(e0, w0, stretch_edge_w[i]) - CyclePs / 2);
    times.push_back(stretch_free_edge(e0, w0, stretch_edge_w[i]) + CyclePs / 2);
  end
  times.sort();
  foreach (times[t]) begin
    if (t > 0 && times[t] == times[t-1]) continue;
    at_ps = times[t];
    check(longint'($time) <= at_ps, $sformatf("macro check at %0d ps planned in time", at_ps));
    while (longint'($time) < at_ps) @(negedge clk_core);
    foreach (stretch_edge_w[i]) begin
      longint free_ps;
      logic [CoordMacroBits-1:0] stored, expected;
      free_ps = stretch_free_edge(e0, w0, stretch_edge_w[i]);
      if (free_ps - CyclePs / 2 != at_ps && free_ps + CyclePs / 2 != at_ps) continue;
      sey_sram_model_pkg::dump(coord_macro[stretch_edge_link[i]], image);
      stored = image[stretch_edge_entry[i]][CoordMacroBits-1:0];
      expected = at_ps < free_ps ? stretch_edge_before[i] : stretch_edge_after[i];
      checked++;
      check(stored == expected, $sformatf(
            "table %0d entry %0d holds %08x %0s the free edge of crossing %0d, expected %08x",
            stretch_edge_link[i],
            stretch_edge_entry[i],
            stored,
            at_ps < free_ps ? "before" : "after",
            stretch_edge_w[i],
            expected
            ));
    end
  end
  $display("[tb] %0d macro words checked half a cycle either side of the free edges from crossing %0d",
           checked, w0 + 3);
endtask

// The entry that the model's scrubber reads at the free edge of crossing x is given one or two
// flipped bits now. Crossings up to x are taken as read with no further table access. The scrubber
// writes it back at the free edge of crossing back. Accesses that the model does not know of yet
// move the read late crossings on.
task automatic stretch_upset_at(input longint x, input int errors, input longint back,
                                input int late = 0);
  int link, entry, first, second;
  bit known;
  logic [AngleW-1:0] angle;
  logic [CoordMacroBits-1:0] clean, flips;
  if (sm_coord_scrub_predict(x, link, entry) == 0) begin
    check(0, $sformatf("model predicts a scrubber read at the free edge of crossing %0d", x));
    return;
  end
  if (coord_index(link, entry) == stretch_written_key) begin
    $display("[tb] table %0d entry %0d is rewritten by the round, so it is not upset", link, entry);
    return;
  end
  first = int'(xorshift(stretch_coord_rng) % CoordCodeW);
  second = -1;
  if (errors == 2)
    second = (first + 1 + int'(xorshift(stretch_coord_rng) % (CoordCodeW - 1))) % CoordCodeW;
  coord_angle_at(link, entry, w_now, known, angle);
  clean = coord_code_word(angle);
  flips = CoordMacroBits'(1) << first;
  if (second >= 0) flips |= CoordMacroBits'(1) << second;
  coord_upset(link, entry, first, second);
  stretch_expect_edge(back, link, entry, clean ^ flips,
                      errors == 2 ? coord_code_word(CoordReserved) : clean);
  stretch_upset_link.push_back(link);
  stretch_upset_entry.push_back(entry);
  stretch_upset_errors.push_back(errors);
  $display("[tb] the scrubber reads table %0d entry %0d at the free edge of crossing %0d and writes it back at that of %0d",
           link, entry, x + late, back);
endtask

// upsets planned around the stretched crossing s
task automatic stretch_plan(input int kind, input longint s);
  case (kind)
    StretchKindWriteBack: begin
      stretch_upset_at(s - 1, 1, s);
      stretch_upset_at(s + 1, 2, s + 2);
    end
    StretchKindRead: begin
      stretch_upset_at(s, 2, s + 1);
      stretch_upset_at(s + 2, 1, s + 3);
    end
    default: begin
      // The model does not know of the write yet. It takes the free edges of s and s + 1, so the
      // write-back of the single error waits for s + 2 and the read planned for s + 1 comes at s + 3.
      stretch_upset_at(s - 1, 1, s + 2);
      stretch_upset_at(s + 1, 2, s + 4, 2);
    end
  endcase
endtask

// One re-phase. The strobe of crossing w0 + 1 comes a cycle late, so crossing w0 + 4 is stretched.
// The write of a round of kind StretchKindWrite is held before its last data bit, which is then
// sampled in the last cycle of w0 + 3, so that the write takes effect in the stretched crossing.
task automatic stretch_round(input int kind);
  bit ok;
  longint strobe_at, w, w0, e0, stretched, sample, took;
  int k, link, entry;
  logic [AngleW-1:0] angle;
  link = int'(coord_table);
  entry = int'(coord_entry);
  angle = coord_random_angle(stretch_coord_rng);
  stretch_edge_w.delete();
  stretch_edge_link.delete();
  stretch_edge_entry.delete();
  stretch_edge_before.delete();
  stretch_edge_after.delete();
  fork
    if (kind == StretchKindWrite) u_i2c.reg_write(RegCoordData, 32'(angle), ok, 1'b0, 1'b1);
    begin
      if (kind == StretchKindWrite) begin
        wait (u_i2c.parked);
        wait_x(20 + longint'((xorshift(stretch_coord_rng) >> 16) % 8));
      end
      next_strobe_edge(strobe_at, w);
      k = StretchCoordLead;
      while (strobe_at + (2 * k + StretchFirstCycle - 1 - SampleEndCycles) * CyclePs - CyclePs / 2 <=
             $time + 4 * CrossingPs)
      k++;
      w0 = w + k;
      e0 = strobe_at + 2 * k * CyclePs;
      stretched = w0 + 4;
      sample = e0 + longint'(StretchFirstCycle - 1) * CyclePs;
      if (kind == StretchKindWrite) begin
        bit known;
        logic [AngleW-1:0] old_angle;
        u_i2c.release_at = sample - longint'(SampleEndCycles) * CyclePs - CyclePs / 2;
        coord_angle_at(link, entry, w_now, known, old_angle);
        stretch_expect_edge(stretched, link, entry, coord_code_word(old_angle),
                            coord_code_word(angle));
      end
      stretch_plan(kind, stretched);
      sm_frame_relax(w0, w0 + 40);
      until_edge(e0);
      check(w_now == w0, $sformatf("strobe edge of crossing %0d reached in crossing %0d", w0, w_now
            ));
      strobe_shift = 1;
      if (kind == StretchKindWrite) begin
        until_edge(sample);
        sm_reg_write_sampled(RegCoordData, 32'(angle), sample);
        coord_history_push(link, entry, sm_sampled_write_crossing(), angle);
      end
      stretch_check_edges(e0, w0);
    end
  join
  wait_x(12);
  for (longint x = w0; x <= w0 + 8; x++)
    check(sm_phase_edge(x) == stretch_free_edge(e0, w0, x), $sformatf(
          "model ends the first cycle of crossing %0d at %0d ps, expected %0d", x, sm_phase_edge(x),
          stretch_free_edge(e0, w0, x)));
  check(sm_phase_cycles(stretched) == StretchCycles && sm_phase_cycles(stretched - 1) == 2 &&
            sm_phase_cycles(stretched + 1) == 2, $sformatf(
        "model stretches crossing %0d alone to %0d cycles", stretched, sm_phase_cycles(stretched)));
  if (kind == StretchKindWrite) begin
    took = sm_sampled_write_crossing();
    check(ok, "held COORD_DATA write acknowledged");
    check(took == stretched, $sformatf(
          "COORD_DATA write sampled in the cycle before the stretched crossing %0d taken for crossing %0d",
          stretched, took));
    coord_step();
    $display("[tb] table %0d entry %0d written with %03x in stretched crossing %0d", link, entry,
             angle, took);
  end
  $display("[tb] re-phase after crossing %0d, crossing %0d stretched", w0, stretched);
endtask

// the realign-all after a re-phase, as for top_rephase
task automatic stretch_realign();
  longint lo, hi;
  wait_x(40);
  at(w_now + 4, 0, CmdBcrCode);
  wait_x(10);
  wait_aligned(w_now - 50, sm_active(ActOrbit) + 200, lo, hi);
  handover(w_now - 50, hi);
endtask

// every upset counted once, and each entry left as the clean code word of its angle or of 0xFFF
task automatic stretch_expect_upsets();
  int singles, doubles;
  bit known, first_double;
  logic [AngleW-1:0] angle;
  singles = 0;
  doubles = 0;
  first_double = 1'b1;
  foreach (stretch_upset_link[i]) begin
    coord_angle_at(stretch_upset_link[i], stretch_upset_entry[i], w_now, known, angle);
    coord_expect_stored(stretch_upset_link[i], stretch_upset_entry[i], angle, 1'b1,
                        "after the rounds");
    if (stretch_upset_errors[i] == 1) begin
      singles++;
      continue;
    end
    doubles++;
    check(angle == CoordReserved, $sformatf(
          "table %0d entry %0d with a double error converts to %03x", stretch_upset_link[i],
          stretch_upset_entry[i], angle));
    if (first_double)
      coord_expect_status = CoordStatusLatched |
          32'((stretch_upset_link[i] << CoordAddrW) | stretch_upset_entry[i]);
    first_double = 1'b0;
  end
  coord_expect_corrected = singles;
  coord_expect_uncorrectable = doubles;
  check(sm_coord_status_candidates(w_now) == 1 && sm_coord_status_candidate(0) == coord_expect_status,
        $sformatf("model latches %08x alone in COORD_STATUS, the testbench expects %08x",
                  sm_coord_status_candidate(0), coord_expect_status));
endtask

task automatic test_coord_stretch();
  int unsigned seed;
  int key;
  logic [31:0] v;
  logic [31:0] d[];
  bit ok;
  longint cap, converted_before, fragments_before, exact_before;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  stretch_coord_rng = seed * 32'h2C1B_3C6D + 32'h297A_2D39;
  watchdog_limit = 2_000_000;
  bring_up();
  coord_checking = 1'b1;
  tready_low_pct = 10;

  // three converted links, every table filled
  stretch_coord_mask = '0;
  for (int i = 0; i < StretchCoordLinks; i++) begin
    do stretch_coord_link[i] = int'(xorshift(stretch_coord_rng) % NumLinks);
    while (stretch_coord_mask[stretch_coord_link[i]]);
    stretch_coord_mask[stretch_coord_link[i]] = 1'b1;
  end
  $display("[tb] conversion on for links %0d, %0d and %0d", stretch_coord_link[0],
           stretch_coord_link[1], stretch_coord_link[2]);
  coord_fill_all(stretch_coord_rng);
  coord_clear_events();
  foreach (stretch_coord_link[i])
  coord_pattern_load(stretch_coord_link[i], StretchCoordWords, stretch_coord_rng);

  // random traffic converted
  coord_set_enable(stretch_coord_mask);
  wait_x(sm_active(ActDepth) + 16);
  accept_ppm = 25000;
  converted_before = coord_slots_converted;
  wait_x(2000);
  check(coord_slots_converted - converted_before > 500, $sformatf(
        "%0d converted slots of link words", coord_slots_converted - converted_before));

  // playback on the converted links, so that the row of each stretched crossing is known
  wr(RegPatternEnable, 32'(stretch_coord_mask));
  wr(RegPatternControl, 32'h0000_0100 | 32'(StretchCoordWords - 1));
  wr(RegCommand, 32'(1 << CmdBitPatternStart));
  coord_pattern_links = stretch_coord_mask;
  pattern_accepts_after_write(3 * StretchCoordWords);
  wait_x(200);

  for (int round = 0; round < StretchCoordRounds; round++) begin
    int kind;
    kind = round % 3;
    if (kind == StretchKindWrite) begin
      // an entry that playback reads in every row, with the next entry read back at the end
      key = int'(coord_position(coord_pattern_words[stretch_coord_link[0]][0]));
      coord_set_addr(stretch_coord_link[0], key, 1'b1);
      stretch_written_key = coord_index(stretch_coord_link[0], key);
    end
    accept_ppm = 0;
    drain();
    sm_link_unknown(-1);
    stretch_round(kind);
    stretch_realign();
    wait_x(sm_active(ActDepth) + 16);
    accept_ppm = 25000;
    wait_x(1000);
  end

  wr(RegCommand, 32'(1 << CmdBitPatternStop));
  pattern_accepts_after_write(2 * StretchCoordWords);
  wait_x(40);
  wr(RegPatternEnable, 32'h0);
  wait_x(40);
  coord_pattern_links = '0;
  converted_before = coord_slots_converted;
  fragments_before = smd_stat(StatFragments);
  exact_before = smd_stat(StatFragmentsExact);
  wait_x(2000);
  check(coord_slots_converted - converted_before > 500, $sformatf(
        "%0d converted slots of link words after the rounds", coord_slots_converted - converted_before
        ));
  accept_ppm = 0;
  drain();
  check(smd_stat(StatFragments) > fragments_before &&
            smd_stat(StatFragmentsExact) - exact_before == smd_stat(StatFragments) - fragments_before,
        $sformatf("%0d of %0d fragments after the rounds exact",
                  smd_stat(StatFragmentsExact) - exact_before,
                  smd_stat(StatFragments) - fragments_before));

  // a full pass, then the counters and COORD_STATUS against the model and the upsets
  coord_wait_scrub_pass(StretchCoordLinks);
  stretch_expect_upsets();
  coord_expect_registers("after the rounds");
  rd_counter(CounterBaseMonitor + MonRephase, v);
  check(v[15:0] == 16'(StretchCoordRounds), $sformatf(
        "re-phase count %0d, expected %0d", v[15:0], StretchCoordRounds));

  // the read after the write in the stretched crossing; reading COORD_DATA moves the address
  // again, which nothing checks after this
  u_i2c.reg_read(RegCoordAddr, 2, d, ok, cap);
  check(ok, "I2C read of COORD_ADDR and COORD_DATA acknowledged");
  if (ok) begin
    check(d[0][29:0] == 30'((int'(coord_table) << CoordAddrW) | int'(coord_entry)) && d[0][31],
          $sformatf("COORD_ADDR %08x after the write in the stretched crossing", d[0]));
    void'(sm_coord_check_regs(d[0], d[1]));
  end
  coord_report();
endtask
