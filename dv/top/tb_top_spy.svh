// spy capture

// spy RAM macro, from the elaborated hierarchy since the RTL source gives it no name; the
// flattened netlist has no such hierarchy
`ifndef SEY_GLS
`define SEY_TB_SPY_MACRO u_dut.u_pattern.u_spy.u_ram.gen_tile[0].gen_macro.u_macro
`endif

import "DPI-C" function void sm_spy_data_read(input longint w);
import "DPI-C" function int unsigned sm_spy_addr_reg();
import "DPI-C" function int unsigned sm_spy_data_reg();
import "DPI-C" function longint sm_spy_status(input longint w);
import "DPI-C" function int sm_spy_status_ok(
  input int unsigned value,
  input longint w_lo,
  input longint w_hi
);
import "DPI-C" function longint sm_spy_word(input int addr);
import "DPI-C" function void sm_spy_upset(
  input int addr,
  input longint unsigned data_flips,
  input int errors
);
import "DPI-C" function longint sm_spy_stat(input int which);

localparam int SpyStatArms = 0;
localparam int SpyStatRearms = 1;
localparam int SpyStatTriggers = 2;
localparam int SpyStatEarly = 3;
localparam int SpyStatDone = 4;
localparam int SpyStatNotReady = 5;
localparam int SpyStatReads = 6;
localparam int SpyStatCorrected = 7;
localparam int SpyStatUncorrectable = 8;
localparam int SpyStatOpen = 9;

localparam int SpyWords = 64;
localparam int SpyMacroWords = 64;
localparam int SpyEccMemory = 5;
localparam int SpyCounterCorrected = CounterBaseMonitor + MonEccBase + 2 * SpyEccMemory;
localparam int SpyCounterUncorrectable = SpyCounterCorrected + 1;
localparam logic [31:0] SpyAutoIncrement = 32'h8000_0000;
// the row of crossing T + 2 triggers for an accept or a trigger command in crossing T
localparam int SpyTriggerLead = 2;
// a held SPY_ADDR write is released this many crossings before the one it should act in
localparam int HeldWriteLead = 5;

longint spy_arm_w;
int spy_read_status[SpyWords];
int spy_full_reads = 0;
int spy_full_expected = 0;
int spy_seed;
bit spy_read_all;

function automatic logic [31:0] spy_control(input int link, input int source, input int pre);
  return 32'((pre & 63) << 8 | (source & 7) << 4 | (link & 15));
endfunction

// without a macro path the words and upsets of the macro cannot be reached
function automatic logic [63:0] spy_macro_word(input int address);
`ifdef SEY_TB_SPY_MACRO
  return `SEY_TB_SPY_MACRO.u_core.memory[address];
`else
  return 'x;
`endif
endfunction

task automatic spy_macro_flip(input int address, input int position);
`ifdef SEY_TB_SPY_MACRO
  `SEY_TB_SPY_MACRO.flip_bit(address, position);
`else
  check(0, "the spy RAM macro is not known to the testbench, so no bit of it was flipped");
`endif
endtask

// the macro address holding a word of the capture, with {status, stub} in the low data bits;
// -1 unless exactly one does
function automatic int spy_macro_address(input int word);
  longint expected;
  int found, hits;
  expected = sm_spy_word(word);
  found = -1;
  hits = 0;
  for (int a = 0; a < SpyMacroWords; a++)
  if (expected >= 0 && spy_macro_word(a) [AlignedW-1:0] === AlignedW'(expected)) begin
    found = a;
    hits++;
  end
  return hits == 1 ? found : -1;
endfunction

// an arm over I2C, with accepts in the given crossings after the one it acts in
task automatic spy_arm(input logic [31:0] control, input int accept_first = -1,
                       input int accept_second = -1);
  wr(RegSpyControl, control);
  fork
    begin
      @(u_i2c.write_sampled);
      spy_arm_w = u_i2c.write_sampled_w + 1;
      if (accept_first >= 0) at(spy_arm_w + accept_first, 1, CmdIdleCode);
      if (accept_second >= 0) at(spy_arm_w + accept_second, 1, CmdIdleCode);
    end
  join_none
  wr(RegCommand, 32'(1 << CmdBitSpyArm));
  $display("[tb] spy armed in crossing %0d: link %0d, source %0d, pre-trigger %0d", spy_arm_w,
           control[3:0], control[6:4], control[13:8]);
endtask

task automatic spy_wait_done(input longint limit);
  longint start;
  start = w_now;
  while ((sm_spy_status(w_now) & 4) == 0 && w_now - start < limit) wait_x(8);
  check((sm_spy_status(w_now) & 4) != 0, $sformatf(
        "model capture done within %0d crossings (status %0h)", limit, sm_spy_status(w_now)));
  wait_x(20);
endtask

task automatic spy_check_status(input string when);
  logic [31:0] d[];
  bit ok;
  longint cap;
  u_i2c.reg_read(RegSpyStatus, 1, d, ok, cap);
  check(ok && sm_spy_status_ok(d[0], cap - ReadCaptureBefore, cap + ReadCaptureAfter) != 0,
        $sformatf(
        "SPY_STATUS %08x %s, model %08x", ok ? d[0] : 32'hDEAD_BEEF, when, sm_spy_status(cap)));
endtask

// SPY_ADDR and SPY_DATA in one read, then the address moves on in the model as in the design
task automatic spy_read_current(input string when);
  logic [31:0] d[];
  bit ok;
  longint cap;
  u_i2c.reg_read(RegSpyAddr, 2, d, ok, cap);
  check(ok, "I2C read of SPY_ADDR and SPY_DATA acknowledged");
  if (ok) begin
    check(d[0] == sm_spy_addr_reg(), $sformatf(
          "SPY_ADDR %08x %s, model %08x", d[0], when, sm_spy_addr_reg()));
    check(d[1] == sm_spy_data_reg(), $sformatf(
          "SPY_DATA %08x at word %0d %s, model %08x", d[1], d[0][5:0], when, sm_spy_data_reg()));
    spy_read_status[d[0][5:0]] = int'(d[0][17:16]);
  end
  sm_spy_data_read(w_now);
endtask

task automatic spy_read(input int first, input int count, input string when);
  wr(RegSpyAddr, SpyAutoIncrement | 32'(first));
  for (int i = 0; i < count; i++) spy_read_current(when);
endtask

// all 64 words of a capture, status and stub, each compared with the model as it is read
task automatic spy_read_capture(input string name);
  longint start_w, start_ps;
  int failed_before;
  start_w = w_now;
  start_ps = longint'($time);
  failed_before = tb_failed;
  wr(RegSpyAddr, SpyAutoIncrement);
  for (int word = 0; word < SpyWords; word++) begin
    spy_read_current($sformatf("in the %s capture", name));
  end
  spy_full_reads++;
  $display("[tb] %s capture: %0d words read over I2C in %0d crossings (%0d us), %0d checks failed",
           name, SpyWords, w_now - start_w, (longint'($time) - start_ps) / 1_000_000,
           tb_failed - failed_before);
endtask

// A full read costs about 265,000 crossings, so each seed reads a third of the captures in full and
// the words around the trigger of the others; +spy_read_all reads every capture in full.
function automatic bit spy_full(input int capture);
  return spy_read_all || capture % 3 == (spy_seed - 1) % 3;
endfunction

task automatic spy_read_check(input int capture, input string name, input int first,
                              input int count);
  spy_read_status = '{default: -1};
  if (spy_full(capture)) begin
    spy_read_capture(name);
    spy_full_expected++;
  end else begin
    spy_read(first, count, $sformatf("around the %s trigger", name));
  end
endtask

// loss of signal on a link for the one pair that its delay line delivers to row r
task automatic spy_los_row(input int link, input longint r);
  link_los_count[link] = 1;
  link_los_at_ps[link] =
      sm_prbs_pin_boundary(link, crossing_time(r - longint'(last_status[link][6:0])));
  $display("[tb] loss of signal on link %0d for the row of crossing %0d", link, r);
endtask

// the row, from now + lead on, whose crossing counter has the given value
function automatic longint row_with_bx(input int bx, input longint lead);
  int orbit, bx_lead;
  orbit   = sm_active(ActOrbit);
  bx_lead = (sm_bx() + int'(lead)) % orbit;
  return w_now + lead + longint'(((bx - bx_lead) % orbit + orbit) % orbit);
endfunction

// the row, from now + lead on, at the given aligned crossing
function automatic longint row_with_aligned(input int a, input longint lead);
  int orbit;
  orbit = sm_active(ActOrbit);
  return w_now + lead + longint'(((a - sm_aligned_crossing(w_now + lead)) % orbit + orbit) % orbit);
endfunction

task automatic test_spy();
  logic [31:0] v;
  bit ok;
  longint t, x, r, held_w;
  int orbit, address;
  if (!$value$plusargs("seed=%d", spy_seed)) spy_seed = 1;
  spy_read_all   = $test$plusargs("spy_read_all");
  watchdog_limit = spy_read_all ? 4_000_000 : 2_200_000;
  bring_up();
  orbit = sm_active(ActOrbit);
  wait_x(sm_active(ActDepth) + 16);
  spy_check_status("after reset");

  // L1 accept, pre-trigger 32: an accept three rows after the arm is ignored, the one taken has
  // the crossing counter wrap inside the capture, and a read lands during the capture
  spy_arm(spy_control(7, int'(SpyOnAccept), 32), 3);
  t = row_with_bx(orbit - 10 - SpyTriggerLead, 2600);
  at(t, 1, CmdIdleCode);
  fork
    u_i2c.reg_write(RegSpyAddr, SpyAutoIncrement | 32'd40, ok, 1'b1, 1'b1);
    begin
      wait (u_i2c.parked);
      wait_until(t + SpyTriggerLead + 12 - HeldWriteLead);
      u_i2c.release_at = longint'($time) + 1000;
    end
  join
  held_w = u_i2c.write_sampled_w + 1;
  check(ok, "held SPY_ADDR write acknowledged");
  check(held_w > t + SpyTriggerLead && held_w < t + SpyTriggerLead + 31, $sformatf(
        "SPY_ADDR write in crossing %0d, inside the capture from %0d", held_w, t + SpyTriggerLead));
  spy_wait_done(400);
  check(sm_spy_stat(SpyStatEarly) == 1, "the accept before the pre-trigger part was full ignored");
  check(sm_spy_stat(SpyStatNotReady) == 1, "the read during the capture found it not ready");
  spy_read_current("after a read during the capture");
  spy_check_status("after the accept capture");
  spy_read_check(0, "accept", 31, 3);

  // a capture armed for accepts, read while armed, then re-armed for the register command with
  // pre-trigger 1; an accept after the re-arm no longer triggers
  spy_arm(spy_control(4, int'(SpyOnAccept), 0));
  wr(RegSpyControl, spy_control(5, int'(SpyOnCommand), 1));
  wr(RegCommand, 32'(1 << CmdBitSpyArm));
  check(sm_spy_stat(SpyStatRearms) == 1, "re-armed while armed");
  at(w_now + 10, 1, CmdIdleCode);
  wait_x(40);
  wr(RegCommand, 32'(1 << CmdBitSpyTrigger));
  x = u_i2c.write_sampled_w + 1;
  $display("[tb] spy trigger command in crossing %0d", x);
  spy_wait_done(400);
  spy_check_status("after the command capture");
  spy_read_check(1, "command", 0, 3);

  // BC0, pre-trigger 63: the capture ends with the row at aligned crossing 0
  spy_arm(spy_control(9, int'(SpyOnBc0), 63));
  spy_wait_done(orbit + 400);
  spy_check_status("after the BC0 capture");
  spy_read_check(2, "BC0", 63, 2);

  // an errored word on the link, pre-trigger 0: the first capture is re-armed while triggered, the
  // second has aligned crossing 0 inside it
  spy_arm(spy_control(10, int'(SpyOnError), 0));
  r = row_with_aligned(orbit - 20, 2800);
  spy_los_row(10, r);
  fork
    u_i2c.reg_write(RegCommand, 32'(1 << CmdBitSpyArm), ok, 1'b1, 1'b1);
    begin
      wait (u_i2c.parked);
      wait_until(r + 30 - HeldWriteLead);
      u_i2c.release_at = longint'($time) + 1000;
    end
  join
  held_w = u_i2c.write_sampled_w + 1;
  check(ok, "held re-arm acknowledged");
  check(held_w > r && held_w < r + 63, $sformatf(
        "re-arm in crossing %0d, inside the capture from %0d", held_w, r));
  check(sm_spy_stat(SpyStatRearms) == 2, "re-armed while triggered");
  r = row_with_aligned(orbit - 20, 300);
  spy_los_row(10, r);
  spy_wait_done(orbit + 800);
  spy_check_status("after the error capture");
  spy_read_check(3, "error", 0, 1);
  if (!spy_full(3)) spy_read(19, 2, "around aligned crossing 0");
  check(spy_read_status[0] == int'(StatusErrored), $sformatf(
        "trigger word of the error capture has status %0d, errored expected", spy_read_status[0]));

  // the link going out of sync, pre-trigger 32
  spy_arm(spy_control(11, int'(SpyOnOutOfSync), 32));
  wait_x(100);
  link_los[11] = 20;
  spy_wait_done(400);
  spy_check_status("after the out-of-sync capture");
  spy_read_check(4, "out-of-sync", 31, 3);

  // a single and a double error in the spy RAM; the double error flips two check bits, so the
  // word is returned as stored. Every earlier read found a clean word, so the counters hold the
  // model's counts since the reset.
  wr(RegAlarm, 32'((1 << AlarmEccCorrected) | (1 << AlarmEccUncorrectable)));
  address = spy_macro_address(5);
  check(address >= 0, "word 5 of the capture found at exactly one spy RAM address");
  if (address >= 0) begin
    spy_macro_flip(address, 3);
    sm_spy_upset(5, 64'h8, 1);
  end
  address = spy_macro_address(15);
  check(address >= 0, "word 15 of the capture found at exactly one spy RAM address");
  if (address >= 0) begin
    spy_macro_flip(address, AlignedW);
    spy_macro_flip(address, AlignedW + 3);
    sm_spy_upset(15, 64'h0, 2);
  end
  spy_read(5, 1, "with a single error");
  spy_read(15, 1, "with a double error");
  rd_counter(SpyCounterCorrected, v);
  check(longint'(v[15:0]) == sm_spy_stat(SpyStatCorrected), $sformatf(
        "spy corrected count %0d, model %0d", v[15:0], sm_spy_stat(SpyStatCorrected)));
  rd_counter(SpyCounterUncorrectable, v);
  check(longint'(v[15:0]) == sm_spy_stat(SpyStatUncorrectable), $sformatf(
        "spy uncorrectable count %0d, model %0d", v[15:0], sm_spy_stat(SpyStatUncorrectable)));
  rd(RegAlarm, v);
  check(v[AlarmEccCorrected] && v[AlarmEccUncorrectable], $sformatf(
        "ALARM %05x after the spy ECC errors, both ECC bits expected", v));

  $display(
      "[tb] spy: %0d arms (%0d re-arms), %0d triggers, %0d ignored early, %0d done, %0d reads (%0d not ready)",
      sm_spy_stat(SpyStatArms), sm_spy_stat(SpyStatRearms), sm_spy_stat(SpyStatTriggers),
      sm_spy_stat(SpyStatEarly), sm_spy_stat(SpyStatDone), sm_spy_stat(SpyStatReads), sm_spy_stat(
      SpyStatNotReady));
  check(sm_spy_stat(SpyStatTriggers) == 6 && sm_spy_stat(SpyStatDone) == 5,
        "six triggers and five captures done in the model");
  check(spy_full_reads == spy_full_expected && spy_full_reads > 0, $sformatf(
        "%0d captures read in full, %0d expected", spy_full_reads, spy_full_expected));
  check(sm_spy_stat(SpyStatOpen) == 0,
        "every captured word and trigger known exactly to the model");
endtask
