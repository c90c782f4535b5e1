module sey_pattern
  import sey_pkg::*;
#(
    parameter int Links = NumLinks
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
           sey_timing_if.unit         timing,
           sey_cfg_if.unit            cfg,
           sey_rx_if.monitor          rx,
           sey_aligned_if.dst         aligned_in,
           sey_inject_if.src          inject,
           sey_pattern_access_if.unit access,
           sey_prbs_if.unit           prbs,
           sey_spy_if.unit            spy,
    output logic                      ecc_single_o,
    output logic                      ecc_double_o,
    output logic                      spy_ecc_single_o,
    output logic                      spy_ecc_double_o,
    output logic                      prbs_error_o,
    output logic                      prbs_lock_loss_o,
    output logic                      playing_o,
    output logic                      seu_o
);

  localparam int RowW = Links * PatternWordW;
  localparam int LinkW = $clog2(Links);

  typedef struct packed {
    logic                    pending;
    logic                    active;
    logic                    stopped;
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

  logic                             stop;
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
  stub_t         [       Links-1:0] pattern_stub;
  logic          [       Links-1:0] pattern_single;
  logic          [       Links-1:0] pattern_double;

  logic          [    NumLinks-1:0] replace;

  logic          [       LinkW-1:0] access_link_q;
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
  // A stop holds off every start to the end of its crossing, because a test pulse comes a
  // cycle after a COMMAND stop of the same crossing.
  assign stop = cfg.pattern_stop | (playback.stopped & ~timing.xing);
  assign start = ~stop & (cfg.pattern_start | (cfg.pattern_on_test_pulse & timing.test_pulse));
  assign playback_read = timing.xing & (playback.pending | playback.active);
  assign read_address = playback.pending ? '0 : playback.address;
  assign last_reached = read_address >= cfg.pattern_last;

  always_comb begin
    playback_d = playback;
    playback_d.stopped = stop;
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
    for (int link = 0; link < Links; link++) begin
      ram_wmask[link*PatternWordW+:PatternWordW] = {PatternWordW{access.link == LinkIdxW'(link)}};
    end
  end

  assign ram_req   = playback_read | access_serve;
  assign ram_we    = access_serve & access.we;
  assign ram_addr  = access_serve ? access.addr : read_address;
  assign ram_wdata = {Links{access_code}};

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
  logic [1:0] row_stage_d;
  logic       row_stage_seu;

  assign row_stage_d = {after_xing ? played_q : inject_q, playback_read};

  sey_tmr_reg #(
      .Width(2)
  ) u_row_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (row_stage_d),
      .q_o       ({inject_q, played_q}),
      .mismatch_o(row_stage_seu)
  );

  // The row is registered as read and decoded in the following cycles, because the
  // aligner takes it only at its next row register. A decode in the read cycle would
  // not fit behind the macro clock-to-data time at the slow corner.
  always_ff @(posedge clk_i) begin
    if (played_q) begin
      pattern_code_q <= ram_rdata;
    end
  end

  for (genvar link = 0; link < Links; link++) begin : gen_decode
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

  // pattern words for the aligner's output register
  always_comb begin
    replace    = '0;
    inject.row = '0;
    for (int link = 0; link < Links; link++) begin
      replace[link] = inject_q & cfg.pattern_enable[link];
      inject.row[link].stub = pattern_stub[link];
      if (pattern_double[link]) begin
        inject.row[link].status = StatusErrored;
      end else if (stub_valid(pattern_stub[link])) begin
        inject.row[link].status = StatusValid;
      end else begin
        inject.row[link].status = StatusEmpty;
      end
    end
  end

  assign inject.replace = replace;

  // access read-back
  always_ff @(posedge clk_i) begin
    if (access_serve) begin
      access_link_q <= access.link[LinkW-1:0];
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
  assign playback_single = after_xing & |(replace[Links-1:0] & pattern_single);
  assign playback_double = after_xing & |(replace[Links-1:0] & pattern_double);

  // Playback reports in the cycle after the crossing strobe. A read-back event is decoded in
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

  // PRBS checkers, on the pair as the aligner takes it
  logic [Links-1:0] prbs_error;
  logic [Links-1:0] prbs_lock_loss;
  logic [Links-1:0] prbs_seu;

  for (genvar link = 0; link < Links; link++) begin : gen_prbs
    sey_prbs_check u_check (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .capture_i        (after_xing),
        .enable_i         (cfg.prbs_enable[link]),
        .word_i           (rx.word[link]),
        .error_clear_i    (prbs.error_clear[link] | cfg.clear_counters),
        .lock_loss_clear_i(prbs.lock_loss_clear[link] | cfg.clear_counters),
        .locked_o         (prbs.locked[link]),
        .error_o          (prbs_error[link]),
        .lock_loss_o      (prbs_lock_loss[link]),
        .error_count_o    (prbs.error_count[link]),
        .lock_loss_count_o(prbs.lock_loss_count[link]),
        .seu_o            (prbs_seu[link])
    );
  end

  // links left out of a reduced instance
  for (genvar link = Links; link < NumLinks; link++) begin : gen_unused
    assign prbs.locked[link]          = 1'b0;
    assign prbs.error_count[link]     = '0;
    assign prbs.lock_loss_count[link] = '0;
  end

  // A link read in phase 0 delivers its pair only in the last cycle of a crossing. The events
  // wait for the next strobe and leave from a register in the cycle after it, so they are
  // counted in the next crossing, a stretched crossing included.
  logic prbs_error_pending_q;
  logic prbs_lock_loss_pending_q;
  logic prbs_error_q;
  logic prbs_lock_loss_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prbs_error_pending_q     <= 1'b0;
      prbs_lock_loss_pending_q <= 1'b0;
      prbs_error_q             <= 1'b0;
      prbs_lock_loss_q         <= 1'b0;
    end else begin
      if (after_xing) begin
        prbs_error_pending_q     <= |prbs_error;
        prbs_lock_loss_pending_q <= |prbs_lock_loss;
      end else if (timing.xing) begin
        prbs_error_pending_q     <= 1'b0;
        prbs_lock_loss_pending_q <= 1'b0;
      end
      prbs_error_q     <= timing.xing & prbs_error_pending_q;
      prbs_lock_loss_q <= timing.xing & prbs_lock_loss_pending_q;
    end
  end

  assign prbs_error_o     = prbs_error_q;
  assign prbs_lock_loss_o = prbs_lock_loss_q;

  // spy
  logic spy_seu;

  sey_spy u_spy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_i      (timing.xing),
      .phase_i     (timing.phase),
      .l1a_i       (timing.l1a),
      .arm_i       (cfg.spy_arm),
      .trigger_i   (cfg.spy_trigger),
      .link_i      (cfg.spy_link),
      .source_i    (cfg.spy_source),
      .pretrigger_i(cfg.spy_pretrigger),
      .aligned     (aligned_in),
      .spy         (spy),
      .ecc_single_o(spy_ecc_single_o),
      .ecc_double_o(spy_ecc_double_o),
      .seu_o       (spy_seu)
  );

  // the read-back multiplexer needs a power of two
  if (Links != 2 ** LinkW) begin : gen_links_check
    $error("sey_pattern: Links must be a power of two");
  end

  assign seu_o = after_xing_seu | playback_seu | access_seu | row_stage_seu | (|prbs_seu) | spy_seu;

endmodule
