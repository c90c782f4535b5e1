module sey_event_builder_chk
  import sey_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 desc_valid_i,
    input logic                 desc_ready_i,
    input desc_t                desc_i,
    input logic                 desc_error_i,
    input logic                 item_valid_i,
    input logic                 item_ready_i,
    input logic                 item_is_xing_i,
    input logic                 item_last_i,
    input logic  [ StreamW-1:0] item_data_i,
    input logic                 item_errored_i,
    input logic  [LinkIdxW-1:0] item_link_i,
    input logic  [ StreamW-1:0] tdata_i,
    input logic                 tvalid_i,
    input logic                 tready_i,
    input logic                 tlast_i,
    input logic                 desc_run_i,
    input return_e              kind_i
);

  localparam int MaxWords = HeaderWords + WindowMax * (1 + NumLinks) + TrailerWords;
  localparam int MinWords = HeaderWords + TrailerWords;
  localparam int CountW = 8;

  logic                  beat;
  logic [    CountW-1:0] words_q;
  logic [WordCountW-1:0] count_field_q;

  assign beat = tvalid_i && tready_i;

  // words of the fragment on the stream so far
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      words_q <= '0;
    end else if (beat) begin
      words_q <= tlast_i ? '0 : words_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      count_field_q <= tdata_i[WordCountW-1:0];
    end
  end

  // return kind of the first word, restart count of header 2, and the word before the last
  localparam int Header2RestartsLo = StubCountW + FlagRestartsLo;
  localparam int Trailer0RestartsLo = WordCountW + (StreamW - 4 - FlagsW - WordCountW) +
      FlagRestartsLo;

  return_e                 kind_q;
  logic    [RestartsW-1:0] header_restarts_q;
  logic    [RestartsW-1:0] previous_restarts_q;

  always_ff @(posedge clk_i) begin
    if (beat) begin
      previous_restarts_q <= tdata_i[Trailer0RestartsLo+:RestartsW];
      if (words_q == '0) begin
        kind_q <= kind_i;
      end
      if (words_q == CountW'(2)) begin
        header_restarts_q <= tdata_i[Header2RestartsLo+:RestartsW];
      end
    end
  end

  a_kind_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_i && words_q != '0 |-> kind_i == kind_q);

  a_kind_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_i |-> kind_i inside {ReturnNone, ReturnCredit, ReturnRun});

  a_restarts_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat && tlast_i |-> previous_restarts_q == header_restarts_q);

  // stub items still owed by the last crossing word, and its error pattern
  logic                item_beat;
  logic [NumLinks-1:0] owed_q;
  logic [NumLinks-1:0] errored_q;
  logic [NumLinks-1:0] lower_links;

  assign item_beat   = item_valid_i && item_ready_i;
  assign lower_links = (NumLinks'(1) << item_link_i) - 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= '0;
      errored_q <= '0;
    end else if (item_beat) begin
      if (item_is_xing_i) begin
        owed_q <= item_data_i[StreamW-1-:NumLinks] | item_data_i[NumLinks-1:0];
        errored_q <= item_data_i[NumLinks-1:0];
      end else begin
        owed_q[item_link_i] <= 1'b0;
      end
    end
  end

  // stream
  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_i && !tready_i |=> tvalid_i && $stable(
      tdata_i
  ) && $stable(
      tlast_i
  ));

  a_tvalid_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !tvalid_i);

  a_header_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_i && words_q == '0 |-> tdata_i[StreamW-1-:4] == HeaderTag);

  a_fragment_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat && tlast_i |-> words_q >= CountW'(MinWords - 1) && words_q <= CountW'(MaxWords - 1));

  a_fragment_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) words_q < CountW'(MaxWords));

  a_trailer_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat && tlast_i |-> count_field_q == WordCountW'(words_q) + 1'b1);

  // event buffer side, held until taken
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_ready_i |=> desc_valid_i && $stable(
      desc_i
  ) && $stable(
      desc_error_i
  ));

  a_item_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_i && !item_ready_i |=> item_valid_i && $stable(
      item_data_i
  ) && $stable(
      item_is_xing_i
  ) && $stable(
      item_last_i
  ));

  a_desc_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_error_i |-> desc_run_i == desc_i.is_run);

  a_one_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(desc_ready_i && item_ready_i));

  a_item_pattern :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_i && item_is_xing_i |->
      (item_data_i[StreamW-1-:NumLinks] & item_data_i[NumLinks-1:0]) == '0);

  a_row_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_beat && item_is_xing_i |-> owed_q == '0);

  a_stub_in_link_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_beat && !item_is_xing_i |->
      owed_q[item_link_i] && (owed_q & lower_links) == '0 &&
      item_errored_i == errored_q[item_link_i]);

  a_last_completes_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_beat && item_last_i && !item_is_xing_i |->
      (owed_q & ~(NumLinks'(1) << item_link_i)) == '0);

  a_last_xing_has_no_stubs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_beat && item_last_i && item_is_xing_i |->
      (item_data_i[StreamW-1-:NumLinks] | item_data_i[NumLinks-1:0]) == '0);

  // coverage
  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) beat && tlast_i ##1 beat);

  c_stall_on_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && tlast_i && !tready_i);

endmodule
