// output FIFOs: fragments held behind both stalled outputs, then one word of one output upset in its
// macros; a FIFO word keeps bits 31:0 of data in the 512 x 32 macro, and its check bits (6:0) and
// framing field (15:7) in the 512 x 16 macro

localparam int SeuFifoAccepts = 4;
localparam int SeuFifoDataW = 32;
localparam int SeuFifoCodeW = SeuFifoDataW + OutDataCheckW;
localparam int SeuFifoFramingLow = OutDataCheckW;
localparam int SeuFifoPointerSpan = 2 * OutFifoDepth;
// crossings from the last window closing until every fragment of an episode is in its FIFO
localparam int SeuFifoSettle = 200;
localparam int SeuFifoDataCorrected = 0;
localparam int SeuFifoDataUncorrectable = 1;
localparam int SeuFifoFramingCorrected = 2;
localparam int SeuFifoFramingUncorrectable = 3;
localparam int SeuFifoEvents = 4;

int seu_fifo_data[NumOutputs] = '{default: -1};
int seu_fifo_code[NumOutputs] = '{default: -1};
int seu_fifo_expected[SeuFifoEvents];

// the FIFO macros of each output, from their paths and widths
function automatic bit seu_fifo_place(input int id);
  string path;
  int port;
  path = sey_sram_model_pkg::paths[id];
  if (!seu_path_has(path, "u_output_share")) return 1'b0;
  port = seu_path_index(path, "gen_output");
  if (port < 0 || port >= NumOutputs || sey_sram_model_pkg::words[id] != OutFifoDepth) return 1'b0;
  if (sey_sram_model_pkg::bits[id] == SeuFifoDataW && seu_fifo_data[port] < 0) seu_fifo_data[port] = id;
  else if (sey_sram_model_pkg::bits[id] == 16 && seu_fifo_code[port] < 0) seu_fifo_code[port] = id;
  else return 1'b0;
  return 1'b1;
endfunction

function automatic void seu_fifo_check_placed();
  for (int port = 0; port < NumOutputs; port++) begin
    check(seu_fifo_data[port] >= 0, $sformatf("data macro of output FIFO %0d", port));
    check(seu_fifo_code[port] >= 0, $sformatf("check and framing macro of output FIFO %0d", port));
  end
endfunction

// The specification gives no FIFO address for a word, so the pointers are read from the design.
// The read pointer leads the words already taken into the prefetch stage.
// The flattened netlist of gls_smoke has no such hierarchy, so SEY_GLS leaves the reads out.
function automatic void seu_fifo_pointers(input int port, output int read, output int write);
`ifndef SEY_GLS
  if (port == 0) begin
    read  = int'(u_dut.u_output_share.gen_output[0].u_fifo.pointers_q.read);
    write = int'(u_dut.u_output_share.gen_output[0].u_fifo.pointers_q.write);
  end else begin
    read  = int'(u_dut.u_output_share.gen_output[1].u_fifo.pointers_q.read);
    write = int'(u_dut.u_output_share.gen_output[1].u_fifo.pointers_q.write);
  end
`else
  $fatal(1, "seu_fifo_pointers reads the output FIFO pointers, which a netlist build does not have");
  read  = 0;
  write = 0;
`endif
endfunction

function automatic bit seu_fifo_framing_known(input logic [FramingW-1:0] framing);
  return framing == FramingNotLast || framing == FramingLastCredit || framing == FramingLastRun ||
      framing == FramingLastNone;
endfunction

task automatic seu_fifo_flip(input int port, input int address, input int index);
  if (index < SeuFifoDataW) sey_sram_model_pkg::flip(seu_fifo_data[port], address, index);
  else sey_sram_model_pkg::flip(seu_fifo_code[port], address, index - SeuFifoDataW);
endtask

task automatic seu_fifo_upset(input int kind);
  int saved_ppm, port, read, write, stored, offset, address, first, second;
  int start[NumOutputs];
  longint words[NumOutputs];
  longint first_accept, number;
  logic [63:0] data_image[], code_image[];
  logic [SeuFifoDataW-1:0] data, mask;
  logic [15:0] code;
  saved_ppm  = accept_ppm;
  accept_ppm = 0;
  wait_x(sm_active(ActWindow) + 8);
  drain();

  // both outputs stalled and empty, then fragments that alternate between them
  tready_stall  = 1;
  tready1_stall = 1;
  wait_x(2);
  for (int p = 0; p < NumOutputs; p++) begin
    seu_fifo_pointers(p, read, write);
    check(read == write, $sformatf("output FIFO %0d empty after the drain (%0d, %0d)", p, read, write));
    start[p] = write;
    words[p] = smd_output_stat(p, OutWords);
  end
  first_accept = w_now + 4;
  for (int i = 0; i < SeuFifoAccepts; i++) at(first_accept + i * SeuEpisodeGap, 1, CmdIdleCode);
  wait_until(first_accept + (SeuFifoAccepts - 1) * SeuEpisodeGap + MatchOffsetK +
             sm_active(ActWindow) + SeuFifoSettle);

  port = int'(xorshift(seu_rng) % NumOutputs);
  seu_fifo_pointers(port, read, write);
  stored = (write - read + SeuFifoPointerSpan) % SeuFifoPointerSpan;
  if (stored <= 0) begin
    port = 1 - port;
    seu_fifo_pointers(port, read, write);
    stored = (write - read + SeuFifoPointerSpan) % SeuFifoPointerSpan;
  end
  if (stored <= 0) begin
    $display("[tb] %s: no word waiting in either output FIFO, skipped", seu_kind_names[kind]);
    seu_skipped[kind]++;
  end else begin
    offset  = int'(xorshift(seu_rng) % stored);
    address = (read + offset) % OutFifoDepth;
    number = words[port] +
        longint'((read + offset - start[port] + SeuFifoPointerSpan) % SeuFifoPointerSpan);
    sey_sram_model_pkg::dump(seu_fifo_data[port], data_image);
    sey_sram_model_pkg::dump(seu_fifo_code[port], code_image);
    data = data_image[address][SeuFifoDataW-1:0];
    code = code_image[address][15:0];
    check(sm_ecc_syndrome({code[OutDataCheckW-1:0], data}, SeuFifoDataW) == 0, $sformatf(
          "output FIFO %0d address %0d: data %08x check bits %02x decode",
          port,
          address,
          data,
          code[OutDataCheckW-1:0]
          ));
    check(seu_fifo_framing_known(code[15:SeuFifoFramingLow]), $sformatf(
          "output FIFO %0d address %0d: framing %09b is a code word",
          port,
          address,
          code[15:SeuFifoFramingLow]
          ));
    case (kind)
      SeuFifoDataSingle: begin
        seu_fifo_flip(port, address, int'(xorshift(seu_rng) % SeuFifoCodeW));
        seu_fifo_expected[SeuFifoDataCorrected]++;
      end
      SeuFifoDataDouble: begin
        // one data bit at least, so that the word sent differs and its fragment fails the CRC
        first  = int'(xorshift(seu_rng) % SeuFifoDataW);
        second = (first + 1 + int'(xorshift(seu_rng) % (SeuFifoCodeW - 1))) % SeuFifoCodeW;
        seu_fifo_flip(port, address, first);
        seu_fifo_flip(port, address, second);
        mask = '0;
        mask[first] = 1'b1;
        if (second < SeuFifoDataW) mask[second] = 1'b1;
        sm_seu_output_upset(port, number, data, mask);
        seu_fifo_expected[SeuFifoDataUncorrectable]++;
      end
      default: begin
        first = int'(xorshift(seu_rng) % FramingW);
        seu_fifo_flip(port, address, SeuFifoDataW + SeuFifoFramingLow + first);
        if (kind == SeuFifoFramingDouble) begin
          second = (first + 1 + int'(xorshift(seu_rng) % (FramingW - 1))) % FramingW;
          seu_fifo_flip(port, address, SeuFifoDataW + SeuFifoFramingLow + second);
        end
        seu_fifo_expected[SeuFifoFramingCorrected]++;
      end
    endcase
    $display("[tb] %s: output %0d address %0d (word %0d of the output, framing %09b) in crossing %0d",
             seu_kind_names[kind], port, address, number, code[15:SeuFifoFramingLow], w_now);
    seu_done[kind]++;
  end
  wait_x(2);
  tready_stall  = 0;
  tready1_stall = 0;
  drain();
  accept_ppm = saved_ppm;
endtask

// every credit back, the events of the FIFO words and the fragment counters of both outputs
task automatic seu_fifo_check_counters();
  logic [31:0] v;
  settle_outputs();
  rd(RegReadoutStatus, v);
  check(v[6:0] == 0, $sformatf("READOUT_STATUS %08x, no descriptor entry in use at the end", v));
  for (int event_index = 0; event_index < SeuFifoEvents; event_index++) begin
    rd_counter(CounterBaseMonitor + MonOutputCorrected + event_index, v);
    $display("[tb] monitor event %0d: counter %0d, expected %0d", MonOutputCorrected + event_index,
             v[15:0], seu_fifo_expected[event_index]);
    check(int'(v[15:0]) == seu_fifo_expected[event_index], $sformatf(
          "monitor event %0d counts %0d, expected %0d",
          MonOutputCorrected + event_index,
          v[15:0],
          seu_fifo_expected[event_index]
          ));
  end
  check(sm_seu_output_stat(OutputRepaired) == seu_fifo_expected[SeuFifoDataUncorrectable],
        $sformatf("%0d words with a data double error seen at the outputs, %0d upset",
                  sm_seu_output_stat(OutputRepaired), seu_fifo_expected[SeuFifoDataUncorrectable]));
  check(sm_seu_output_stat(OutputCrcFailed) == seu_fifo_expected[SeuFifoDataUncorrectable],
        $sformatf("%0d fragments failed their CRC, %0d data double errors",
                  sm_seu_output_stat(OutputCrcFailed), seu_fifo_expected[SeuFifoDataUncorrectable]));
  check_output_counters();
endtask
