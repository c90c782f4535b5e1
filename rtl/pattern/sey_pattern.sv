module sey_pattern
  import sey_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
           sey_timing_if.unit         timing,
           sey_cfg_if.unit            cfg,
           sey_aligned_if.dst         aligned_in,
           sey_aligned_if.src         aligned_out,
           sey_pattern_access_if.unit access,
    output logic                      ecc_single_o,
    output logic                      ecc_double_o,
    output logic                      playing_o,
    output logic                      seu_o
);

  localparam int RowW = NumLinks * PatternWordW;

  typedef struct packed {
    logic                    pending;
    logic                    active;
    logic [PatternAddrW-1:0] address;
  } playback_t;

  typedef struct packed {
    logic served;
    logic write;
    logic ack;
  } access_state_t;

  logic                             after_xing;
  logic                             after_xing_seu;
  playback_t                        playback;
  playback_t                        playback_d;
  logic                             playback_seu;
  access_state_t                    access_state;
  access_state_t                    access_state_d;
  logic                             access_seu;

  logic                             start;
  logic                             playback_read;
  logic          [PatternAddrW-1:0] read_address;
  logic                             last_reached;
  logic                             access_serve;

  logic                             ram_req;
  logic                             ram_we;
  logic          [PatternAddrW-1:0] ram_addr;
  logic          [        RowW-1:0] ram_wdata;
  logic          [        RowW-1:0] ram_wmask;
  logic          [        RowW-1:0] ram_rdata;
  logic          [PatternWordW-1:0] access_code;

  logic                             played_q;
  logic                             inject_q;
  logic          [        RowW-1:0] pattern_code_q;
  stub_t         [    NumLinks-1:0] pattern_stub;
  logic          [    NumLinks-1:0] pattern_single;
  logic          [    NumLinks-1:0] pattern_double;

  logic          [    NumLinks-1:0] replace;
  aligned_row_t                     row_d;
  aligned_row_t                     row_q;
  logic                             held;
  logic                             held_d;
  logic                             held_seu;
  logic                             strobe;
  logic          [         BxW-1:0] bx_q;
  logic                             discontinuity_q;

  logic          [    LinkIdxW-1:0] access_link_q;
  logic          [PatternWordW-1:0] access_word;
  logic          [PatternWordW-1:0] access_code_q;
  stub_t                            access_stub;
  logic                             access_single;
  logic                             access_double;
  logic                             readback_q;

  logic                             playback_single;
  logic                             playback_double;
  logic                             access_single_event;
  logic                             access_double_event;
  logic                             ecc_single_q;
  logic                             ecc_double_q;

  // access phase: the cycle after timing.xing
  sey_tmr_reg #(
      .Width(1)
  ) u_after_xing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (timing.xing),
      .q_o       (after_xing),
      .mismatch_o(after_xing_seu)
  );

  // playback sequencer
  assign start = cfg.pattern_start | (cfg.pattern_on_test_pulse & timing.test_pulse);
  assign playback_read = timing.xing & (playback.pending | playback.active);
  assign read_address = playback.pending ? '0 : playback.address;
  assign last_reached = read_address >= cfg.pattern_last;

  always_comb begin
    playback_d = playback;
    if (timing.xing) begin
      playback_d.pending = 1'b0;
      if (playback.pending || playback.active) begin
        playback_d.active  = ~last_reached | cfg.pattern_loop;
        playback_d.address = last_reached ? '0 : read_address + 1'b1;
      end
    end
    if (start) begin
      playback_d.pending = 1'b1;
    end
    if (cfg.pattern_stop) begin
      playback_d.pending = 1'b0;
      playback_d.active  = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width($bits(playback_t))
  ) u_playback (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (playback_d),
      .q_o       (playback),
      .mismatch_o(playback_seu)
  );

  assign playing_o = playback.pending | playback.active;

  // indirect access, one per crossing in the cycle playback leaves free
  assign access_serve = after_xing & access.req & ~access_state.ack;

  always_comb begin
    access_state_d.served = access_serve;
    access_state_d.write  = access_serve & access.we;
    access_state_d.ack    = access_state.served;
  end

  sey_tmr_reg #(
      .Width($bits(access_state_t))
  ) u_access_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (access_state_d),
      .q_o       (access_state),
      .mismatch_o(access_seu)
  );

  // pattern memory, one row of all links per address
  sey_secded_enc #(
      .DataW (StubW),
      .CheckW(EccCheckW)
  ) u_access_enc (
      .data_i(access.wdata),
      .code_o(access_code)
  );

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      ram_wmask[link*PatternWordW+:PatternWordW] = {PatternWordW{access.link == LinkIdxW'(link)}};
    end
  end

  assign ram_req   = playback_read | access_serve;
  assign ram_we    = access_serve & access.we;
  assign ram_addr  = access_serve ? access.addr : read_address;
  assign ram_wdata = {NumLinks{access_code}};

  sey_ram_1p #(
      .Depth(PatternDepth),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .rdata_o(ram_rdata)
  );

  // playback row
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      played_q <= 1'b0;
      inject_q <= 1'b0;
    end else begin
      played_q <= playback_read;
      if (after_xing) begin
        inject_q <= played_q;
      end
    end
  end

  // The row is registered as read and decoded in the following cycles, because the
  // multiplexer takes it only at the next row strobe. A decode in the read cycle would
  // not fit behind the macro clock-to-data time at the slow corner.
  always_ff @(posedge clk_i) begin
    if (played_q) begin
      pattern_code_q <= ram_rdata;
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : gen_decode
    sey_secded_dec #(
        .DataW (StubW),
        .CheckW(EccCheckW)
    ) u_dec (
        .code_i  (pattern_code_q[link*PatternWordW+:PatternWordW]),
        .data_o  (pattern_stub[link]),
        .single_o(pattern_single[link]),
        .double_o(pattern_double[link])
    );
  end

  // pattern multiplexer
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      replace[link] = inject_q & cfg.pattern_enable[link];
      row_d[link]   = aligned_in.row[link];
      if (replace[link]) begin
        row_d[link].stub = pattern_stub[link];
        if (pattern_double[link]) begin
          row_d[link].status = StatusErrored;
        end else if (stub_valid(pattern_stub[link])) begin
          row_d[link].status = StatusValid;
        end else begin
          row_d[link].status = StatusEmpty;
        end
      end
    end
  end

  // The row goes out at the next phase 0. A stretched crossing has a third cycle between the
  // two, and the row waits through it so that the latency buffer keeps its write in phase 0.
  assign held_d = aligned_in.strobe | (held & ~timing.xing);

  sey_tmr_reg #(
      .Width(1)
  ) u_held (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (held_d),
      .q_o       (held),
      .mismatch_o(held_seu)
  );

  assign strobe = held & timing.xing;

  always_ff @(posedge clk_i) begin
    if (aligned_in.strobe) begin
      row_q           <= row_d;
      bx_q            <= aligned_in.bx;
      discontinuity_q <= aligned_in.discontinuity;
    end
  end

  assign aligned_out.row           = row_q;
  assign aligned_out.strobe        = strobe;
  assign aligned_out.bx            = bx_q;
  assign aligned_out.discontinuity = discontinuity_q;
  assign aligned_out.out_of_sync = '0;

  // access read-back
  always_ff @(posedge clk_i) begin
    if (access_serve) begin
      access_link_q <= access.link;
    end
  end

  assign access_word = ram_rdata[access_link_q*PatternWordW+:PatternWordW];

  // The word is registered as read and decoded in the acknowledge cycle, in which
  // the port takes it. A decode in the read cycle would not fit behind the macro
  // clock-to-data time at the slow corner.
  always_ff @(posedge clk_i) begin
    if (access_state.served && !access_state.write) begin
      access_code_q <= access_word;
    end
  end

  sey_secded_dec #(
      .DataW (StubW),
      .CheckW(EccCheckW)
  ) u_access_dec (
      .code_i  (access_code_q),
      .data_o  (access_stub),
      .single_o(access_single),
      .double_o(access_double)
  );

  assign access.ack = access_state.ack;
  assign access.rdata = access_double ? access_code_q[StubW-1:0] : access_stub;
  assign access.rdata_error = access_double;

  // memory error events
  assign playback_single = aligned_in.strobe & |(replace & pattern_single);
  assign playback_double = aligned_in.strobe & |(replace & pattern_double);

  // Playback reports in the strobe cycle, phase 1. A read-back event is decoded in
  // the acknowledge cycle, which can be phase 1, so it then waits one cycle to
  // avoid merging with a playback event.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      readback_q <= 1'b0;
    end else begin
      readback_q <= (access_state.served & ~access_state.write) | (readback_q & after_xing);
    end
  end

  assign access_single_event = readback_q & ~after_xing & access_single;
  assign access_double_event = readback_q & ~after_xing & access_double;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ecc_single_q <= 1'b0;
      ecc_double_q <= 1'b0;
    end else begin
      ecc_single_q <= playback_single | access_single_event;
      ecc_double_q <= playback_double | access_double_event;
    end
  end

  assign ecc_single_o = ecc_single_q;
  assign ecc_double_o = ecc_double_q;

  assign seu_o = after_xing_seu | playback_seu | access_seu | held_seu;

endmodule
