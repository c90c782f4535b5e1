module sey_event_builder
  import sey_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
           sey_cfg_if.unit                   cfg,
           sey_ebuf_if.builder               ebuf,
           sey_frag_if.builder               frag,
    output logic                             truncated_o,
    output logic                             desc_error_o,
    output logic                             evt_mismatch_o,
    output logic                             seu_o
);

  localparam int CrcW = 32;
  localparam logic [CrcW-1:0] CrcInit = 32'hFFFF_FFFF;
  localparam int LimitW = StubCountW;
  localparam int PatternW = NumLinks;
  localparam int NumVoters = 9;
  localparam int Header1PadW = StreamW - NumLinks - BxW;
  localparam int Trailer0PadW = StreamW - $bits(TrailerTag) - FlagsW - WordCountW;

  typedef enum logic [2:0] {
    StIdle   = 3'd0,
    StHead0  = 3'd1,
    StHead1  = 3'd2,
    StHead2  = 3'd3,
    StBody   = 3'd4,
    StTrail0 = 3'd5,
    StTrail1 = 3'd6
  } state_e;

  typedef struct packed {
    state_e state;
    logic   has_body;
    logic   run;       // the queue entry is a run entry
  } control_t;

  typedef struct packed {
    logic    last;
    return_e kind;
  } framing_t;

  typedef struct packed {
    framing_t           framing;
    logic [StreamW-1:0] data;
  } beat_t;

  typedef struct packed {
    framing_t out;
    framing_t skid;
  } stage_framing_t;

  logic  [NumVoters-1:0] seu;

  // output stage: a two-entry skid buffer keeps every ready registered
  logic                  in_ready;
  logic                  push;
  beat_t                 push_beat;
  logic  [  StreamW-1:0] out_data_q;
  logic  [  StreamW-1:0] skid_data_q;
  logic  [          1:0] valid_q;
  logic  [          1:0] valid_d;
  logic                  out_free;

  assign in_ready = !valid_q[1];
  assign out_free = !valid_q[0] || frag.ready;

  always_comb begin
    valid_d = valid_q;
    if (out_free) begin
      valid_d[0] = valid_q[1] || push;
      valid_d[1] = 1'b0;
    end else if (push) begin
      valid_d[1] = 1'b1;
    end
  end

  sey_tmr_reg #(
      .Width(2)
  ) u_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (valid_d),
      .q_o       (valid_q),
      .mismatch_o(seu[0])
  );

  // the data words are plain, their last flag and return kind are voted
  stage_framing_t framing_q;
  stage_framing_t framing_d;

  always_comb begin
    framing_d = framing_q;
    if (out_free) begin
      framing_d.out = valid_q[1] ? framing_q.skid : push_beat.framing;
    end
    if (!out_free && push) begin
      framing_d.skid = push_beat.framing;
    end
  end

  sey_tmr_reg #(
      .Width($bits(stage_framing_t))
  ) u_framing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (framing_d),
      .q_o       (framing_q),
      .mismatch_o(seu[7])
  );

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= valid_q[1] ? skid_data_q : push_beat.data;
    end
    if (!out_free && push) begin
      skid_data_q <= push_beat.data;
    end
  end

  assign frag.valid = valid_q[0];
  assign frag.data  = out_data_q;
  assign frag.last  = framing_q.out.last;
  assign frag.kind  = framing_q.out.kind;

  // control state
  control_t                      control_q;
  control_t                      control_d;
  logic         [      EvtW-1:0] own_evt_q;
  logic         [      EvtW-1:0] own_evt_d;
  logic                          own_evt_en;
  logic         [ RestartsW-1:0] own_restarts_q;
  logic         [ RestartsW-1:0] restarts_new;
  return_e                       fragment_kind;
  logic         [ RunCountW-1:0] remaining_q;
  logic         [ RunCountW-1:0] remaining_d;
  logic                          remaining_en;
  logic         [    LimitW-1:0] limit_q;
  logic         [    LimitW-1:0] limit_d;
  logic         [    LimitW-1:0] sent_q;
  logic         [    LimitW-1:0] sent_d;
  logic                          sent_en;
  logic         [WordCountW-1:0] words_q;
  logic         [WordCountW-1:0] words_d;

  // descriptor fields of the fragment in progress
  logic         [   WindowW-1:0] window_q;
  logic         [       BxW-1:0] bx_q;
  logic         [  NumLinks-1:0] error_summary_q;
  logic         [  NumLinks-1:0] link_mask_q;
  logic         [StubCountW-1:0] stub_count_q;
  logic         [    FlagsW-1:0] flags_q;
  logic         [    FlagsW-1:0] trailer_flags;
  logic                          dropped_q;
  logic                          ring_error_q;
  logic         [      CrcW-1:0] crc_q;
  logic         [      CrcW-1:0] crc_base;
  logic         [      CrcW-1:0] crc_next;

  // descriptor accept
  // the ring start address of a window is used by the event buffer only
  /* verilator lint_off UNUSEDSIGNAL */
  window_desc_t                  window_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  run_desc_t                     run_desc;
  logic                          run_empty;
  logic                          fragment_done;
  logic                          desc_take;
  logic                          mismatch;
  logic         [    LimitW-1:0] limit_active;
  logic         [   WindowW-1:0] window_active;
  logic         [    FlagsW-1:0] flags_new;

  assign window_desc = window_desc_t'(ebuf.desc.body);
  assign run_desc = run_desc_t'(ebuf.desc.body[RunDescW-1:0]);
  assign run_empty = run_desc.count == '0;
  assign fragment_done = control_q.state == StTrail1 && push && remaining_q == RunCountW'(1);
  // no descriptor is taken while the builder is held in reset
  assign ebuf.desc_ready = rst_ni && (control_q.state == StIdle ||
      (control_q.state == StTrail1 && in_ready && remaining_q == RunCountW'(1)));
  assign desc_take = ebuf.desc_valid && ebuf.desc_ready;
  assign mismatch = !ebuf.desc_error && !ebuf.desc.evt_restart && ebuf.desc.evt != own_evt_q;

  assign limit_active = window_desc.trunc_limit;
  assign window_active = (cfg.window == '0) ? WindowW'(1) :
      (cfg.window > WindowW'(WindowMax)) ? WindowW'(WindowMax) : cfg.window;

  // a descriptor that failed to decode keeps the count of the fragment before it
  assign restarts_new = ebuf.desc_error ? own_restarts_q : ebuf.desc.restarts;

  always_comb begin
    flags_new = '0;
    flags_new[FlagRestartsLo+:RestartsW] = restarts_new;
    if (ebuf.desc_error) begin
      flags_new[FlagDescError] = 1'b1;
    end else begin
      flags_new[FlagEvtMismatch] = mismatch;
      if (ebuf.desc.is_run) begin
        flags_new[FlagLost] = 1'b1;
      end else begin
        flags_new[FlagTruncated] = window_desc.stub_count > limit_active;
        flags_new[FlagStale] = window_desc.stale;
      end
    end
  end

  // crossing word with the words past the limit marked as dropped
  logic [PatternW-1:0] present;
  logic [PatternW-1:0] dropped;
  logic [  LimitW-1:0] budget;
  logic [  LimitW-1:0] ahead;
  logic                stub_keep;

  assign present = ebuf.item_data[StreamW-1-:PatternW] | ebuf.item_data[PatternW-1:0];
  assign budget = limit_q - sent_q;
  assign stub_keep = sent_q < limit_q;

  always_comb begin
    dropped = '0;
    ahead   = '0;
    for (int link = 0; link < NumLinks; link++) begin
      dropped[link] = present[link] && ahead >= budget;
      ahead = ahead + LimitW'(present[link]);
    end
  end

  // Every word carries the return of its fragment. Only the last fragment of a run gives back the
  // run entry.
  always_comb begin
    if (!control_q.run) begin
      fragment_kind = ReturnCredit;
    end else if (remaining_q == RunCountW'(1)) begin
      fragment_kind = ReturnRun;
    end else begin
      fragment_kind = ReturnNone;
    end
  end

  // word sequence
  always_comb begin
    push = 1'b0;
    push_beat = '0;
    push_beat.framing.kind = fragment_kind;
    case (control_q.state)
      StHead0: begin
        push = in_ready;
        push_beat.data = {HeaderTag, window_q, own_evt_q};
      end
      StHead1: begin
        push = in_ready;
        push_beat.data = {error_summary_q, Header1PadW'(0), bx_q};
      end
      StHead2: begin
        push = in_ready;
        push_beat.data = {link_mask_q, flags_q, stub_count_q};
      end
      StBody: begin
        if (ebuf.item_is_xing) begin
          push = in_ready && ebuf.item_valid;
          push_beat.data = ebuf.item_data | {dropped, dropped};
        end else begin
          push = in_ready && ebuf.item_valid && stub_keep;
          push_beat.data = ebuf.item_data;
        end
      end
      StTrail0: begin
        push = in_ready;
        push_beat.data = {
          TrailerTag, trailer_flags, Trailer0PadW'(0), words_q + WordCountW'(TrailerWords)
        };
      end
      StTrail1: begin
        push = in_ready;
        push_beat.data = ~crc_q;
        push_beat.framing.last = 1'b1;
      end
      default: begin
        push = 1'b0;
      end
    endcase
  end

  assign ebuf.item_ready = control_q.state == StBody && in_ready;

  // state machine
  always_comb begin
    control_d = control_q;
    case (control_q.state)
      StIdle: begin
        if (desc_take) begin
          control_d.state = StHead0;
          control_d.has_body = !ebuf.desc_error && !ebuf.desc.is_run;
          control_d.run = ebuf.desc_run;
        end
      end
      StHead0: begin
        if (push) begin
          control_d.state = StHead1;
        end
      end
      StHead1: begin
        if (push) begin
          control_d.state = StHead2;
        end
      end
      StHead2: begin
        if (push) begin
          control_d.state = control_q.has_body ? StBody : StTrail0;
        end
      end
      StBody: begin
        if (ebuf.item_valid && ebuf.item_ready && ebuf.item_last) begin
          control_d.state = StTrail0;
        end
      end
      StTrail0: begin
        if (push) begin
          control_d.state = StTrail1;
        end
      end
      StTrail1: begin
        if (desc_take) begin
          control_d.state = StHead0;
          control_d.has_body = !ebuf.desc_error && !ebuf.desc.is_run;
          control_d.run = ebuf.desc_run;
        end else if (fragment_done) begin
          control_d.state = StIdle;
        end else if (push) begin
          control_d.state = StHead0;
        end
      end
      default: begin
        control_d.state = StIdle;
      end
    endcase

    // a run of zero events builds nothing
    if (desc_take && !ebuf.desc_error && ebuf.desc.is_run && run_empty) begin
      control_d.state = StIdle;
    end
  end

  sey_tmr_reg #(
      .Width     ($bits(control_t)),
      .ResetValue({StIdle, 1'b0, 1'b0})
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(seu[1])
  );

  // own event counter: the next event expected, moved on as each header 0 goes out
  assign own_evt_en = desc_take || (control_q.state == StHead0 && push);
  assign own_evt_d  = desc_take ? (ebuf.desc_error ? own_evt_q : ebuf.desc.evt) : own_evt_q + 1'b1;

  sey_tmr_reg #(
      .Width(EvtW)
  ) u_own_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (own_evt_en),
      .d_i       (own_evt_d),
      .q_o       (own_evt_q),
      .mismatch_o(seu[2])
  );

  // restart count of the last descriptor that decoded
  sey_tmr_reg #(
      .Width(RestartsW)
  ) u_own_restarts (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (desc_take),
      .d_i       (restarts_new),
      .q_o       (own_restarts_q),
      .mismatch_o(seu[8])
  );

  // events left in the descriptor
  assign remaining_en = desc_take || (control_q.state == StTrail1 && push);
  assign remaining_d = !desc_take ? remaining_q - 1'b1 :
      (!ebuf.desc_error && ebuf.desc.is_run) ? run_desc.count : RunCountW'(1);

  sey_tmr_reg #(
      .Width     (RunCountW),
      .ResetValue(RunCountW'(1))
  ) u_remaining (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (remaining_en),
      .d_i       (remaining_d),
      .q_o       (remaining_q),
      .mismatch_o(seu[3])
  );

  // truncation limit of the accept, held for the whole descriptor
  assign limit_d = limit_active;

  sey_tmr_reg #(
      .Width     (LimitW),
      .ResetValue(LimitW'(TruncMax))
  ) u_limit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (desc_take),
      .d_i       (limit_d),
      .q_o       (limit_q),
      .mismatch_o(seu[4])
  );

  // stub words sent
  assign sent_en = desc_take || (push && control_q.state == StBody && !ebuf.item_is_xing);
  assign sent_d  = desc_take ? '0 : sent_q + 1'b1;

  sey_tmr_reg #(
      .Width(LimitW)
  ) u_sent (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (sent_en),
      .d_i       (sent_d),
      .q_o       (sent_q),
      .mismatch_o(seu[5])
  );

  // words of the fragment before the trailer
  assign words_d = (control_q.state == StHead0) ? WordCountW'(1) : words_q + 1'b1;

  sey_tmr_reg #(
      .Width(WordCountW)
  ) u_words (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (push),
      .d_i       (words_d),
      .q_o       (words_q),
      .mismatch_o(seu[6])
  );

  // fragment fields
  always_ff @(posedge clk_i) begin
    if (desc_take) begin
      flags_q <= flags_new;
      if (!ebuf.desc_error && !ebuf.desc.is_run) begin
        window_q <= window_desc.rows;
        bx_q <= window_desc.bx;
        error_summary_q <= window_desc.error_summary;
        link_mask_q <= window_desc.link_mask;
        stub_count_q <= window_desc.stub_count;
      end else begin
        window_q <= ebuf.desc_error ? window_active : run_desc.rows;
        bx_q <= BxUnknown;
        error_summary_q <= '0;
        link_mask_q <= '0;
        stub_count_q <= '0;
      end
    end else if (control_q.state == StTrail1 && push) begin
      // only the first fragment of a run reports its event mismatch
      flags_q[FlagEvtMismatch] <= 1'b0;
    end
  end

  // Header 2 goes out before the rows are read, so its flags come from the descriptor. Trailer 0
  // adds the drops actually made and any ring word that failed to decode.
  always_ff @(posedge clk_i) begin
    if (desc_take) begin
      dropped_q <= 1'b0;
      ring_error_q <= 1'b0;
    end else if (control_q.state == StBody && push && ebuf.item_is_xing) begin
      dropped_q <= dropped_q || dropped != '0;
      ring_error_q <= ring_error_q || ebuf.item_ring_error;
    end
  end

  always_comb begin
    trailer_flags = flags_q;
    trailer_flags[FlagTruncated] = flags_q[FlagTruncated] || dropped_q;
    trailer_flags[FlagRingError] = ring_error_q;
  end

  // CRC over every word before the CRC word
  assign crc_base = (control_q.state == StHead0) ? CrcInit : crc_q;

  sey_crc32_step u_crc (
      .crc_i (crc_base),
      .data_i(push_beat.data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i) begin
    if (push) begin
      crc_q <= crc_next;
    end
  end

  // event pulses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      truncated_o <= 1'b0;
      desc_error_o <= 1'b0;
      evt_mismatch_o <= 1'b0;
    end else begin
      truncated_o <= control_q.state == StTrail0 && push && trailer_flags[FlagTruncated];
      desc_error_o <= desc_take && ebuf.desc_error;
      evt_mismatch_o <= desc_take && mismatch;
    end
  end

  assign seu_o = |seu;

endmodule
