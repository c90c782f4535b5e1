// fragments seen at both output ports, the merge rule and the accounting of the output-sharing tests

localparam int ShareOutputs = 2;
localparam int ShareFlagLostBit = 8 + 1;
localparam int ShareHeadRestartLo = 8 + FlagRestartsLo;
localparam int ShareTailRestartLo = 20 + FlagRestartsLo;
localparam int ShareStatusWordsW = 10;
localparam int ShareStatusCreditsLo = 16;
localparam int ShareStatusRunBit = 21;
localparam int ShareStatusWritingBit = 22;
localparam int ShareStatusFlushBit = 23;
localparam int ShareStatusEnableBit = 24;
localparam int ShareHeldWordsMax = 371;
localparam int ShareReadoutInUseW = 7;
localparam int ShareReadoutThrottleBit = 8;

typedef struct {
  int port;
  logic [31:0] header0;
  logic [31:0] header2;
  logic [31:0] trailer0;
  longint w_last;
} share_frag_t;

typedef struct {
  int restarts;
  int evt;
} share_key_t;

bit share_watch = 0;
share_frag_t share_seen[ShareOutputs][$];
int share_words_now[ShareOutputs];
logic [31:0] share_head[ShareOutputs][3];
logic [31:0] share_prev[ShareOutputs];
bit share_waiting[ShareOutputs];
int share_valid_falls[ShareOutputs];
longint share_throttle_cycles = 0;
longint share_reset_edges = 0;
int share_reset_cycles_checked = 0;

// accepts and restarts scheduled by share_at, for the expected sequence
int share_sched[longint];

function automatic void share_clear();
  for (int p = 0; p < ShareOutputs; p++) begin
    share_seen[p].delete();
    share_words_now[p] = 0;
    share_valid_falls[p] = 0;
  end
endfunction

function automatic void share_take(input int port, input logic valid, input logic ready,
                                   input logic [31:0] data, input logic last);
  // a valid that falls without a handshake ends the fragment in progress, as a flush does
  if (share_waiting[port] && !valid) begin
    share_valid_falls[port]++;
    share_words_now[port] = 0;
  end
  share_waiting[port] = valid && !ready;
  if (!(valid && ready)) return;
  if (share_words_now[port] < 3) share_head[port][share_words_now[port]] = data;
  share_words_now[port]++;
  if (last) begin
    share_frag_t f;
    if (share_head[port][0][31:28] != 4'hA || share_prev[port][31:28] != 4'hE)
      check(1'b0, $sformatf("output %0d: fragment with header %08x and trailer %08x", port,
                            share_head[port][0], share_prev[port]));
    f.port = port;
    f.header0 = share_head[port][0];
    f.header2 = share_head[port][2];
    f.trailer0 = share_prev[port];
    f.w_last = w_now;
    share_seen[port].push_back(f);
    share_words_now[port] = 0;
  end
  share_prev[port] = data;
endfunction

// a handshake is judged between the falling edge, where the sinks set ready, and the next rising edge
always @(negedge clk_core) begin
  if (share_watch) begin
    #100;
    if (throttle) share_throttle_cycles++;
    if (!rst_core_n) begin
      // from the first rising edge with the pin low every output of both ports is 0
      if (share_reset_edges > 0) begin
        share_reset_cycles_checked++;
        check(!tvalid && !tvalid1, $sformatf("both valids low in reset cycle %0d (%0d %0d)",
                                             share_reset_edges, tvalid, tvalid1));
        if (tdata != '0 || tlast || tdata1 != '0 || tlast1)
          check(1'b0, $sformatf("both ports' data and last 0 in reset cycle %0d", share_reset_edges));
      end
      for (int p = 0; p < ShareOutputs; p++) begin
        share_words_now[p] = 0;
        share_waiting[p]   = 1'b0;
      end
    end else begin
      share_take(0, tvalid, tready, tdata, tlast);
      share_take(1, tvalid1, tready1, tdata1, tlast1);
    end
  end
end

always @(posedge clk_core) begin
  if (rst_core_n) share_reset_edges = 0;
  else share_reset_edges++;
end

function automatic int share_restarts_of(input share_frag_t f);
  return int'(f.header2[ShareHeadRestartLo+:RestartsW]);
endfunction

function automatic int share_evt_of(input share_frag_t f);
  return int'(f.header0[EvtW-1:0]);
endfunction

function automatic bit share_lost_of(input share_frag_t f);
  return f.header2[ShareFlagLostBit];
endfunction

function automatic int share_count(input int port);
  return share_seen[port].size();
endfunction

function automatic int share_count_after(input int port, input longint w);
  int c = 0;
  foreach (share_seen[port][i]) if (share_seen[port][i].w_last > w) c++;
  return c;
endfunction

// an accept or command scheduled through at() and kept for the expected sequence
function automatic void share_at(input longint w, input int l1a, input int code);
  at(w, l1a, code);
  share_sched[w] = ((l1a & 1) << 3) | (code & 7);
endfunction

function automatic int share_sched_accepts();
  int n = 0;
  foreach (share_sched[w]) if (share_sched[w][3]) n++;
  return n;
endfunction

// the accept sequence of the scheduled commands, from a core reset on: every event-counter reset and
// Resync sets the event counter to 0 and steps the restart count before an accept of its crossing
function automatic void share_expected(output share_key_t expected[$]);
  int evt = 0, restarts = 0;
  expected.delete();
  foreach (share_sched[w]) begin
    int code = share_sched[w] & 7;
    if (code == CmdEcrCode || code == CmdResyncCode) begin
      evt = 0;
      restarts = (restarts + 1) % 4;
    end
    if (share_sched[w][3]) begin
      share_key_t k;
      k.restarts = restarts;
      k.evt = evt;
      expected.push_back(k);
      evt++;
    end
  end
endfunction

// the receiver's merge: of the two heads, the smaller ((count - E) mod 4, event counter) goes first,
// E being the restart count of the fragment passed on last; a drained stream holds nothing more
function automatic void share_merge(output share_frag_t merged[$], output int equal_heads);
  int i0 = 0, i1 = 0, e = 0;
  merged.delete();
  equal_heads = 0;
  while (i0 < share_seen[0].size() || i1 < share_seen[1].size()) begin
    int take;
    if (i0 >= share_seen[0].size()) take = 1;
    else if (i1 >= share_seen[1].size()) take = 0;
    else begin
      int d0, d1, v0, v1;
      d0 = (share_restarts_of(share_seen[0][i0]) - e + 4) % 4;
      d1 = (share_restarts_of(share_seen[1][i1]) - e + 4) % 4;
      v0 = share_evt_of(share_seen[0][i0]);
      v1 = share_evt_of(share_seen[1][i1]);
      if (v0 == v1) equal_heads++;
      take = (d1 < d0 || (d1 == d0 && v1 < v0)) ? 1 : 0;
    end
    if (take == 0) merged.push_back(share_seen[0][i0++]);
    else merged.push_back(share_seen[1][i1++]);
    e = share_restarts_of(merged[$]);
  end
endfunction

// header 2 and trailer 0 carry the same restart count
function automatic int share_restart_fields_differ();
  int differ = 0;
  for (int p = 0; p < ShareOutputs; p++)
  foreach (share_seen[p][i])
  if (share_seen[p][i].header2[ShareHeadRestartLo+:RestartsW] !=
      share_seen[p][i].trailer0[ShareTailRestartLo+:RestartsW])
    differ++;
  return differ;
endfunction

// the merged stream against the scheduled accepts, word for word in (restart count, event counter)
function automatic void share_check_schedule(input string what, output int equal_heads);
  share_frag_t merged[$];
  share_key_t expected[$];
  int bad, first_bad;
  share_merge(merged, equal_heads);
  share_expected(expected);
  bad = 0;
  first_bad = -1;
  for (int i = 0; i < merged.size() && i < expected.size(); i++)
  if (share_restarts_of(merged[i]) != expected[i].restarts || share_evt_of(merged[i]) !=
      expected[i].evt) begin
    if (first_bad < 0) first_bad = i;
    bad++;
  end
  $display("[tb] %s: %0d fragments on output 0, %0d on output 1, %0d merged, %0d expected", what,
           share_count(0), share_count(1), merged.size(), expected.size());
  $display("[tb] %s: %0d merge steps with equal event counters at both heads", what, equal_heads);
  check(merged.size() == expected.size(), $sformatf(
        "%s: %0d fragments merged, %0d accepts scheduled", what, merged.size(), expected.size()));
  check(bad == 0, $sformatf(
        "%s: %0d merged fragments out of place, first at %0d (restarts %0d evt %0d, expected %0d %0d)",
        what, bad, first_bad, first_bad >= 0 ? share_restarts_of(merged[first_bad]) : 0,
        first_bad >= 0 ? share_evt_of(merged[first_bad]) : 0,
        first_bad >= 0 ? expected[first_bad].restarts : 0,
        first_bad >= 0 ? expected[first_bad].evt : 0));
  check(share_restart_fields_differ() == 0, $sformatf(
        "%s: %0d fragments with header 2 and trailer 0 restart counts that differ", what,
        share_restart_fields_differ()));
endfunction

// with accepts at random and no restart: the merged stream counts up by one from first_evt
function automatic void share_check_consecutive(input string what, input int first_evt,
                                                input int restarts, input int accepts);
  share_frag_t merged[$];
  int equal_heads, bad, first_bad, lost;
  share_merge(merged, equal_heads);
  bad = 0;
  lost = 0;
  first_bad = -1;
  foreach (merged[i]) begin
    if (share_lost_of(merged[i])) lost++;
    if (share_evt_of(merged[i]) != first_evt + i || share_restarts_of(merged[i]) != restarts) begin
      if (first_bad < 0) first_bad = i;
      bad++;
    end
  end
  $display("[tb] %s: %0d fragments on output 0, %0d on output 1, %0d merged, %0d lost-event", what,
           share_count(0), share_count(1), merged.size(), lost);
  check(merged.size() == accepts, $sformatf(
        "%s: %0d fragments merged for %0d accepts", what, merged.size(), accepts));
  check(bad == 0, $sformatf(
        "%s: %0d merged fragments out of sequence, first at %0d (restarts %0d evt %0d)", what, bad,
        first_bad, first_bad >= 0 ? share_restarts_of(merged[first_bad]) : 0,
        first_bad >= 0 ? share_evt_of(merged[first_bad]) : 0));
  check(share_restart_fields_differ() == 0, $sformatf(
        "%s: header 2 and trailer 0 restart counts differ", what));
endfunction

// each output sends its own fragments in accept order
function automatic void share_check_port_order(input int port, input string what);
  int bad = 0;
  for (int i = 1; i < share_seen[port].size(); i++) begin
    int d = (share_restarts_of(share_seen[port][i]) - share_restarts_of(share_seen[port][i-1]) + 4)
        % 4;
    if (d == 0 && share_evt_of(share_seen[port][i]) <= share_evt_of(share_seen[port][i-1])) bad++;
  end
  check(bad == 0, $sformatf("%s: output %0d sends %0d fragments out of accept order", what, port,
                            bad));
endfunction

task automatic share_status(input int port, output logic [31:0] v);
  rd(RegOutputStatusBase + 8'(port), v);
  $display(
      "[tb] OUTPUT_STATUS %0d = %08x: %0d words, %0d credits, run %0d, writing %0d, flush %0d, enable %0d",
      port, v, v[ShareStatusWordsW-1:0], v[ShareStatusCreditsLo+:OutCreditsW],
      v[ShareStatusRunBit], v[ShareStatusWritingBit], v[ShareStatusFlushBit],
      v[ShareStatusEnableBit]);
endtask

task automatic share_counters(output logic [31:0] sent[ShareOutputs],
                              output logic [31:0] dropped[ShareOutputs]);
  for (int p = 0; p < ShareOutputs; p++) begin
    rd_counter(CounterBaseOutput + p, sent[p]);
    rd_counter(CounterBaseOutput + NumOutputs + p, dropped[p]);
  end
  $display("[tb] output counters: sent %0d %0d, dropped %0d %0d", sent[0][15:0], sent[1][15:0],
           dropped[0][15:0], dropped[1][15:0]);
  for (int p = 0; p < ShareOutputs; p++)
    void'(sm_output_check_counters(p, 32'(sent[p][15:0]), 32'(dropped[p][15:0])));
endtask

// waits until both ports have been quiet with ready held high for the given crossings
task automatic share_settle(input int quiet_crossings, input longint max_crossings = 20000);
  longint start, last_change;
  int c0, c1;
  start = w_now;
  last_change = w_now;
  c0 = share_count(0) + share_words_now[0];
  c1 = share_count(1) + share_words_now[1];
  while (w_now - last_change < quiet_crossings && w_now - start < max_crossings) begin
    wait_x(8);
    if (share_count(0) + share_words_now[0] != c0 || share_count(1) + share_words_now[1] != c1)
    begin
      last_change = w_now;
      c0 = share_count(0) + share_words_now[0];
      c1 = share_count(1) + share_words_now[1];
    end
  end
endtask
