// SEU campaign

import tb_seu_pkg::*;

// crossings of a campaign of every group, 1,250 for each entry of a round of upsets
localparam int SeuCrossings = 26250;
localparam int SeuMacroW = 64;
localparam int SeuDelayTiles = 1;
localparam int SeuPatternTiles = 10;
localparam int SeuRowTiles = 11;
localparam int SeuDescriptorTiles = 2;
localparam int SeuDescriptorCopies = 2;
localparam int SeuDelayWords = 256;
localparam int SeuLatencyWords = 1024;
localparam int SeuDescriptorWords = 64;
localparam int SeuDelayMinimum = 4;
localparam int SeuDelayReach = 80;
localparam int SeuPatternLink = 3;
localparam int SeuPatternWords = 2;
localparam int SeuEpisodeGap = 12;
// tries after the campaign for a kind with no upset, each of which may be skipped
localparam int SeuMakeUpAttempts = 4;
localparam int SeuCounterDescError = CounterBaseMonitor + MonDescError;
localparam longint SeuCoreEdgePs = CorePeriodPs / 2;
// core cycles between upsets, so that an rx-side mismatch has crossed into the core counter before
// the next upset and no two are counted in one cycle
localparam int SeuTmrGap = 12;

// injection kinds, in the order of the statistics
localparam int SeuDelaySingle = 0;
localparam int SeuDelayDouble = 1;
localparam int SeuLatencySingle = 2;
localparam int SeuLatencyDouble = 3;
localparam int SeuPatternSingle = 4;
localparam int SeuPatternDouble = 5;
localparam int SeuRingSingle = 6;
localparam int SeuRingDouble = 7;
localparam int SeuDescriptorSingle = 8;
localparam int SeuDescriptorDouble = 9;
localparam int SeuDescriptorBoth = 10;
localparam int SeuSpySingle = 11;
localparam int SeuSpyDouble = 12;
localparam int SeuCoordSingle = 13;
localparam int SeuCoordDouble = 14;
localparam int SeuFifoDataSingle = 15;
localparam int SeuFifoDataDouble = 16;
localparam int SeuFifoFramingSingle = 17;
localparam int SeuFifoFramingDouble = 18;
localparam int SeuKinds = 19;

// upset groups, each run as a test of its own with +seu_group=<name>; without the plusarg every
// group runs
localparam int SeuGroupRows = 0;
localparam int SeuGroupDescriptor = 1;
localparam int SeuGroupReadback = 2;
localparam int SeuGroupCoord = 3;
localparam int SeuGroupTmr = 4;
localparam int SeuGroupFifo = 5;
localparam int SeuGroups = 6;
// crossings of a campaign of voted registers alone
localparam int SeuTmrCrossings = 8000;
localparam int SeuSpyLink = 6;
localparam int SeuSpyPretrigger = 8;
localparam logic [NumLinks-1:0] SeuCoordEnabled = 16'h0011;

// macro model instances by the number they registered with, -1 until found
int seu_delay[NumLinks] = '{default: -1};
int seu_pattern[SeuPatternTiles] = '{default: -1};
int seu_latency[SeuRowTiles] = '{default: -1};
int seu_ring[SeuRowTiles] = '{default: -1};
int seu_descriptor[SeuDescriptorCopies][SeuDescriptorTiles] = '{default: -1};
logic [63:0] seu_rows[SeuRowTiles][];
int seu_spy = -1;
int seu_coord_macros = 0;
bit seu_coord_used[CoordEntries];
bit seu_coord_enabled_double = 1'b0;
int seu_coord_singles = 0;
int seu_unknown_macros = 0;
int seu_done[SeuKinds];
int seu_skipped[SeuKinds];
int seu_pattern_next = 0;
int unsigned seu_rng;
int seu_tmr_core = 0;
int seu_tmr_rx = 0;
bit seu_tmr_stop = 0;
bit seu_tmr_busy = 0;
bit seu_tmr_covered = 0;
bit seu_pattern_busy = 1;
bit seu_group_on[SeuGroups];

string seu_group_names[SeuGroups] = '{"rows", "desc", "readback", "coord", "tmr", "fifo"};

string seu_kind_names[SeuKinds] = '{
    "delay-line single",
    "delay-line double",
    "latency-buffer single",
    "latency-buffer double",
    "pattern single",
    "pattern double",
    "row-ring single",
    "row-ring double",
    "descriptor single",
    "descriptor double in one copy",
    "descriptor double in both copies",
    "spy single",
    "spy double",
    "coordinate-table single",
    "coordinate-table double",
    "output FIFO data single",
    "output FIFO data double",
    "output FIFO framing single",
    "output FIFO framing double"
};

`include "tb_top_seu_fifo.svh"

function automatic int seu_kind_group(input int kind);
  case (kind)
    SeuDescriptorSingle, SeuDescriptorDouble, SeuDescriptorBoth: return SeuGroupDescriptor;
    SeuPatternSingle, SeuPatternDouble, SeuSpySingle, SeuSpyDouble: return SeuGroupReadback;
    SeuCoordSingle, SeuCoordDouble: return SeuGroupCoord;
    SeuFifoDataSingle, SeuFifoDataDouble, SeuFifoFramingSingle, SeuFifoFramingDouble:
    return SeuGroupFifo;
    default: return SeuGroupRows;
  endcase
endfunction

// +seu_group takes one group name or several separated by commas
task automatic seu_select_groups();
  string list, name;
  int first;
  bit found;
  if (!$value$plusargs("seu_group=%s", list)) begin
    foreach (seu_group_on[g]) seu_group_on[g] = 1'b1;
    return;
  end
  first = 0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i < list.len() && list[i] != ",") continue;
    name  = list.substr(first, i - 1);
    first = i + 1;
    found = 1'b0;
    foreach (seu_group_names[g]) begin
      if (seu_group_names[g] == name) begin
        seu_group_on[g] = 1'b1;
        found = 1'b1;
      end
    end
    check(found, $sformatf("SEU group '%s' known", name));
  end
  foreach (seu_group_on[g]) if (seu_group_on[g]) $display("[tb] SEU group %s", seu_group_names[g]);
endtask

// the number in brackets after key in an instance path, -1 without one
function automatic int seu_path_index(input string path, input string key);
  int value;
  for (int i = 0; i + key.len() < path.len(); i++) begin
    if (path.substr(i, i + key.len() - 1) != key || path[i+key.len()] != "[") continue;
    value = 0;
    for (int j = i + key.len() + 1; j < path.len() && path[j] != "]"; j++)
    value = value * 10 + int'(path[j] - "0");
    return value;
  end
  return -1;
endfunction

function automatic bit seu_path_has(input string path, input string part);
  for (int i = 0; i + part.len() <= path.len(); i++)
  if (path.substr(i, i + part.len() - 1) == part) return 1'b1;
  return 1'b0;
endfunction

// sorts the registered macro models by what they hold, from their paths and sizes alone
task automatic seu_sort_macros();
  int tile, copy, link, words;
  string path;
  foreach (sey_sram_model_pkg::paths[i]) begin
    path  = sey_sram_model_pkg::paths[i];
    words = sey_sram_model_pkg::words[i];
    tile  = seu_path_index(path, "gen_tile");
    if (tile < 0) tile = 0;
    // the coordinate tables are the only 256 x 32 macros, told apart later by their contents
    if (words == CoordMacroWords && sey_sram_model_pkg::bits[i] == CoordMacroBits) begin
      seu_coord_macros++;
    end else if (seu_path_has(path, "u_output_share")) begin
      if (!seu_fifo_place(i)) seu_unknown_macros++;
    end else if (seu_path_has(path, "u_spy") && seu_spy < 0) begin
      // the spy sits inside the pattern unit, so it is placed before the pattern macros
      seu_spy = i;
    end else if (seu_path_has(path, "u_aligner") && words == SeuDelayWords) begin
      link = seu_path_index(path, "g_link");
      if (link >= 0 && link < NumLinks && tile < SeuDelayTiles) seu_delay[link] = i;
      else seu_unknown_macros++;
    end else if (seu_path_has(path, "u_pattern") && tile < SeuPatternTiles) begin
      seu_pattern[tile] = i;
    end else if (seu_path_has(path, "u_latency_buffer") && tile < SeuRowTiles) begin
      seu_latency[tile] = i;
    end else if (seu_path_has(path, "u_ring") && tile < SeuRowTiles) begin
      seu_ring[tile] = i;
    end else if (seu_path_has(path, "u_desc") && tile < SeuDescriptorTiles) begin
      copy = seu_path_index(path, "gen_copy");
      if (copy >= 0 && copy < SeuDescriptorCopies) seu_descriptor[copy][tile] = i;
      else seu_unknown_macros++;
    end else begin
      seu_unknown_macros++;
      $display("[tb] macro model %s (%0d words) not placed by the campaign", path, words);
    end
  end
  $display("[tb] %0d macro model instances registered, %0d not placed",
           sey_sram_model_pkg::paths.size(), seu_unknown_macros);
  for (int n = 0; n < NumLinks; n++)
    check(seu_delay[n] >= 0, $sformatf("delay line of link %0d", n));
  for (int t = 0; t < SeuPatternTiles; t++)
    check(seu_pattern[t] >= 0, $sformatf("pattern macro %0d", t));
  for (int t = 0; t < SeuRowTiles; t++) begin
    check(seu_latency[t] >= 0, $sformatf("latency-buffer macro %0d", t));
    check(seu_ring[t] >= 0, $sformatf("row-ring macro %0d", t));
  end
  for (int c = 0; c < SeuDescriptorCopies; c++)
    for (int t = 0; t < SeuDescriptorTiles; t++)
      check(seu_descriptor[c][t] >= 0, $sformatf("descriptor copy %0d macro %0d", c, t));
  check(seu_spy >= 0, "spy macro");
  seu_fifo_check_placed();
  check(seu_coord_macros == CoordTables, $sformatf(
        "%0d coordinate-table macros, expected %0d", seu_coord_macros, CoordTables));
  check(seu_unknown_macros == 0, "every macro model placed");
endtask

// the contents of every macro of the latency buffer or the ring
task automatic seu_load_rows(input bit ring);
  for (int t = 0; t < SeuRowTiles; t++)
    sey_sram_model_pkg::dump(ring ? seu_ring[t] : seu_latency[t], seu_rows[t]);
endtask

// one row of the loaded latency buffer or ring across its macros, link n's code word at bit 41n
function automatic logic [SeuRowTiles*SeuMacroW-1:0] seu_row_image(input int address);
  logic [SeuRowTiles*SeuMacroW-1:0] image;
  for (int t = 0; t < SeuRowTiles; t++) image[t*SeuMacroW+:SeuMacroW] = seu_rows[t][address];
  return image;
endfunction

function automatic logic [63:0] seu_row_word(input int address, input int link);
  logic [SeuRowTiles*SeuMacroW-1:0] image;
  image = seu_row_image(address);
  return 64'(image[EccWordW*link+:EccWordW]);
endfunction

task automatic seu_row_flip(input bit ring, input int address, input int link, input int index);
  int position;
  position = EccWordW * link + index;
  sey_sram_model_pkg::flip(ring ? seu_ring[position/SeuMacroW] : seu_latency[position/SeuMacroW],
                           address, position % SeuMacroW);
endtask

// how many known link words of the model's row w the stored row matches, -1 on any difference
function automatic int seu_row_match(input int address, input longint w);
  int known, status;
  int unsigned stub;
  logic [SeuRowTiles*SeuMacroW-1:0] image;
  image = seu_row_image(address);
  known = 0;
  for (int n = 0; n < NumLinks; n++) begin
    status = sm_row_status(w, n, stub);
    if (status < 0) continue;
    if (status == 3) stub = 0;
    if (image[EccWordW*n+:AlignedW] != {2'(status), stub}) return -1;
    known++;
  end
  return known;
endfunction

// investigation aid: the stored row against the model's rows around w
function automatic void seu_debug_row(input int address, input longint w);
  logic [SeuRowTiles*SeuMacroW-1:0] image;
  int status;
  int unsigned stub;
  if (!$test$plusargs("seu_debug")) return;
  image = seu_row_image(address);
  for (int n = 0; n < 3; n++) begin
    $display("[tb] debug address %0d link %0d: %011x", address, n, image[EccWordW*n+:EccWordW]);
    for (longint r = w - 6; r <= w + 2; r++) begin
      status = sm_row_status(r, n, stub);
      $display("[tb] debug   model row %0d link %0d: status %0d stub %08x", r, n, status, stub);
    end
  end
endfunction

// a link whose word of row w the model knows exactly, -1 if none
function automatic int seu_known_link(input longint w);
  int links[$];
  int unsigned stub;
  for (int n = 0; n < NumLinks; n++) if (sm_row_status(w, n, stub) >= 0) links.push_back(n);
  if (links.size() == 0) return -1;
  return links[xorshift(seu_rng)%links.size()];
endfunction

// two distinct check bits of a code word with the given data width
task automatic seu_two_check_bits(input int data_bits, output int first, output int second);
  first = data_bits + int'(xorshift(seu_rng) % EccCheckW);
  second = data_bits +
      int'((first - data_bits + 1 + xorshift(seu_rng) % (EccCheckW - 1)) % EccCheckW);
endtask

// the one address of a memory written between two looks, -1 unless exactly one changed
function automatic int seu_changed(input logic [63:0] earlier[], input logic [63:0] later[]);
  int found, hits;
  found = -1;
  hits  = 0;
  foreach (earlier[a]) begin
    if (earlier[a] !== later[a]) begin
      found = a;
      hits++;
    end
  end
  return hits == 1 ? found : -1;
endfunction

task automatic seu_snapshot(input int id, output logic [63:0] image[]);
  sey_sram_model_pkg::dump(id, image);
endtask

// delay lines: the word written in the last crossing, read a delay later

task automatic seu_delay_upset(input int errors);
  int candidates[$];
  int link, address, first, second, index;
  logic [63:0] earlier[], later[];
  logic [63:0] word;
  for (int n = 0; n < NumLinks; n++)
    if (last_status[n][9:8] == 2'd1 && int'(last_status[n][6:0]) >= SeuDelayMinimum)
      candidates.push_back(n);
  if (candidates.size() == 0) begin
    check(0, "a link with a delay of at least four crossings for delay-line upsets");
    return;
  end
  link = candidates[xorshift(seu_rng)%candidates.size()];
  seu_snapshot(seu_delay[link], earlier);
  wait_x(1);
  seu_snapshot(seu_delay[link], later);
  address = seu_changed(earlier, later);
  if (address < 0) begin
    seu_skipped[errors==1?SeuDelaySingle : SeuDelayDouble]++;
    return;
  end
  word = later[address];
  check(sm_ecc_syndrome(word[EccWordW-1:0], AlignedW) == 0, $sformatf(
        "delay line of link %0d, address %0d: %011x decodes as 34 data bits and 7 check bits",
        link,
        address,
        word[EccWordW-1:0]
        ));
  if (errors == 1) begin
    index = int'(xorshift(seu_rng) % EccWordW);
    sey_sram_model_pkg::flip(seu_delay[link], address, index);
  end else begin
    seu_two_check_bits(AlignedW, first, second);
    sey_sram_model_pkg::flip(seu_delay[link], address, first);
    sey_sram_model_pkg::flip(seu_delay[link], address, second);
  end
  void'(sm_seu_delay_word(link, word[StubW-1:0], errors, w_now, w_now + SeuDelayReach));
  if ($test$plusargs("seu_debug")) begin
    int status;
    int unsigned stub;
    $display("[tb] debug delay link %0d delay %0d address %0d word %011x at crossing %0d", link,
             last_status[link][6:0], address, word[EccWordW-1:0], w_now);
    fork
      begin
        longint w0;
        w0 = w_now;
        wait_x(SeuDelayReach);
        for (longint r = w0 - 300; r <= w_now; r++)
        for (int n = 0; n < NumLinks; n++) begin
          status = sm_row_status(r, n, stub);
          if (stub == word[StubW-1:0])
            $display("[tb] debug   stub found in model row %0d link %0d status %0d", r, n, status);
        end
        for (longint r = w0; r <= w0 + 30; r++) begin
          status = sm_row_status(r, link, stub);
          $display("[tb] debug   model row %0d link %0d: status %0d stub %08x", r, link, status,
                   stub);
        end
      end
    join_none
  end
  seu_done[errors==1?SeuDelaySingle : SeuDelayDouble]++;
endtask

// latency buffer: the row written in the last crossing, read D crossings after it was written

task automatic seu_latency_upset(input int errors);
  int address, link, first, second, index, known, best;
  longint row;
  logic [63:0] earlier[], later[];
  logic [63:0] word;
  int kind;
  kind = errors == 1 ? SeuLatencySingle : SeuLatencyDouble;
  seu_snapshot(seu_latency[0], earlier);
  wait_x(1);
  seu_snapshot(seu_latency[0], later);
  address = seu_changed(earlier, later);
  if (address < 0) begin
    seu_skipped[kind]++;
    return;
  end
  row  = -1;
  best = 0;
  seu_load_rows(1'b0);
  for (longint w = w_now - 4; w <= w_now; w++) begin
    known = seu_row_match(address, w);
    if (known > best) begin
      best = known;
      row  = w;
    end
  end
  check(
      row >= 0 && best >= NumLinks / 2, $sformatf(
      "latency-buffer address %0d written in crossing %0d holds a row of the model", address, w_now
      ));
  if (row < 0) return;
  link = seu_known_link(row);
  word = seu_row_word(address, link);
  check(sm_ecc_syndrome(word[EccWordW-1:0], AlignedW) == 0, $sformatf(
        "latency-buffer address %0d link %0d: %011x decodes", address, link, word[EccWordW-1:0]));
  if (errors == 1) begin
    index = int'(xorshift(seu_rng) % EccWordW);
    seu_row_flip(1'b0, address, link, index);
  end else begin
    seu_two_check_bits(AlignedW, first, second);
    seu_row_flip(1'b0, address, link, first);
    seu_row_flip(1'b0, address, link, second);
  end
  check(sm_seu_latency_word(row, link, errors, w_now) == 1, $sformatf(
        "model takes the latency-buffer upset of row %0d link %0d", row, link));
  seu_done[kind]++;
endtask

// pattern memory: words written at the start, each upset once and then read back

task automatic seu_pattern_upset(input int errors);
  int word, index, first, second, position;
  if (seu_pattern_next >= SeuPatternWords) begin
    seu_skipped[errors==1?SeuPatternSingle : SeuPatternDouble]++;
    return;
  end
  word = seu_pattern_next++;
  if (errors == 1) begin
    index = int'(xorshift(seu_rng) % PatternWordW);
    position = SeuPatternLink * PatternWordW + index;
    sey_sram_model_pkg::flip(seu_pattern[position/SeuMacroW], word, position % SeuMacroW);
    smp_upset(SeuPatternLink, word, index < StubW ? 32'(1) << index : 32'(0), 1);
    sm_seu_expect_ecc(MemPattern, 1, 0);
  end else begin
    seu_two_check_bits(StubW, first, second);
    position = SeuPatternLink * PatternWordW + first;
    sey_sram_model_pkg::flip(seu_pattern[position/SeuMacroW], word, position % SeuMacroW);
    position = SeuPatternLink * PatternWordW + second;
    sey_sram_model_pkg::flip(seu_pattern[position/SeuMacroW], word, position % SeuMacroW);
    smp_upset(SeuPatternLink, word, 0, 2);
    sm_seu_expect_ecc(MemPattern, 0, 1);
  end
  pattern_readback(SeuPatternLink, word);
  seu_done[errors==1?SeuPatternSingle : SeuPatternDouble]++;
endtask

// spy: one capture, then a single and a double error in two of its words, each read back; the
// expected word is the stored one decoded here

task automatic seu_spy_upsets();
  logic [31:0] v;
  logic [31:0] d[];
  logic [63:0] image[];
  logic [63:0] word;
  bit ok;
  longint cap;
  int address, first, second, errors, hits, location;
  if (seu_spy < 0) return;
  wr(RegSpyControl, 32'(SeuSpyLink | (int'(SpyOnCommand) << 4) | (SeuSpyPretrigger << 8)), 1'b0);
  wr(RegCommand, 32'(1 << CmdBitSpyArm), 1'b0);
  wait_x(2 * SeuSpyPretrigger);
  wr(RegCommand, 32'(1 << CmdBitSpyTrigger), 1'b0);
  wait_x(SpyDepth + 8);
  rd(RegSpyStatus, v);
  check(v[2:0] == 3'b100, $sformatf("SPY_STATUS %08x, done after the capture", v));
  for (int k = 0; k < 2; k++) begin
    errors  = k + 1;
    address = int'(xorshift(seu_rng) % SpyDepth);

    // the specification gives no macro address for a SPY_ADDR value, so the word read back clean is
    // found in the macro by its contents
    wr(RegSpyAddr, 32'(address), 1'b0);
    u_i2c.reg_read(RegSpyAddr, 2, d, ok, cap);
    check(ok, "I2C read of SPY_ADDR and SPY_DATA acknowledged");
    seu_snapshot(seu_spy, image);
    hits = 0;
    location = -1;
    foreach (image[a]) begin
      if (!ok || image[a][AlignedW-1:0] != {d[0][17:16], d[1]}) continue;
      location = a;
      hits++;
    end
    check(hits == 1, $sformatf(
          "spy word %0d (%08x, status %0d) found at %0d macro addresses",
          address,
          ok ? d[1] : 32'h0,
          ok ? d[0][17:16] : 2'd0,
          hits
          ));
    if (hits != 1) continue;
    word = image[location];
    check(sm_ecc_syndrome(word[EccWordW-1:0], AlignedW) == 0, $sformatf(
          "spy word %0d at macro address %0d: %011x decodes", address, location, word[EccWordW-1:0]));
    if (errors == 1) begin
      sey_sram_model_pkg::flip(seu_spy, location, int'(xorshift(seu_rng) % EccWordW));
      sm_seu_expect_ecc(MemSpy, 1, 0);
    end else begin
      seu_two_check_bits(AlignedW, first, second);
      sey_sram_model_pkg::flip(seu_spy, location, first);
      sey_sram_model_pkg::flip(seu_spy, location, second);
      sm_seu_expect_ecc(MemSpy, 0, 1);
    end
    wr(RegSpyAddr, 32'(address), 1'b0);
    u_i2c.reg_read(RegSpyAddr, 2, d, ok, cap);
    check(ok, "I2C read of SPY_ADDR and SPY_DATA acknowledged");
    if (ok) begin
      check(
          int'(d[0][5:0]) == address && d[0][17:16] == word[AlignedW-1:StubW] &&
                d[0][29] == 1'b0 && d[0][30] == (errors == 2),
          $sformatf(
          "SPY_ADDR %08x after a %0d-bit upset of word %0d (status %0d)",
          d[0],
          errors,
          address,
          word[AlignedW-1:StubW]
          ));
      check(d[1] == word[StubW-1:0], $sformatf(
            "spy word %0d read as %08x after a %0d-bit upset, stored %08x",
            address,
            d[1],
            errors,
            word[StubW-1:0]
            ));
    end
    seu_done[errors==1?SeuSpySingle : SeuSpyDouble]++;
  end
endtask

// row ring and descriptors: three accepts with both outputs disabled, and an upset of the last one,
// whose descriptor and rows the builder has not reached

task automatic seu_episode(input int kind);
  longint first_accept, last_accept, row;
  logic [63:0] earlier[], later[];
  int address, link, first, second, index, hits, copy, known;
  int saved_ppm;
  logic [1:0] saved_enable;
  saved_ppm  = accept_ppm;
  accept_ppm = 0;
  wait_x(sm_active(ActWindow) + 8);
  drain();

  // the builder waits at the first fragment's first word while no output is enabled; a stalled
  // ready would not hold it, because the empty output FIFOs take the three fragments whole
  saved_enable = 2'(sm_output_enable());
  set_outputs(2'b00);
  first_accept = w_now + 4;
  check(u_i2c.write_sampled_w + 1 < first_accept, $sformatf(
        "outputs disabled before the accept in crossing %0d", first_accept));
  last_accept  = first_accept + 2 * SeuEpisodeGap;
  for (int i = 0; i < 3; i++) at(first_accept + i * SeuEpisodeGap, 1, CmdIdleCode);
  // the last window closes in T + K + N - 1
  wait_until(last_accept + MatchOffsetK + sm_active(ActWindow) - 4);
  seu_snapshot(seu_descriptor[0][0], earlier);
  wait_until(last_accept + MatchOffsetK + sm_active(ActWindow) + 6);
  seu_snapshot(seu_descriptor[0][0], later);

  if (kind == SeuRingSingle || kind == SeuRingDouble) begin
    row = last_accept + MatchOffsetK - sm_active(ActDepth) + sm_active(ActWindow) - 1;
    address = -1;
    hits = 0;
    seu_load_rows(1'b1);
    for (int a = 0; a < RingDepth; a++) begin
      known = seu_row_match(a, row);
      if (known >= NumLinks / 2) begin
        address = a;
        hits++;
      end
    end
    if (hits != 1 && $test$plusargs("seu_debug")) begin
      int status;
      int unsigned stub;
      for (int n = 0; n < 2; n++) begin
        status = sm_row_status(row, n, stub);
        $display("[tb] debug ring row %0d link %0d: model status %0d stub %08x", row, n, status,
                 stub);
        for (int a = 0; a < RingDepth; a++)
        if (seu_row_word(a, n) [StubW-1:0] == stub)
          $display("[tb] debug   stub at ring address %0d: %011x", a, seu_row_word(a, n));
      end
    end
    check(hits == 1, $sformatf("row %0d found at %0d ring addresses", row, hits));
    link = seu_known_link(row);
    if (hits == 1 && link >= 0) begin
      check(sm_ecc_syndrome(seu_row_word(address, link), AlignedW) == 0, $sformatf(
            "ring address %0d link %0d decodes", address, link));
      if (kind == SeuRingSingle) begin
        index = int'(xorshift(seu_rng) % EccWordW);
        seu_row_flip(1'b1, address, link, index);
        hits = sm_seu_ring_word(row, link, 1);
      end else begin
        seu_two_check_bits(AlignedW, first, second);
        seu_row_flip(1'b1, address, link, first);
        seu_row_flip(1'b1, address, link, second);
        hits = sm_seu_ring_word(row, link, 2);
      end
      check(hits == 1, $sformatf("%0d windows of the model read row %0d", hits, row));
      seu_done[kind]++;
    end else begin
      seu_skipped[kind]++;
    end
  end else begin
    // a write of the same first half, or a second entry in the interval, leaves it unknown
    address = seu_changed(earlier, later);
    if (address < 0)
      $display(
          "[tb] %s: no single descriptor write seen for the accept in crossing %0d, skipped",
          seu_kind_names[kind],
          last_accept
      );
    if (address >= 0) begin
      if ($test$plusargs("seu_debug")) begin
        logic [63:0] low[], high[];
        for (int c = 0; c < SeuDescriptorCopies; c++) begin
          seu_snapshot(seu_descriptor[c][0], low);
          seu_snapshot(seu_descriptor[c][1], high);
          $display("[tb] debug descriptor copy %0d address %0d: %016x %016x", c, address,
                   high[address], low[address]);
        end
      end
      copy = int'(xorshift(seu_rng) % SeuDescriptorCopies);
      case (kind)
        SeuDescriptorSingle: begin
          index = int'(xorshift(seu_rng) % SeuMacroW);
          sey_sram_model_pkg::flip(seu_descriptor[copy][0], address, index);
          void'(sm_seu_descriptor(last_accept, copy == 0 ? 1 : 0, copy == 1 ? 1 : 0));
        end
        SeuDescriptorDouble: begin
          sey_sram_model_pkg::flip(seu_descriptor[copy][0], address, 0);
          sey_sram_model_pkg::flip(seu_descriptor[copy][0], address, 1);
          void'(sm_seu_descriptor(last_accept, copy == 0 ? 2 : 0, copy == 1 ? 2 : 0));
        end
        default: begin
          for (int c = 0; c < SeuDescriptorCopies; c++) begin
            sey_sram_model_pkg::flip(seu_descriptor[c][0], address, 0);
            sey_sram_model_pkg::flip(seu_descriptor[c][0], address, 1);
          end
          check(sm_seu_descriptor(last_accept, 2, 2) == 1, $sformatf(
                "model holds the accept of crossing %0d", last_accept));
        end
      endcase
      $display("[tb] %s: descriptor address %0d of the accept in crossing %0d",
               seu_kind_names[kind], address, last_accept);
      seu_done[kind]++;
    end else begin
      seu_skipped[kind]++;
    end
  end
  wait_x(2);
  set_outputs(saved_enable);
  drain();
  accept_ppm = saved_ppm;
endtask

// coordinate tables: singles in enabled and disabled tables in turn, one double in an enabled table so
// that COORD_STATUS latches a known entry, the other doubles in disabled tables, which are neither
// scrubbed nor counted

task automatic seu_coord_upset(input int errors);
  int link, entry, first, second;
  bit enabled;
  link = int'(xorshift(seu_rng) % NumLinks);
  if (errors == 1) begin
    while (SeuCoordEnabled[link] != (seu_coord_singles % 2 == 0)) link = (link + 1) % NumLinks;
    seu_coord_singles++;
  end else begin
    while (SeuCoordEnabled[link] == seu_coord_enabled_double) link = (link + 1) % NumLinks;
    seu_coord_enabled_double = 1'b1;
  end
  enabled = SeuCoordEnabled[link];
  entry = int'(xorshift(seu_rng) % CoordDepth);
  while (seu_coord_used[coord_index(link, entry)]) entry = (entry + 1) % CoordDepth;
  seu_coord_used[coord_index(link, entry)] = 1'b1;
  first = int'(xorshift(seu_rng) % CoordCodeW);
  if (errors == 1) begin
    coord_upset(link, entry, first, -1);
    if (enabled) coord_expect_corrected++;
  end else begin
    second = (first + 1 + int'(xorshift(seu_rng) % (CoordCodeW - 1))) % CoordCodeW;
    coord_upset(link, entry, first, second);
    if (enabled) begin
      coord_expect_uncorrectable++;
      coord_expect_status = CoordStatusLatched | 32'((link << CoordAddrW) | entry);
    end
  end
  seu_done[errors==1?SeuCoordSingle : SeuCoordDouble]++;
endtask

// triplicated registers

function automatic bit seu_core_edge(input longint edge_ps);
  return edge_ps % CorePeriodPs == SeuCoreEdgePs;
endfunction

// every register once in random order, then random registers until stopped
task automatic seu_tmr_campaign(input int spacing);
  int order[$];
  int pick, index, id;
  longint edge_ps;
  foreach (tb_seu_pkg::paths[i]) order.push_back(i);
  for (int i = order.size() - 1; i > 0; i--) begin
    pick = int'(xorshift(seu_rng) % (i + 1));
    index = order[i];
    order[i] = order[pick];
    order[pick] = index;
  end
  for (int i = 0; !seu_tmr_stop; i++) begin
    repeat (SeuTmrGap + int'(xorshift(seu_rng) % spacing)) @(negedge clk_core);
    if (seu_tmr_stop) break;
    if (i < order.size()) id = order[i];
    else id = int'(xorshift(seu_rng) % tb_seu_pkg::paths.size());
    seu_tmr_busy = 1;
    tb_seu_pkg::upset(id, 1 << (xorshift(seu_rng) % 3), int'(xorshift(seu_rng
                      ) % tb_seu_pkg::widths[id]), edge_ps);
    seu_tmr_busy = 0;
    if (i == order.size() - 1) seu_tmr_covered = 1;
    if (seu_core_edge(edge_ps)) begin
      seu_tmr_core++;
      sm_seu_expect_cycles(1);
    end else begin
      seu_tmr_rx++;
    end
  end
endtask

task automatic seu_check_counters();
  logic [31:0] v;
  longint expected;
  bit memory_on[NumMems];
  bit corrected, uncorrectable;
  memory_on = '{default: 1'b0};
  memory_on[MemDelay] = seu_group_on[SeuGroupRows];
  memory_on[MemLatency] = seu_group_on[SeuGroupRows];
  memory_on[MemRing] = seu_group_on[SeuGroupRows];
  memory_on[MemPattern] = seu_group_on[SeuGroupReadback];
  memory_on[MemSpy] = seu_group_on[SeuGroupReadback];
  memory_on[MemDesc] = seu_group_on[SeuGroupDescriptor];

  // Each counter read takes two I2C transactions, about 4,700 crossings, so only the memories of the
  // chosen groups are read. The ALARM bits below cover every memory.
  corrected = coord_expect_corrected > 0 || seu_fifo_expected[SeuFifoDataCorrected] > 0 ||
      seu_fifo_expected[SeuFifoFramingCorrected] > 0;
  uncorrectable = coord_expect_uncorrectable > 0 ||
      seu_fifo_expected[SeuFifoDataUncorrectable] > 0 ||
      seu_fifo_expected[SeuFifoFramingUncorrectable] > 0;
  for (int memory = 0; memory < NumMems; memory++) begin
    for (int kind = 0; kind < 2; kind++) begin
      expected = sm_seu_expected(2 * memory + kind);
      if (expected > 0 && kind == 0) corrected = 1'b1;
      if (expected > 0 && kind == 1) uncorrectable = 1'b1;
      if (!memory_on[memory]) continue;
      rd_counter(CounterBaseMonitor + MonEccBase + 2 * memory + kind, v);
      $display("[tb] memory %0d %s: counter %0d, model %0d", memory,
               kind == 0 ? "corrected" : "uncorrectable", v[15:0], expected);
      check(longint'(v[15:0]) == expected, $sformatf(
            "memory %0d %s count %0d, model %0d",
            memory,
            kind == 0 ? "corrected" : "uncorrectable",
            v[15:0],
            expected
            ));
    end
  end
  if (seu_group_on[SeuGroupDescriptor]) begin
    expected = sm_seu_expected(ExpDescriptor);
    rd_counter(SeuCounterDescError, v);
    check(longint'(v[15:0]) == expected, $sformatf(
          "descriptor errors %0d, model %0d", v[15:0], expected));
  end

  // every upset counts once, the rx-side ones through their link's event synchronizer
  expected = sm_seu_expected(ExpCycles) + seu_tmr_rx;
  if (expected > 16'hFFFF) expected = 16'hFFFF;
  rd(RegSeuCount, v);
  $display("[tb] SEU_COUNT %0d: %0d core-side upsets, %0d rx-side upsets", v[15:0], seu_tmr_core,
           seu_tmr_rx);
  check(longint'(v[15:0]) == expected, $sformatf("SEU_COUNT %0d, model %0d", v[15:0], expected));
  rd(RegAlarm, v);
  check(v[AlarmSeu] == (seu_tmr_core + seu_tmr_rx > 0), $sformatf("ALARM %05x, SEU bit", v));
  check(v[AlarmEccCorrected] == corrected && v[AlarmEccUncorrectable] == uncorrectable, $sformatf(
        "ALARM %05x, ECC bits, expected corrected %0d and uncorrectable %0d",
        v,
        corrected,
        uncorrectable
        ));
  check(v[AlarmDescError] == (sm_seu_expected(ExpDescriptor) > 0), $sformatf(
        "ALARM %05x, descriptor-error bit", v));
endtask

task automatic seu_inject(input int kind);
  case (kind)
    SeuDelaySingle, SeuDelayDouble: seu_delay_upset(kind == SeuDelaySingle ? 1 : 2);
    SeuLatencySingle, SeuLatencyDouble: seu_latency_upset(kind == SeuLatencySingle ? 1 : 2);
    SeuCoordSingle, SeuCoordDouble: seu_coord_upset(kind == SeuCoordSingle ? 1 : 2);
    SeuFifoDataSingle, SeuFifoDataDouble, SeuFifoFramingSingle, SeuFifoFramingDouble:
    seu_fifo_upset(kind);
    default: seu_episode(kind);
  endcase
  wait_x(SeuDelayReach + int'(xorshift(seu_rng) % 80));
  void'(sm_seu_delay_open(w_now));
endtask

// single-bit upsets in every macro kind, double-bit upsets at a lower rate, and a single-copy upset
// of every triplicated register, under the throughput traffic; +seu_group picks some of them
task automatic test_seu();
  int round[$];
  int selected[$];
  int kinds[$];
  int pick, kind, spacing, crossings, campaign;
  longint start;
  if (!$value$plusargs("seed=%d", seu_rng)) seu_rng = 1;
  seu_rng = seu_rng * 32'h3C6E_F372 + 32'h1B87_3593;
  seu_select_groups();
  bring_up();
  seu_sort_macros();
  $display("[tb] %0d triplicated registers registered", tb_seu_pkg::paths.size());
  check(tb_seu_pkg::paths.size() > 0, "triplicated registers registered");

  // pattern words to upset and read back; playback stays off
  if (seu_group_on[SeuGroupReadback]) begin
    wr(RegPatternAddr, 32'h8000_0000 | 32'(SeuPatternLink << 8));
    for (int i = 0; i < SeuPatternWords; i++) wr(RegPatternData, xorshift(seu_rng));
  end

  // every coordinate table filled, conversion on for some links
  if (seu_group_on[SeuGroupCoord]) begin
    coord_checking = 1'b1;
    coord_fill_all(seu_rng);
    coord_set_enable(SeuCoordEnabled);
  end
  wait_x(sm_active(ActDepth) + 16);

  // counts from here on; the writes above read words never written
  wr(RegCommand, 32'(1 << CmdBitClearCounters), 1'b0);
  wr(RegAlarm, 32'h3FFFF, 1'b0);
  if (seu_group_on[SeuGroupCoord]) begin
    wr(RegCounterClear, 32'(CoordCounterCorrected));
    wr(RegCounterClear, 32'(CoordCounterUncorrectable));
    wr(RegCoordStatus, CoordStatusLatched);
  end
  sm_seu_clear();

  // singles twice as often as doubles; a round holds every kind of the chosen groups but the
  // pattern and spy, and the campaign is shortened in proportion so that each kind sees as many
  // upsets as in a run of every group
  round = '{
      SeuDelaySingle,
      SeuDelaySingle,
      SeuDelayDouble,
      SeuLatencySingle,
      SeuLatencySingle,
      SeuLatencyDouble,
      SeuRingSingle,
      SeuRingSingle,
      SeuRingDouble,
      SeuDescriptorSingle,
      SeuDescriptorSingle,
      SeuDescriptorDouble,
      SeuDescriptorBoth,
      SeuCoordSingle,
      SeuCoordSingle,
      SeuCoordDouble,
      SeuFifoDataSingle,
      SeuFifoDataSingle,
      SeuFifoDataDouble,
      SeuFifoFramingSingle,
      SeuFifoFramingDouble
  };
  foreach (round[k]) if (seu_group_on[seu_kind_group(round[k])]) selected.push_back(round[k]);
  // a shorter campaign for investigation; the make targets never pass it
  if (!$value$plusargs("seu_crossings=%d", crossings)) crossings = SeuCrossings;
  campaign = crossings * selected.size() / round.size();
  if (selected.size() == 0 && seu_group_on[SeuGroupTmr]) campaign = SeuTmrCrossings;
  $display("[tb] campaign of %0d crossings", campaign);

  // the output FIFO and voted-register groups share fragments between both outputs
  if (seu_group_on[SeuGroupFifo] || seu_group_on[SeuGroupTmr]) begin
    set_outputs(2'b11);
    tready1_low_pct = 10;
  end
  tready_low_pct = 10;
  accept_ppm = 25000;
  start = w_now;
  spacing = 2 * campaign / (tb_seu_pkg::paths.size() + 1);
  if (spacing < 1) spacing = 1;
  if (seu_group_on[SeuGroupTmr]) begin
    fork
      seu_tmr_campaign(spacing);
    join_none
  end

  // pattern and spy words are read back over I2C, which takes thousands of crossings, so they run
  // beside the other upsets
  seu_pattern_busy = seu_group_on[SeuGroupReadback];
  if (seu_group_on[SeuGroupReadback]) begin
    fork
      begin
        for (int i = 0; i < SeuPatternWords; i++) begin
          wait_x(int'(xorshift(seu_rng) % (campaign / (2 * SeuPatternWords) + 1)));
          seu_pattern_upset(i == SeuPatternWords - 1 ? 2 : 1);
        end
        seu_spy_upsets();
        seu_pattern_busy = 0;
      end
    join_none
  end

  while (w_now - start < campaign) begin
    if (selected.size() == 0) begin
      wait_x(64);
      continue;
    end
    kinds = selected;
    while (kinds.size() > 0 && w_now - start < campaign) begin
      pick = int'(xorshift(seu_rng) % kinds.size());
      kind = kinds[pick];
      kinds.delete(pick);
      seu_inject(kind);
    end
  end

  // Kinds that the rounds never reached or only skipped are injected here until each has one upset.
  // The descriptor episodes each take two OUTPUT_ENABLE writes, so the shortened desc campaign ends
  // after about two of them.
  foreach (selected[k]) begin
    for (int attempt = 0; attempt < SeuMakeUpAttempts && seu_done[selected[k]] == 0; attempt++) begin
      $display("[tb] %s: no upset in the campaign, injected in crossing %0d",
               seu_kind_names[selected[k]], w_now);
      seu_inject(selected[k]);
    end
  end
  // every voted register once before the campaign stops
  if (seu_group_on[SeuGroupTmr]) wait (seu_tmr_covered);
  seu_tmr_stop = 1;
  wait (!seu_tmr_busy && !seu_pattern_busy);
  accept_ppm = 0;
  drain();
  wait_x(sm_active(ActDepth) + 16);
  check(sm_seu_delay_open(w_now + SeuDelayReach + 1) == 0,
        "every delay-line upset reached its row");
  if (seu_group_on[SeuGroupCoord]) coord_wait_scrub_pass($countones(SeuCoordEnabled));

  for (int k = 0; k < SeuKinds; k++) begin
    if (!seu_group_on[seu_kind_group(k)]) continue;
    $display("[tb] %s: %0d upsets, %0d skipped", seu_kind_names[k], seu_done[k], seu_skipped[k]);
    if (seu_spy >= 0 || (k != SeuSpySingle && k != SeuSpyDouble))
      check(seu_done[k] > 0, $sformatf("%s upsets injected", seu_kind_names[k]));
  end
  if (seu_group_on[SeuGroupTmr]) begin
    foreach (tb_seu_pkg::paths[i])
      check(tb_seu_pkg::upsets[i] > 0, $sformatf("register %s upset", tb_seu_pkg::paths[i]));
    $display("[tb] %0d triplicated registers, %0d single-copy upsets (%0d core side, %0d rx side)",
             tb_seu_pkg::paths.size(), seu_tmr_core + seu_tmr_rx, seu_tmr_core, seu_tmr_rx);
    foreach (tb_seu_pkg::paths[i])
    if (seu_coord_register(tb_seu_pkg::paths[i]) ||
        seu_path_has(tb_seu_pkg::paths[i], "u_coord_timing."))
      $display("[tb] %s: %0d single-copy upsets", tb_seu_pkg::paths[i], tb_seu_pkg::upsets[i]);
  end
  seu_check_counters();
  if (seu_group_on[SeuGroupFifo]) seu_fifo_check_counters();
  if (seu_group_on[SeuGroupCoord]) begin
    coord_expect_registers("at the end of the campaign", 1'b0);
    coord_report();
  end
endtask

// The specification gives no guarantee of one fragment per accept until a core reset after a
// two-copy upset of readout control state, the output share's included, and lets an upset of the
// crossing phase drop the byte of one strobe, so those registers are left out here. A two-copy upset of a unit's copy of the
// crossing strobe and phase has the unprotected outcome of that unit for one cycle, which this test
// does not cover.
function automatic bit seu_double_copy_bounded(input string path);
  return !seu_path_has(path, "u_trigger_matcher") && !seu_path_has(path, "u_event_buffer") &&
      !seu_path_has(path, "u_event_builder") && !seu_path_has(path, "u_output_share") &&
      !seu_path_has(path, "u_flywheel") &&
      !seu_path_has(path, "u_timing_copy") && !seu_path_has(path, "_timing.u_xing");
endfunction

// the link whose receiver holds the register, -1 for any other register
function automatic int seu_receiver_link(input string path);
  return seu_path_has(path, "u_link_rx") ? seu_path_index(path, "g_link") : -1;
endfunction

function automatic bit seu_fast_cmd_register(input string path);
  return seu_path_has(path, "u_fast_cmd");
endfunction

function automatic bit seu_latency_register(input string path);
  return seu_path_has(path, "u_latency_buffer");
endfunction

function automatic bit seu_regfile_register(input string path);
  return seu_path_has(path, "u_regfile");
endfunction

// the link whose PRBS checker holds the register, -1 for any other register
function automatic int seu_prbs_link(input string path);
  return seu_path_has(path, "u_pattern.gen_prbs[") ? seu_path_index(path, "gen_prbs") : -1;
endfunction

// the voted state of the coordinate tables, of their access port and COORD_ENABLE
function automatic bit seu_coord_register(input string path);
  return seu_path_has(path, "u_coord_lut.") || seu_path_has(path, "u_coord_port.") ||
      seu_path_has(path, "u_regfile.u_coord_enable.");
endfunction

// configuration registers of the register file by voter name, with their addresses
string seu_config_voters[] = '{
    "u_regfile.u_link_enable.",
    "u_regfile.u_pattern_enable.",
    "u_regfile.u_sync_control.",
    "u_regfile.u_order_slip.",
    "u_regfile.u_trunc_limit.",
    "u_regfile.u_throttle_high.",
    "u_regfile.u_throttle_low.",
    "u_regfile.u_pattern_control.",
    "u_regfile.u_align_timeout.",
    "u_regfile.u_guard.",
    "u_regfile.u_prbs_enable.",
    "u_regfile.u_coord_enable.",
    "u_regfile.u_spy_control.",
    "u_regfile.u_irq_mask.",
    "u_regfile.u_counter_select.",
    "u_regfile.u_output_enable.",
    "u_regfile.u_shadow.u_depth_",
    "u_regfile.u_shadow.u_window_",
    "u_regfile.u_shadow.u_orbit_",
    "u_regfile.u_shadow.u_offset_"
};
logic [RegAddrW-1:0] seu_config_addresses[] = '{
    RegLinkEnable,
    RegPatternEnable,
    RegSyncControl,
    RegRxControl,
    RegTruncLimit,
    RegThrottle,
    RegThrottle,
    RegPatternControl,
    RegAlignTimeout,
    RegAlignControl,
    RegPrbsEnable,
    RegCoordEnable,
    RegSpyControl,
    RegIrqMask,
    RegCounterSelect,
    RegOutputEnable,
    RegLatencyDepth,
    RegWindowSize,
    RegOrbitLength,
    RegGlobalOffset
};

// the configuration register that a voter holds, -1 for any other voter; active is set for the
// applied copy of a shadowed register
function automatic int seu_config_address(input string path, output bit active);
  active = seu_path_has(path, "_active.");
  foreach (seu_config_voters[i])
  if (seu_path_has(path, seu_config_voters[i])) return int'(seu_config_addresses[i]);
  return -1;
endfunction

// The test writes no configuration register after the bring-up, so the value in force is the reset
// value. An active shadow value is restored only by an apply, so a Resync follows the write, with the
// accepts held off until it has applied because an open window defers the apply.
task automatic seu_restore_config(input int address, input bit active);
  logic [31:0] v;
  longint resync;
  int saved_ppm;
  saved_ppm = accept_ppm;
  if (active) accept_ppm = 0;
  wr(RegAddrW'(address), sm_seu_register_reset(address));
  if (active) begin
    wait_x(MatchOffsetK + sm_active(ActWindow) + 4);
    resync = w_now + 4;
    at(resync, 0, CmdResyncCode);
    wait_until(resync + 20);
    rd(RegShadowStatus, v);
    check(v[1:0] == 2'b01, $sformatf(
          "SHADOW_STATUS %0b after the Resync that restores register %02x, expected applied",
          v[1:0],
          address
          ));
  end
  accept_ppm = saved_ppm;
endtask

// Receiver, fast-command, latency-buffer, register-file, coordinate and PRBS checkers assert the
// undisturbed behaviour of the state that these upsets change, so each is held off for a window
// after such an upset and the outcome is checked instead.
// The scope list of $assertoff and $asserton is ignored by Verilator 5.052, which switches every
// assertion, so the closed scopes are switched on first and the open ones off after. Every assertion
// is then off while any window is open.
localparam int SeuQuietCrossings = 64;
localparam int SeuFastCmdLink = -1;
localparam int SeuLatencyLink = -2;
localparam int SeuRegfileLink = -3;
localparam int SeuCoordLink = -4;
localparam int SeuOtherLink = -5;
// the PRBS checker of link n is SeuPrbsLink - n
localparam int SeuPrbsLink = -16;
// the table and port voters and COORD_ENABLE
localparam int SeuCoordVoters = 6;

int seu_quiet_link[NumLinks];
int seu_quiet_prbs[NumLinks];
int seu_quiet_fast_cmd = 0;
int seu_quiet_latency = 0;
int seu_quiet_regfile = 0;
int seu_quiet_coord = 0;
int seu_quiet_other = 0;
event seu_quiet_on;
event seu_quiet_off;

for (genvar n = 0; n < NumLinks; n++) begin : g_seu_quiet
  always @(seu_quiet_on)
    if (seu_quiet_link[n] == 0)
      $asserton(0, u_dut.g_link[n].u_link_rx.u_link_rx_chk);
  always @(seu_quiet_off)
    if (seu_quiet_link[n] > 0)
      $assertoff(0, u_dut.g_link[n].u_link_rx.u_link_rx_chk);
  always @(seu_quiet_on)
    if (seu_quiet_prbs[n] == 0)
      $asserton(0, u_dut.u_pattern.gen_prbs[n].u_check.u_prbs_check_chk);
  always @(seu_quiet_off)
    if (seu_quiet_prbs[n] > 0)
      $assertoff(0, u_dut.u_pattern.gen_prbs[n].u_check.u_prbs_check_chk);
end

always @(seu_quiet_on) if (seu_quiet_fast_cmd == 0) $asserton(0, u_dut.u_fast_cmd.u_fast_cmd_chk);
always @(seu_quiet_off)
  if (seu_quiet_fast_cmd > 0)
    $assertoff(0, u_dut.u_fast_cmd.u_fast_cmd_chk);

always @(seu_quiet_on)
  if (seu_quiet_latency == 0)
    $asserton(0, u_dut.u_latency_buffer.u_latency_buffer_chk);
always @(seu_quiet_off)
  if (seu_quiet_latency > 0)
    $assertoff(0, u_dut.u_latency_buffer.u_latency_buffer_chk);

always @(seu_quiet_on)
  if (seu_quiet_regfile == 0)
    $asserton(0, u_dut.u_slow_control.u_regfile.u_regfile_chk);
always @(seu_quiet_off)
  if (seu_quiet_regfile > 0)
    $assertoff(0, u_dut.u_slow_control.u_regfile.u_regfile_chk);

always @(seu_quiet_on)
  if (seu_quiet_coord == 0) begin
    $asserton(0, u_dut.u_coord_lut.u_coord_lut_chk);
    $asserton(0, u_dut.u_slow_control.u_coord_port.u_coord_port_chk);
  end
always @(seu_quiet_off)
  if (seu_quiet_coord > 0) begin
    $assertoff(0, u_dut.u_coord_lut.u_coord_lut_chk);
    $assertoff(0, u_dut.u_slow_control.u_coord_port.u_coord_port_chk);
  end

always @(seu_quiet_on) if (seu_quiet_other == 0) $asserton(0, u_dut);
always @(seu_quiet_off) if (seu_quiet_other > 0) $assertoff(0, u_dut);

task automatic seu_quiet_apply();
  ->seu_quiet_on;
  #1;
  ->seu_quiet_off;
  #1;
endtask

// opens the window of a link receiver, of the fast-command decoder (SeuFastCmdLink), of the
// latency buffer (SeuLatencyLink), of the register file (SeuRegfileLink), of the coordinate
// tables and their port (SeuCoordLink), of the PRBS checker of a link (SeuPrbsLink - link) or of
// the whole design (SeuOtherLink) before the upset, and closes it the given crossings later
task automatic seu_quiet_open(input int link, input int crossings);
  if (link == SeuFastCmdLink) seu_quiet_fast_cmd++;
  else if (link == SeuLatencyLink) seu_quiet_latency++;
  else if (link == SeuRegfileLink) seu_quiet_regfile++;
  else if (link == SeuCoordLink) seu_quiet_coord++;
  else if (link == SeuOtherLink) seu_quiet_other++;
  else if (link <= SeuPrbsLink) seu_quiet_prbs[SeuPrbsLink-link]++;
  else seu_quiet_link[link]++;
  seu_quiet_apply();
  fork
    begin
      wait_x(crossings);
      if (link == SeuFastCmdLink) seu_quiet_fast_cmd--;
      else if (link == SeuLatencyLink) seu_quiet_latency--;
      else if (link == SeuRegfileLink) seu_quiet_regfile--;
      else if (link == SeuCoordLink) seu_quiet_coord--;
      else if (link == SeuOtherLink) seu_quiet_other--;
      else if (link <= SeuPrbsLink) seu_quiet_prbs[SeuPrbsLink-link]--;
      else seu_quiet_link[link]--;
      seu_quiet_apply();
    end
  join_none
endtask

// two copies of one bit of one register, which the vote cannot correct, under traffic; fragment
// count, form and progress are checked, and after receiver upsets the readmission of the link
task automatic test_seu_double_copy();
  int eligible[$];
  int fast_cmd_eligible[$];
  int coord_eligible[$];
  int coord_upsets, coord_link, coord_entry;
  logic [AngleW-1:0] coord_angle;
  int picks, copies, spacing, id, link, fast_cmd_upsets, index, address, resyncs;
  bit active;
  bit counter_reset;
  longint edge_ps, last_receiver, last_restore;
  longint receiver_upset[NumLinks];
  logic [31:0] d[];
  bit ok;
  longint cap, start;
  if (!$value$plusargs("seed=%d", seu_rng)) seu_rng = 1;
  seu_rng = seu_rng * 32'h7A3D_2E91 + 32'h5BD1_E995;
  bring_up();
  foreach (tb_seu_pkg::paths[i])
    if (seu_double_copy_bounded(tb_seu_pkg::paths[i])) eligible.push_back(i);
  $display(
      "[tb] %0d triplicated registers registered, %0d with an outcome that keeps one fragment per accept",
      tb_seu_pkg::paths.size(), eligible.size());
  check(eligible.size() > 0, "triplicated registers registered");
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = 25000;
  wait_x(500);
  sm_seu_set_relaxed(1);
  picks = 40;
  spacing = 400;
  fast_cmd_upsets = 0;
  coord_upsets = 0;
  counter_reset = 1'b0;
  resyncs = 0;
  last_receiver = -1;
  last_restore = -1;
  for (int n = 0; n < NumLinks; n++) receiver_upset[n] = -1;
  foreach (eligible[i])
    if (seu_fast_cmd_register(tb_seu_pkg::paths[eligible[i]]))
      fast_cmd_eligible.push_back(eligible[i]);
  foreach (eligible[i])
    if (seu_coord_register(tb_seu_pkg::paths[eligible[i]])) coord_eligible.push_back(eligible[i]);
  check(coord_eligible.size() == SeuCoordVoters, $sformatf(
        "%0d voters of the coordinate tables, their port and COORD_ENABLE, expected %0d",
        coord_eligible.size(),
        SeuCoordVoters
        ));

  // The coordinate voters follow the random picks, each once, so that the draw of the random
  // picks stays the same.
  for (int i = 0; i < picks + coord_eligible.size() && eligible.size() > 0; i++) begin
    if (i < picks) id = eligible[xorshift(seu_rng)%eligible.size()];
    else id = coord_eligible[i-picks];
    // the last random pick is a fast-command register, so that the outcome of such an upset is
    // always seen
    if (i == picks - 1 && fast_cmd_eligible.size() > 0)
      id = fast_cmd_eligible[xorshift(seu_rng)%fast_cmd_eligible.size()];
    copies = 3 << (xorshift(seu_rng) % 2);
    if (copies == 6 && xorshift(seu_rng) % 2 == 0) copies = 5;
    link = seu_receiver_link(tb_seu_pkg::paths[id]);
    if (link >= 0) begin
      seu_quiet_open(link, SeuQuietCrossings);
      receiver_upset[link] = w_now;
      last_receiver = w_now;
    end else if (seu_fast_cmd_register(tb_seu_pkg::paths[id])) begin
      // the crossing counter goes on from the upset value until a counter reset, which is sent
      // inside a longer window because the decoder checker keeps its own count
      counter_reset = seu_path_has(tb_seu_pkg::paths[id], "u_fast_cmd.u_bx.");
      seu_quiet_open(SeuFastCmdLink, (counter_reset ? 2 : 1) * SeuQuietCrossings);
      fast_cmd_upsets++;
    end else if (seu_latency_register(tb_seu_pkg::paths[id])) begin
      // rows of other crossings or a wrong stale marking for up to D crossings, restored after
      seu_quiet_open(SeuLatencyLink, sm_active(ActDepth) + SeuQuietCrossings);
    end else if (seu_regfile_register(tb_seu_pkg::paths[id])) begin
      // an active shadow value changed without an apply, which the register-file checker forbids
      seu_quiet_open(SeuRegfileLink, SeuQuietCrossings);
    end
    if (seu_coord_register(tb_seu_pkg::paths[id])) begin
      seu_quiet_open(SeuCoordLink, SeuQuietCrossings);
      coord_upsets++;
    end
    // lock set or dropped with no capture, which the PRBS checker's own checker forbids
    if (seu_prbs_link(tb_seu_pkg::paths[id]) >= 0)
      seu_quiet_open(SeuPrbsLink - seu_prbs_link(tb_seu_pkg::paths[id]), SeuQuietCrossings);

    // The checker of any other unit also asserts transitions of its own logic that the upset value
    // bypasses (a spy read acknowledged with no request, for example), so every checker of the
    // design is held off for the window.
    if (seu_receiver_link(tb_seu_pkg::paths[id]) < 0 &&
        !seu_fast_cmd_register(tb_seu_pkg::paths[id]) &&
        !seu_latency_register(tb_seu_pkg::paths[id]) &&
        !seu_regfile_register(tb_seu_pkg::paths[id]) &&
        !seu_coord_register(tb_seu_pkg::paths[id]) && seu_prbs_link(tb_seu_pkg::paths[id]) < 0)
      seu_quiet_open(SeuOtherLink, SeuQuietCrossings);
    index = int'(xorshift(seu_rng) % tb_seu_pkg::widths[id]);
    tb_seu_pkg::upset(id, copies, index, edge_ps);
    $display("[tb] crossing %0d: copies %03b of bit %0d of %s upset", w_now, copies[2:0], index,
             tb_seu_pkg::paths[id]);
    if (counter_reset) begin
      at(w_now + SeuQuietCrossings, 0, CmdBcrCode);
      $display("[tb] crossing-counter reset in crossing %0d", w_now + SeuQuietCrossings);
      counter_reset = 1'b0;
    end

    // The upset value stays in force until software writes the register again, which is done
    // here after the spacing. A wrong orbit length would otherwise keep every link out of range.
    address = seu_config_address(tb_seu_pkg::paths[id], active);
    wait_x(spacing);
    if (address >= 0) begin
      seu_restore_config(address, active);
      if (active) resyncs++;
      last_restore = w_now;
      if (active)
        $display("[tb] crossing %0d: register %02x written back and applied by a Resync", w_now,
                 address);
      else $display("[tb] crossing %0d: register %02x written back", w_now, address);
    end
    wait_x(int'(xorshift(seu_rng) % spacing));
  end
  $display("[tb] %0d two-copy upsets of coordinate voters", coord_upsets);

  // COORD_ADDR written again, then one entry written and read back through the port
  coord_link = int'(xorshift(seu_rng) % NumLinks);
  coord_entry = int'(xorshift(seu_rng) % CoordDepth);
  coord_angle = coord_random_angle(seu_rng);
  coord_set_addr(coord_link, coord_entry, 1'b0);
  coord_write(coord_angle);
  coord_readback(coord_link, coord_entry, coord_angle, 1'b0,
                 "after the two-copy upsets of the coordinate voters");
  accept_ppm = 0;

  // a decoder upset can lose or add the accept of its crossing, and an event-counter upset moves the
  // count on, so each may leave one accept of the model without a fragment or one event number skipped
  start = w_now;
  while (sm_pending() > fast_cmd_upsets && w_now - start < 20000) wait_x(16);
  wait_x(sm_active(ActDepth) + 200);
  check(sm_pending() <= fast_cmd_upsets, $sformatf(
        "%0d accepts without a fragment after %0d fast-command upsets",
        sm_pending(),
        fast_cmd_upsets
        ));
  $display(
      "[tb] %0d fragments after the first upset, %0d event-counter jumps, %0d descriptor errors, %0d lost",
      sm_seu_relaxed_stat(RelaxedFragments), sm_seu_relaxed_stat(RelaxedEvtJumps),
      sm_seu_relaxed_stat(RelaxedDescriptor), sm_seu_relaxed_stat(RelaxedLost));
  check(sm_seu_relaxed_stat(RelaxedFragments) > 0, "fragments after the first upset");
  check(sm_seu_relaxed_stat(RelaxedEvtJumps) <= fast_cmd_upsets + resyncs, $sformatf(
        "%0d event-number jumps after %0d fast-command upsets and %0d Resyncs",
        sm_seu_relaxed_stat(
            RelaxedEvtJumps
        ),
        fast_cmd_upsets,
        resyncs
        ));

  // a receiver upset restarts at most its link, which the normal search readmits, and a restored
  // orbit length or offset is followed by a realign-all that admits every link
  if (last_receiver >= 0) begin
    wait_until((last_receiver > last_restore ? last_receiver : last_restore) +
               2 * sm_active(ActOrbit) + 1000);
    u_i2c.reg_read(RegLinkStatusBase, NumLinks, d, ok, cap);
    check(ok, "I2C burst read of LINK_STATUS");
    for (int n = 0; n < NumLinks; n++)
    if (receiver_upset[n] >= 0)
      check(ok && d[n][9:8] == 2'd1, $sformatf(
            "link %0d aligned again after its receiver upset in crossing %0d (LINK_STATUS %08x)",
            n,
            receiver_upset[n],
            ok ? d[n] : 32'h0
            ));
  end
endtask
