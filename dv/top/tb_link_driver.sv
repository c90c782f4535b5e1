module tb_link_driver
  import tb_top_pkg::*;
#(
    parameter int Link = 0
) (
    output logic        rx_clk_o,
    output logic [15:0] rx_data_o,
    output logic        rx_dv_o,
    output logic        rx_er_o,
    output logic        rx_sd_o
);

  int unsigned rng;
  int unsigned jitter_rng;
  longint phase_ps;
  longint edge_ps;
  longint half_ps;
  longint seq;
  int k;
  bit second;
  logic [15:0] word0, word1;
  logic [2:0] ctl0, ctl1;
  int status0, status1;
  logic [15:0] frozen0, frozen1;
  bit have_frozen;
  logic [30:0] prbs_state;
  bit pair_prbs;

  // recovered clock with its own phase, which the test may move; edge_ps is the nominal time of the
  // next toggle, so the model gets sampling edges without the jitter
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 32'h9E37_79B9 + Link * 32'h85EB_CA6B + 32'h1234_5678;
    void'(xorshift(rng));
    phase_ps = longint'(xorshift(rng) % 12500) + 1;
    jitter_rng = rng ^ 32'h6A09_E667;
    rx_clk_o = 1'b0;
    // a phase that the test sets at time 0 holds from the first edge
    #1;
    if (link_phase_ps[Link] >= 0) begin
      phase_ps = link_phase_ps[Link];
      link_phase_ps[Link] = -1;
    end
    edge_ps = CorePeriodPs / 2 + phase_ps;
    half_ps = CorePeriodPs / 2;
    forever begin
      longint jitter, step;
      jitter = 0;
      if (link_jitter_ps[Link] > 0)
        jitter = longint'(xorshift(jitter_rng) % (2 * link_jitter_ps[Link] + 1)) - link_jitter_ps[Link];
      if (edge_ps + jitter > $time) #(edge_ps + jitter - $time);

      // phase of each rising edge, so that a phase set after a period change lands where asked
      if (!rx_clk_o && !link_clk_stop[Link])
        phase_ps = ((edge_ps - CorePeriodPs / 2) % CorePeriodPs + CorePeriodPs) % CorePeriodPs;

      // a new phase stretches one low half period, so no pulse gets shorter
      half_ps = link_period_ps[Link] > 0 ? link_period_ps[Link] / 2 : CorePeriodPs / 2;
      step = half_ps;
      if (rx_clk_o && link_phase_ps[Link] >= 0) begin
        step += ((link_phase_ps[Link] - phase_ps) % CorePeriodPs + CorePeriodPs) % CorePeriodPs;
        phase_ps = link_phase_ps[Link];
        link_phase_ps[Link] = -1;
      end
      edge_ps += step;
      if (!link_clk_stop[Link]) rx_clk_o = ~rx_clk_o;
    end
  end

  initial begin
    rx_data_o = '0;
    rx_dv_o = 1'b0;
    rx_er_o = 1'b0;
    rx_sd_o = 1'b0;
    seq = -1;
    k = 0;
    second = 1'b1;
    have_frozen = 1'b0;
    prbs_state = '0;
    pair_prbs = 1'b0;
    link_prbs_from_ps[Link] = -1;
    link_los_at_ps[Link] = -1;
    link_marker_flip_seq[Link] = -1;
  end

  // bit 0 holds b(k - 1); b(k) = b(k - 31) ^ b(k - 28), sent most significant bit first
  function automatic logic [15:0] prbs_word();
    logic [15:0] word;
    for (int i = 15; i >= 0; i--) begin
      word[i] = prbs_state[30] ^ prbs_state[27];
      prbs_state = {prbs_state[29:0], word[i]};
    end
    return word;
  endfunction

  function automatic int decode_status(logic [2:0] ctl);
    // ctl is {sd, dv, er}
    if (!ctl[2]) return RxLossOfSignal;
    if (!ctl[1] && !ctl[0]) return RxIdle;
    if (!ctl[1] && ctl[0]) return RxCarrierExtend;
    if (ctl[1] && ctl[0]) return RxErrorProp;
    return RxNormal;
  endfunction

  // one word error of a random kind: receive error, order marker or crossing LSB
  function automatic void word_error(bit first, inout logic [15:0] word, inout logic [2:0] ctl);
    int unsigned kind;
    kind = xorshift(rng) % 3;
    if (kind == 0) begin
      ctl = 3'b111;
      word[xorshift(rng)%15] ^= 1'b1;
    end else if (kind == 1 || !first) begin
      word[15] ^= 1'b1;
    end else begin
      word[12+(xorshift(rng)%2)] ^= 1'b1;
    end
  endfunction

  task automatic new_crossing();
    logic [31:0] stub;
    logic [21:0] payload;
    logic [3:0] quality;
    bit valid;
    int orbit;
    longint pin_ps;
    int flip;
    orbit = link_orbit[Link];
    seq++;
    if (seq == 0) k = (orbit - (link_offset[Link] % orbit)) % orbit;
    else k = (k + 1) % orbit;
    if (link_slip[Link] != 0) begin
      k = ((k + link_slip[Link]) % orbit + orbit) % orbit;
      link_slip[Link] = 0;
    end
    link_seq[Link] = seq;
    link_k[Link] = k;

    payload = 22'(xorshift(rng));
    valid = (xorshift(rng) % 100) < link_valid_pct[Link];
    quality = 4'(xorshift(rng));
    if (quality_mode == 1) begin
      valid   = 1'b1;
      quality = (Link % 4 == k % 4) ? 4'd15 : 4'(xorshift(rng) % 15);
    end
    if (link_force_best[Link]) begin
      valid   = 1'b1;
      quality = 4'd15;
    end else if (quality_mode == 2 && quality == 4'd15) begin
      quality = 4'd14;
    end
    stub = {1'b1, k == 0, 2'(k), valid, quality, payload[21:15], 1'b0, payload[14:0]};
    word0 = stub[31:16];
    word1 = stub[15:0];
    ctl0 = 3'b110;
    ctl1 = 3'b110;

    // the second word of this pair is sampled three half periods from now
    pin_ps = $time + 3 * half_ps;
    pair_prbs = link_prbs_from_ps[Link] >= 0 && pin_ps >= link_prbs_from_ps[Link] &&
        pin_ps < link_prbs_until_ps[Link];
    if (pair_prbs) begin
      if (prbs_state == '0) prbs_state = 31'(xorshift(rng)) | 31'd1;
      word0 = prbs_word();
      word1 = prbs_word();
      link_prbs_pairs[Link]++;
      if (link_prbs_flips[Link] > 0) begin
        flip = int'(xorshift(rng) % 32);
        link_prbs_flips[Link]--;
        if (flip >= 16) word0[flip-16] ^= 1'b1;
        else word1[flip] ^= 1'b1;
      end else if (link_prbs_status_errors[Link] > 0) begin
        link_prbs_status_errors[Link]--;
        if (xorshift(rng) % 2 == 0) ctl0 = 3'b111;
        else ctl1 = 3'b111;
      end
    end
    if (link_los_at_ps[Link] >= 0 && pin_ps >= link_los_at_ps[Link]) begin
      link_los[Link] = link_los_count[Link];
      link_los_at_ps[Link] = -1;
    end

    if (link_freeze[Link]) begin
      if (!have_frozen) begin
        frozen0 = word0;
        frozen1 = word1;
        have_frozen = 1'b1;
      end
      word0 = frozen0;
      word1 = frozen1;
    end else begin
      have_frozen = 1'b0;
    end

    if (link_los[Link] > 0) begin
      link_los[Link]--;
      ctl0  = 3'b000;
      ctl1  = 3'b000;
      word0 = '0;
      word1 = '0;
    end else if (link_idle[Link] > 0) begin
      link_idle[Link]--;
      ctl0 = 3'b100;
      ctl1 = 3'b100;
    end else if (link_err_ppm[Link] > 0) begin
      if ((xorshift(rng) % 1000000) < link_err_ppm[Link]) begin
        word_error(1'b1, word0, ctl0);
        link_errors_injected[Link]++;
      end
      if ((xorshift(rng) % 1000000) < link_err_ppm[Link]) begin
        word_error(1'b0, word1, ctl1);
        link_errors_injected[Link]++;
      end
    end
    if (seq == link_marker_flip_seq[Link]) word0[14] = ~word0[14];
    if (2 * seq >= link_errprop_from[Link] &&
        2 * seq < link_errprop_from[Link] + link_errprop_words[Link])
      ctl0 = 3'b111;
    if (2 * seq + 1 >= link_errprop_from[Link] &&
        2 * seq + 1 < link_errprop_from[Link] + link_errprop_words[Link])
      ctl1 = 3'b111;
    if (link_marker_fault[Link] > 0) begin
      link_marker_fault[Link]--;
      word0[15] = ~word0[15];
      word1[15] = ~word1[15];
    end
    status0 = decode_status(ctl0);
    status1 = decode_status(ctl1);
  endtask

  // words change on the falling edge and are sampled on the rising edge
  always @(negedge rx_clk_o) begin
    if (second) begin
      new_crossing();
      rx_data_o = word0;
      {rx_sd_o, rx_dv_o, rx_er_o} = ctl0;
      second = 1'b0;
    end else begin
      rx_data_o = word1;
      {rx_sd_o, rx_dv_o, rx_er_o} = ctl1;
      second = 1'b1;
      sm_link_push(Link, seq, pair_prbs ? -1 : k, {word0, word1}, status0, status1, edge_ps);
    end
  end

endmodule
