module sey_output_share_chk
  import sey_pkg::*;
#(
    parameter int Depth = OutFifoDepth,
    parameter int FragmentWords = FragmentMax,
    parameter int PrefetchSlots = 3
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic    [    NumOutputs-1:0]                    output_enable_i,
    input logic                                            frag_valid_i,
    input logic                                            frag_ready_i,
    input logic    [       StreamW-1:0]                    frag_data_i,
    input logic                                            frag_last_i,
    input return_e                                         frag_kind_i,
    input logic    [ReturnCreditsW-1:0]                    ret_credits_i,
    input logic    [   ReturnRunsW-1:0]                    ret_runs_i,
    input logic    [    NumOutputs-1:0][    OutLevelW-1:0] level_i,
    input logic    [    NumOutputs-1:0][  OutCreditsW-1:0] credits_i,
    input logic    [    NumOutputs-1:0]                    run_held_i,
    input logic    [    NumOutputs-1:0][    OutLevelW-1:0] fragments_i,
    input logic    [    NumOutputs-1:0]                    receiving_i,
    input logic    [    NumOutputs-1:0]                    write_i,
    input logic    [    NumOutputs-1:0]                    flush_i,
    input logic    [    NumOutputs-1:0][      StreamW-1:0] tdata_i,
    input logic    [    NumOutputs-1:0]                    tvalid_i,
    input logic    [    NumOutputs-1:0]                    tready_i,
    input logic    [    NumOutputs-1:0]                    tlast_i,
    input logic    [    NumOutputs-1:0]                    framing_single_i,
    input logic    [    NumOutputs-1:0]                    framing_double_i,
    input logic    [    NumOutputs-1:0]                    ram_write_i,
    input logic    [    NumOutputs-1:0][$clog2(Depth)-1:0] ram_write_addr_i,
    input logic    [    NumOutputs-1:0]                    ram_read_i,
    input logic    [    NumOutputs-1:0][$clog2(Depth)-1:0] ram_read_addr_i,
    input logic    [    NumOutputs-1:0][  $clog2(Depth):0] ram_stored_i,
    input logic    [    NumOutputs-1:0]                    prefetch_append_i,
    input logic    [    NumOutputs-1:0][PrefetchSlots-1:0] prefetch_valid_i
);

  localparam int LevelLimit = Depth - FragmentWords;

  logic    [    NumOutputs-1:0] accept;
  logic    [    NumOutputs-1:0] eligible;
  logic                         take;
  logic                         inside_q;
  return_e                      kind_q;
  logic    [    NumOutputs-1:0] started;
  logic    [ReturnCreditsW-1:0] credits_held;
  logic    [   ReturnRunsW-1:0] runs_held;

  assign accept = tvalid_i & tready_i;
  assign take   = frag_valid_i && frag_ready_i;

  // eligibility from the voted counts as they stand at the start of the cycle
  for (genvar out = 0; out < NumOutputs; out++) begin : gen_eligible
    assign eligible[out] = output_enable_i[out] && level_i[out] <= OutLevelW'(LevelLimit) &&
        credits_i[out] < OutCreditsW'(OutCreditsMax) && !run_held_i[out];
  end

  // fragment in progress as seen on the builder side
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
    end else if (take) begin
      inside_q <= !frag_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !inside_q) begin
      kind_q <= frag_kind_i;
    end
  end

  assign started = take && !inside_q ? write_i : '0;

  always_comb begin
    credits_held = '0;
    runs_held    = '0;
    for (int out = 0; out < NumOutputs; out++) begin
      credits_held += ReturnCreditsW'(credits_i[out]);
      runs_held += ReturnRunsW'(run_held_i[out]);
    end
  end

  // builder side
  a_frag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frag_valid_i && !frag_ready_i |=> frag_valid_i && $stable(
      frag_data_i
  ) && $stable(
      frag_last_i
  ) && $stable(
      frag_kind_i
  ));

  a_frag_taken_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_q |-> frag_ready_i);

  a_frag_ready_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inside_q |-> frag_ready_i == |eligible);

  a_kind_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && inside_q |-> frag_kind_i == kind_q);

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      write_i
  ) && ((|write_i) == take));

  a_eligible_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (started & ~eligible) == '0);

  a_fewer_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &eligible && started != '0 && level_i[0] != level_i[1] |->
      started[0] == (level_i[0] < level_i[1]));

  a_receiving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      receiving_i
  ) && ((receiving_i != '0) == inside_q));

  // output ports
  for (genvar out = 0; out < NumOutputs; out++) begin : gen_port
    a_tvalid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tvalid_i[out] && !tready_i[out] && !flush_i[out] |=> tvalid_i[out] && $stable(
        tdata_i[out]
    ) && $stable(
        tlast_i[out]
    ));

    a_tvalid_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !tvalid_i[out]);

    a_idle_pins :
    assert property (@(posedge clk_i) !tvalid_i[out] |-> tdata_i[out] == '0 && !tlast_i[out]);

    a_flush_after :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i[out] |=> !tvalid_i[out]);

    a_flush_disabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i[out] |-> !output_enable_i[out] && !receiving_i[out] && !write_i[out]);

    a_level_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) level_i[out] <= OutLevelW'(Depth));

    a_credits_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credits_i[out] <= OutCreditsW'(OutCreditsMax));

    // a fragment being written may have sent every word it has so far
    a_fragments_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fragments_i[out] <= level_i[out] + OutLevelW'(receiving_i[out]));

    a_level_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i[out] |=> level_i[out] == $past(
        level_i[out]
    ) + OutLevelW'($past(
        write_i[out]
    )) - OutLevelW'($past(
        accept[out]
    )));

    a_ram_no_conflict :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write_i[out] && ram_read_i[out] |-> ram_write_addr_i[out] != ram_read_addr_i[out]);

    a_ram_stored_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_stored_i[out] <= ($clog2(
        Depth
    ) + 1)'(Depth) && ram_stored_i[out] <= ($clog2(
        Depth
    ) + 1)'(level_i[out]));

    a_ram_not_full_on_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ram_write_i[out] |-> ram_stored_i[out] < ($clog2(
        Depth
    ) + 1)'(Depth));

    a_prefetch_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prefetch_append_i[out] |-> !(&prefetch_valid_i[out]));
  end

  // returns never exceed what the outputs hold
  a_credits_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_credits_i <= credits_held);

  a_runs_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_runs_i <= runs_held);

  a_returns_need_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ret_credits_i != '0 || ret_runs_i != '0) |-> (accept & tlast_i) != '0 || flush_i != '0);

  // coverage
  c_both_outputs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      started[0] ##[1:200] started[1] ##[1:200] started[0]);

  c_both_sending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &accept);

  c_tie :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      &eligible && started != '0 && level_i[0] == level_i[1]);

  c_none_eligible :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frag_valid_i && !inside_q && eligible == '0);

  c_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_i != '0);

  c_flush_with_fragments :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (flush_i & tvalid_i) != '0);

  c_framing_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (accept & framing_single_i) != '0);

  c_framing_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (accept & framing_double_i) != '0);

  c_credits_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      credits_i[0] == OutCreditsW'(OutCreditsMax) || credits_i[1] == OutCreditsW'(OutCreditsMax));

endmodule
