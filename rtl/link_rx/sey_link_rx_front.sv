module sey_link_rx_front
  import sey_pkg::*;
#(
    parameter int OrderSlipW = 4,
    parameter int EventW = 3
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic       [    LinkWordW-1:0]             data_i,
    input  logic                                       dv_i,
    input  logic                                       er_i,
    input  logic                                       sd_i,
    input  logic       [   OrderSlipW-1:0]             order_slip_i,
    input  logic                                       prbs_i,
    input  logic                                       seu_i,
    output logic                                       entry_valid_o,
    output stub_t                                      stub_o,
    output rx_status_e                                 status_first_o,
    output rx_status_e                                 status_second_o,
    output logic                                       order_error_o,
    output logic                                       rephase_o,
    output logic                                       alive_o,
    output logic       [RxCntFifoSlip-1:0][EventW-1:0] event_gray_o,
    output logic       [       EventW-1:0]             seu_gray_o
);

  localparam int MarkerBit = LinkWordW - 1;

  function automatic logic [EventW-1:0] gray_increment(logic [EventW-1:0] gray);
    logic [EventW-1:0] binary;
    binary[EventW-1] = gray[EventW-1];
    for (int bit_index = EventW - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    binary = binary + 1'b1;
    return binary ^ (binary >> 1);
  endfunction

  // status decode
  rx_status_e status;
  logic       normal;
  logic       non_data;

  always_comb begin
    if (!sd_i) begin
      status = RxLossOfSignal;
    end else if (!dv_i) begin
      status = er_i ? RxCarrierExtend : RxIdle;
    end else begin
      status = er_i ? RxErrorProp : RxNormal;
    end
  end

  assign normal   = status == RxNormal;
  assign non_data = !dv_i || !sd_i;

  // word pairing
  logic                        second_q;
  logic                        second_d;
  logic                        after_gap_q;
  logic                        after_gap_d;
  logic       [OrderSlipW-1:0] slip_count_q;
  logic       [OrderSlipW-1:0] slip_count_d;
  logic       [OrderSlipW-1:0] slip_threshold;
  logic       [ LinkWordW-1:0] first_word_q;
  rx_status_e                  first_status_q;
  logic                        marker;
  logic                        phase_set;
  logic                        second;
  logic                        first_wrong;
  logic                        second_wrong;
  logic                        both_wrong;
  logic                        slip_hit;
  logic                        keep_as_first;
  logic       [           2:0] mismatch;

  // a PRBS word carries no order marker, so the word phase is neither set nor moved
  assign marker = data_i[MarkerBit];
  assign phase_set = normal && after_gap_q && !prbs_i;
  assign second = phase_set ? !marker : second_q;
  assign slip_threshold = (order_slip_i == '0) ? OrderSlipW'(1) : order_slip_i;

  // only words with normal status carry a marker worth checking
  assign first_wrong = (first_status_q == RxNormal) && !first_word_q[MarkerBit] && !prbs_i;
  assign second_wrong = normal && marker && !prbs_i;
  assign both_wrong = first_wrong && second_wrong;
  assign slip_hit = second && both_wrong && (slip_count_q >= slip_threshold - 1'b1);

  // on a slip the marker says this word starts a crossing, so it also opens the next pair
  assign keep_as_first = !second || slip_hit;

  always_comb begin
    second_d     = !second || slip_hit;
    slip_count_d = slip_count_q;
    if (second) begin
      slip_count_d = (both_wrong && !slip_hit) ? slip_count_q + 1'b1 : '0;
    end
    after_gap_d = after_gap_q;
    if (non_data) begin
      after_gap_d = 1'b1;
    end else if (normal) begin
      after_gap_d = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width(1)
  ) u_second (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (second_d),
      .q_o       (second_q),
      .mismatch_o(mismatch[0])
  );

  sey_tmr_reg #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_after_gap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (after_gap_d),
      .q_o       (after_gap_q),
      .mismatch_o(mismatch[1])
  );

  sey_tmr_reg #(
      .Width(OrderSlipW)
  ) u_slip_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (slip_count_d),
      .q_o       (slip_count_q),
      .mismatch_o(mismatch[2])
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_word_q   <= '0;
      first_status_q <= RxLossOfSignal;
    end else if (keep_as_first) begin
      first_word_q   <= data_i;
      first_status_q <= status;
    end
  end

  assign entry_valid_o   = rst_ni && second;
  assign stub_o          = {first_word_q, data_i};
  assign status_first_o  = first_status_q;
  assign status_second_o = status;
  assign order_error_o   = first_wrong || second_wrong;
  assign rephase_o       = rst_ni && (slip_hit || (phase_set && (second != second_q)));

  // event counts, Gray coded for the core domain
  // The hits are registered, which counts a word one receive clock after the edge that
  // samples it and keeps the counter and latched status timing against the pins.
  // The counts are cleared only from the second reset cycle on, after alive has
  // fallen, so the core side always sees alive low before a count jumps.
  logic                                 alive_q;
  logic                                 count_en;
  logic [RxCntFifoSlip-1:0]             event_hit;
  logic [RxCntFifoSlip-1:0]             event_hit_q;
  logic [RxCntFifoSlip-1:0][EventW-1:0] event_gray_q;
  logic [       EventW-1:0]             seu_gray_q;

  always_ff @(posedge clk_i) begin
    alive_q <= rst_ni;
  end

  assign count_en = rst_ni && alive_q;

  always_comb begin
    event_hit                     = '0;
    event_hit[RxCntLossOfSignal]  = status == RxLossOfSignal;
    event_hit[RxCntIdle]          = status == RxIdle;
    event_hit[RxCntCarrierExtend] = status == RxCarrierExtend;
    event_hit[RxCntErrorWord]     = status == RxErrorProp;
    event_hit[RxCntOrderError]    = second && (first_wrong || second_wrong);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_hit_q <= '0;
    end else begin
      event_hit_q <= event_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni && !alive_q) begin
      event_gray_q <= '0;
      seu_gray_q   <= '0;
    end else if (count_en) begin
      for (int index = 0; index < RxCntFifoSlip; index++) begin
        if (event_hit_q[index]) event_gray_q[index] <= gray_increment(event_gray_q[index]);
      end
      if (|mismatch || seu_i) seu_gray_q <= gray_increment(seu_gray_q);
    end
  end

  assign alive_o      = alive_q;
  assign event_gray_o = event_gray_q;
  assign seu_gray_o   = seu_gray_q;

endmodule
