module sey_output_fifo
  import sey_pkg::*;
#(
    parameter int Depth = OutFifoDepth
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    write_i,
    input  logic    [  StreamW-1:0] wdata_i,
    input  logic                    wlast_i,
    input  return_e                 wkind_i,
    input  logic                    flush_i,
    output logic    [OutLevelW-1:0] level_o,
    output logic    [  StreamW-1:0] m_axis_tdata_o,
    output logic                    m_axis_tvalid_o,
    input  logic                    m_axis_tready_i,
    output logic                    m_axis_tlast_o,
    output logic                    accept_o,
    output return_e                 kind_o,
    output logic                    data_single_o,
    output logic                    data_double_o,
    output logic                    framing_single_o,
    output logic                    framing_double_o,
    output logic                    seu_o
);

  localparam int AddrW = $clog2(Depth);
  localparam int PointerW = AddrW + 1;
  localparam int Slots = 3;
  localparam int Capacity = Slots + 1;
  localparam int CountW = $clog2(Capacity + 2);
  localparam int FramingCodes = 4;
  localparam int DistanceW = 4;
  localparam int CorrectableFlips = 2;
  localparam int CodeNotLast = 0;
  localparam int CodeCredit = 1;
  localparam int CodeRun = 2;

  // the pointers wrap at a power of two
  if (Depth != 2 ** AddrW) begin : gen_depth_check
    $error("sey_output_fifo needs a power of two words, not %0d", Depth);
  end

  typedef struct packed {
    logic [FramingW-1:0] framing;
    logic [StreamW-1:0]  data;
    logic                data_single;
    logic                data_double;
  } slot_t;

  typedef struct packed {
    logic             issued;
    logic             fetched;
    logic             port;
    logic [Slots-1:0] slots;
  } valid_t;

  typedef struct packed {
    logic [PointerW-1:0] write;
    logic [PointerW-1:0] read;
  } pointers_t;

  localparam logic [FramingCodes-1:0][FramingW-1:0] FramingCode = {
    FramingLastNone, FramingLastRun, FramingLastCredit, FramingNotLast
  };

  logic      [          2:0] seu;

  // pointers, pipeline valids and level
  pointers_t                 pointers_q;
  pointers_t                 pointers_d;
  valid_t                    valid_q;
  valid_t                    valid_d;
  logic      [OutLevelW-1:0] level_q;
  logic      [OutLevelW-1:0] level_d;

  sey_tmr_reg #(
      .Width($bits(pointers_t))
  ) u_pointers (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (pointers_d),
      .q_o       (pointers_q),
      .mismatch_o(seu[0])
  );

  sey_tmr_reg #(
      .Width($bits(valid_t))
  ) u_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (valid_d),
      .q_o       (valid_q),
      .mismatch_o(seu[1])
  );

  sey_tmr_reg #(
      .Width(OutLevelW)
  ) u_level (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (level_d),
      .q_o       (level_q),
      .mismatch_o(seu[2])
  );

  assign seu_o   = |seu;
  assign level_o = level_q;

  // write side
  logic [OutDataCodeW-1:0] write_code;
  logic [    OutWordW-1:0] write_word;
  logic [    OutWordW-1:0] read_word;
  logic [    PointerW-1:0] stored;
  logic [      CountW-1:0] in_flight;
  logic                    issue;

  sey_secded_enc #(
      .DataW (StreamW),
      .CheckW(OutDataCheckW)
  ) u_encode (
      .data_i(wdata_i),
      .code_o(write_code)
  );

  assign write_word = {framing_encode(wlast_i, wkind_i), write_code};

  // The read address always holds a word written at an earlier edge, because the level rule
  // keeps at least one entry free when a word is written, so the two ports never meet.
  sey_ram_2p #(
      .Depth(Depth),
      .Width(OutWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_i),
      .waddr_i(pointers_q.write[AddrW-1:0]),
      .wdata_i(write_word),
      .re_i   (issue),
      .raddr_i(pointers_q.read[AddrW-1:0]),
      .rdata_o(read_word)
  );

  // read issue, bounded by the free places behind the RAM
  assign stored = pointers_q.write - pointers_q.read;
  always_comb begin
    in_flight = CountW'(valid_q.issued) + CountW'(valid_q.fetched) + CountW'(valid_q.port);
    for (int slot = 0; slot < Slots; slot++) begin
      in_flight += CountW'(valid_q.slots[slot]);
    end
  end

  assign issue = !flush_i && stored != '0 && in_flight < CountW'(Capacity);

  // RAM output register ahead of the decode
  logic  [OutWordW-1:0] fetched_q;
  slot_t                incoming;

  always_ff @(posedge clk_i) begin
    if (valid_q.issued) begin
      fetched_q <= read_word;
    end
  end

  sey_secded_dec #(
      .DataW (StreamW),
      .CheckW(OutDataCheckW)
  ) u_decode (
      .code_i  (fetched_q[OutDataCodeW-1:0]),
      .data_o  (incoming.data),
      .single_o(incoming.data_single),
      .double_o(incoming.data_double)
  );

  assign incoming.framing = fetched_q[OutWordW-1-:FramingW];

  // prefetch slots, oldest in slot 0, and the port register
  slot_t             slot_q        [Slots];
  slot_t             slot_d        [Slots];
  slot_t             shifted       [Slots];
  logic  [Slots-1:0] shifted_valid;
  slot_t             port_q;
  logic              port_free;
  logic              from_slot;
  logic              from_fetch;
  logic              append;

  assign port_free  = !valid_q.port || accept_o;
  assign from_slot  = port_free && valid_q.slots[0];
  assign from_fetch = port_free && !valid_q.slots[0] && valid_q.fetched;
  assign append     = valid_q.fetched && !from_fetch;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      shifted[slot] = slot_q[slot];
    end
    shifted_valid = valid_q.slots;
    if (from_slot) begin
      for (int slot = 0; slot < Slots - 1; slot++) begin
        shifted[slot] = slot_q[slot+1];
      end
      shifted_valid = valid_q.slots >> 1;
    end

    for (int slot = 0; slot < Slots; slot++) begin
      slot_d[slot] = shifted[slot];
    end
    valid_d.slots = shifted_valid;
    for (int slot = 0; slot < Slots; slot++) begin
      if (append && !shifted_valid[slot] && (slot == 0 || shifted_valid[slot-1])) begin
        slot_d[slot] = incoming;
        valid_d.slots[slot] = 1'b1;
      end
    end

    valid_d.issued  = issue;
    valid_d.fetched = valid_q.issued;
    valid_d.port    = port_free ? (valid_q.slots[0] || valid_q.fetched) : 1'b1;

    // a flush keeps only the word accepted in its cycle
    if (flush_i) begin
      valid_d.issued  = 1'b0;
      valid_d.fetched = 1'b0;
      valid_d.port    = 1'b0;
      valid_d.slots   = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_q[slot] <= slot_d[slot];
    end
    if (port_free) begin
      port_q <= from_slot ? slot_q[0] : incoming;
    end
  end

  // pointers and level
  always_comb begin
    pointers_d.write = pointers_q.write + PointerW'(write_i);
    pointers_d.read  = pointers_q.read + PointerW'(issue);
    level_d          = level_q + OutLevelW'(write_i) - OutLevelW'(accept_o);
    if (flush_i) begin
      pointers_d.read = pointers_q.write;
      level_d         = OutLevelW'(write_i);
    end
  end

  // framing decode at the port register
  logic [FramingCodes-1:0] near;
  logic [FramingCodes-1:0] exact;

  function automatic logic [DistanceW-1:0] distance(logic [FramingW-1:0] a, logic [FramingW-1:0] b);
    logic [DistanceW-1:0] count;
    count = '0;
    for (int index = 0; index < FramingW; index++) begin
      count += DistanceW'(a[index] ^ b[index]);
    end
    return count;
  endfunction

  for (genvar code = 0; code < FramingCodes; code++) begin : gen_code
    assign near[code] = distance(port_q.framing, FramingCode[code]) <= DistanceW'(CorrectableFlips);
    assign exact[code] = port_q.framing == FramingCode[code];
  end

  // a field far from every code word is taken as a last word that returns nothing
  always_comb begin
    kind_o = ReturnNone;
    if (near[CodeCredit]) begin
      kind_o = ReturnCredit;
    end else if (near[CodeRun]) begin
      kind_o = ReturnRun;
    end
  end

  assign m_axis_tvalid_o  = valid_q.port && rst_ni;
  assign m_axis_tdata_o   = port_q.data & {StreamW{m_axis_tvalid_o}};
  assign m_axis_tlast_o   = !near[CodeNotLast] && m_axis_tvalid_o;
  assign accept_o         = m_axis_tvalid_o && m_axis_tready_i;
  assign data_single_o    = port_q.data_single;
  assign data_double_o    = port_q.data_double;
  assign framing_single_o = |near && ~|exact;
  assign framing_double_o = ~|near;

endmodule
