module sey_coord_lut_chk
  import sey_pkg::*;
#(
    parameter int Links = NumLinks
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     phase_i,
    input logic                                     xing_i,
    input logic                                     load_i,
    input logic [  NumLinks-1:0][StubPositionW-1:0] position_i,
    input logic [  NumLinks-1:0]                    coord_enable_i,
    input logic                                     req_i,
    input logic                                     we_i,
    input logic [  LinkIdxW-1:0]                    table_index_i,
    input logic [CoordAddrW-1:0]                    entry_i,
    input logic [CoordWordW-1:0]                    wdata_i,
    input logic                                     ack_i,
    input logic                                     status_clear_i,
    input logic                                     status_latched_i,
    input logic [  LinkIdxW-1:0]                    status_table_i,
    input logic [CoordAddrW-1:0]                    status_entry_i,
    input logic                                     access_serve_i,
    input logic                                     writeback_serve_i,
    input logic                                     scrub_read_i,
    input logic                                     checking_i,
    input logic                                     reserved_i,
    input logic [CoordWordW-1:0]                    held_i,
    input logic [CoordWordW-1:0]                    repaired_i,
    input logic                                     check_single_i,
    input logic [     Links-1:0]                    ram_req_i,
    input logic [     Links-1:0]                    ram_we_i,
    input logic [     Links-1:0][   CoordAddrW-1:0] ram_addr_i,
    input logic [          31:0]                    ram_wdata_i,
    input logic [     Links-1:0][             31:0] ram_rdata_i,
    input logic                                     ecc_single_i,
    input logic                                     ecc_double_i
);

  logic                  free;
  logic                  holding_q;
  logic                  visited_q;
  logic [  LinkIdxW-1:0] visit_table_q;
  logic [CoordAddrW-1:0] visit_entry_q;
  logic                  stale_q;
  logic [  LinkIdxW-1:0] request_table;
  logic [  LinkIdxW-1:0] expected_table;
  logic [CoordAddrW-1:0] expected_entry;
  logic                  expected_found;
  logic [CoordWordW-1:0] reserved_code;
  // only the error flags of the checked word are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    AngleW-1:0] visit_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  visit_single;
  logic                  visit_double;
  logic                  cancel;
  logic                  owed_q;
  logic                  owed_reserved_q;

  assign free = !phase_i && !load_i;

  // table of the single request outside a row edge
  always_comb begin
    request_table = '0;
    for (int link = 0; link < Links; link++) begin
      if (ram_req_i[link]) begin
        request_table = LinkIdxW'(link);
      end
    end
  end

  // next visit in table order, from the last one
  always_comb begin
    expected_found = 1'b0;
    expected_table = '0;
    expected_entry = visited_q ? visit_entry_q : '0;
    for (int link = Links - 1; link >= 0; link--) begin
      if (coord_enable_i[link] && (!visited_q || LinkIdxW'(link) > visit_table_q)) begin
        expected_found = 1'b1;
        expected_table = LinkIdxW'(link);
      end
    end
    if (!expected_found) begin
      for (int link = Links - 1; link >= 0; link--) begin
        if (coord_enable_i[link]) begin
          expected_table = LinkIdxW'(link);
        end
      end
      expected_entry = visit_entry_q + 1'b1;
    end
  end

  // last visit, its word as read, and whether slow control wrote that entry since
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      visited_q <= 1'b0;
      stale_q   <= 1'b0;
    end else if (scrub_read_i) begin
      visited_q     <= 1'b1;
      visit_table_q <= request_table;
      visit_entry_q <= ram_addr_i[request_table];
      stale_q       <= 1'b0;
    end else if (access_serve_i && we_i && table_index_i == visit_table_q &&
                 entry_i == visit_entry_q) begin
      stale_q <= 1'b1;
    end
  end

  // from a row edge to the end of the strobe cycle that uses its entries
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      holding_q <= 1'b0;
    end else if (load_i) begin
      holding_q <= 1'b1;
    end else if (xing_i) begin
      holding_q <= 1'b0;
    end
  end

  sey_secded_enc #(
      .DataW (AngleW),
      .CheckW(CoordCheckW)
  ) u_reserved_enc (
      .data_i(AngleReserved),
      .code_o(reserved_code)
  );

  // write-back owed by the last check, unless slow control wrote the entry first
  sey_secded_dec #(
      .DataW (AngleW),
      .CheckW(CoordCheckW)
  ) u_visit_dec (
      .code_i  (ram_rdata_i[visit_table_q][CoordWordW-1:0]),
      .data_o  (visit_angle),
      .single_o(visit_single),
      .double_o(visit_double)
  );

  assign cancel = access_serve_i && we_i && table_index_i == visit_table_q &&
      entry_i == visit_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (writeback_serve_i || cancel) begin
      owed_q <= 1'b0;
    end else if (checking_i) begin
      owed_q <= visit_single || visit_double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (checking_i) begin
      owed_reserved_q <= visit_double;
    end
  end

  // request handshake: held with its fields until the one-cycle acknowledge
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> req_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> $stable(
      {we_i, table_index_i, entry_i}
  ) && (!we_i || $stable(
      wdata_i
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |=> !ack_i || (access_serve_i &&
                                                                              we_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |->
                   (access_serve_i && we_i) || ($past(
      access_serve_i, 2
  ) && !$past(
      we_i, 2
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_serve_i |-> ack_i == we_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_serve_i |-> req_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_serve_i && !we_i |=>
                   !access_serve_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i && !we_i |-> !access_serve_i);

  // The path reads every table at the row edge, which ends the cycle after phase 0, and no
  // table is used again until the strobe cycle ends. In a stretched crossing that edge ends the
  // middle cycle, and the row waits through the last one. A wrong phase in that last cycle makes
  // its end free, and an access made there is allowed to change the entry on the macro output.
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> &ram_req_i && ram_we_i == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) holding_q && !xing_i && phase_i |->
                   ram_req_i == '0);
  for (genvar link = 0; link < Links; link++) begin : g_path
    assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |->
                     ram_addr_i[link] == position_i[link]);
  end

  // one operation at a free edge, and none elsewhere
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {access_serve_i, writeback_serve_i, scrub_read_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   access_serve_i || writeback_serve_i || scrub_read_i |-> free);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_i |-> $onehot0(ram_req_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !load_i && ram_req_i != '0 |->
                   access_serve_i || writeback_serve_i || scrub_read_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we_i != '0 |->
                   (access_serve_i && we_i) || writeback_serve_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we_i != '0 |->
                   ram_wdata_i[31:CoordWordW] == '0);
  // a slow-control write stores the code word as the port holds it, never encoded afresh
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_serve_i && we_i |->
                   ram_wdata_i[CoordWordW-1:0] == wdata_i);

  // scrubber visits follow table order over the enabled set
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_read_i |->
                   (ram_req_i & ~coord_enable_i[Links-1:0]) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_read_i |->
                   request_table == expected_table &&
                   ram_addr_i[request_table] == expected_entry);
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_read_i |=> checking_i);

  // Every free edge not taken by slow control is used, except the one that ends a check cycle,
  // which is never free in the aligner's timing and is left to slow control.
  assert property (@(posedge clk_i) disable iff (!rst_ni) checking_i |->
                   !writeback_serve_i && !scrub_read_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) free && !checking_i && !access_serve_i &&
                   owed_q |-> writeback_serve_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) free && !checking_i && !access_serve_i &&
                   !owed_q && coord_enable_i[Links-1:0] != '0 |-> scrub_read_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_serve_i |-> owed_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_read_i |-> !owed_q);

  // The word loaded for a write-back is the word read with the located bit inverted. It is
  // checked as it is loaded, because a testbench may upset the held copy afterwards.
  assert property (@(posedge clk_i) disable iff (!rst_ni) checking_i && check_single_i |->
                   $countones(
      repaired_i ^ ram_rdata_i[visit_table_q][CoordWordW-1:0]
  ) == 1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) checking_i && !check_single_i |->
                   repaired_i == ram_rdata_i[visit_table_q][CoordWordW-1:0]);

  // write-back only to the entry last visited, never after slow control wrote it
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_serve_i |->
                   ram_we_i == (Links'(1) << visit_table_q) &&
                   ram_addr_i[visit_table_q] == visit_entry_q && !stale_q);
  // a write-back carries the held word, or the reserved angle after a double error
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_serve_i |->
                   ram_wdata_i[CoordWordW-1:0] == (owed_reserved_q ? reserved_code : held_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_serve_i |->
                   reserved_i == owed_reserved_q);

  // one event per check
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ecc_single_i && ecc_double_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_single_i || ecc_double_i |-> $past(
      checking_i
  ));

  // status: set only by an uncorrectable entry, held until cleared
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   status_latched_i && !status_clear_i |=> status_latched_i && $stable(
      {status_table_i, status_entry_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!status_latched_i && !ecc_double_i) || status_clear_i |=> !status_latched_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ecc_double_i && !status_latched_i && !status_clear_i |=>
                   status_latched_i && status_table_i == $past(
      visit_table_q
  ) && status_entry_i == $past(
      visit_entry_q
  ));

endmodule
