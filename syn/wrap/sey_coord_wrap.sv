// Layout wrapper of the coordinate tables with the selector that reads them. The
// aligner's output row, its row-load strobe and stub positions come in on ports,
// and the frame and the tables' slow-control port go out. Half the links have
// their tables, so the path from a macro through the decode and the slot
// multiplexer to the frame register is the chip's, with a narrower angle tree.
module sey_coord_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
#(
    parameter int Links = NumLinks / 2
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             phase_i,
    input  logic         [     Links-1:0]                    coord_enable_i,
    input  logic                                             load_i,
    input  logic         [     Links-1:0][StubPositionW-1:0] position_i,
    input  aligned_row_t                                     row_i,
    input  logic                                             strobe_i,
    output logic         [    FrameW-1:0]                    frame_o,
    output logic                                             strobe_o,
    input  logic                                             access_req_i,
    input  logic                                             access_we_i,
    input  logic         [  LinkIdxW-1:0]                    access_table_i,
    input  logic         [CoordAddrW-1:0]                    access_entry_i,
    input  logic         [CoordWordW-1:0]                    access_wdata_i,
    output logic                                             access_ack_o,
    output logic         [    AngleW-1:0]                    access_rdata_o,
    output logic                                             access_rdata_error_o,
    input  logic                                             status_clear_i,
    output logic                                             status_latched_o,
    output logic         [  LinkIdxW-1:0]                    status_table_o,
    output logic         [CoordAddrW-1:0]                    status_entry_o,
    output logic                                             ecc_single_o,
    output logic                                             ecc_double_o,
    output logic                                             seu_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_coord_if coord ();
  sey_coord_access_if access ();
  sey_aligned_if aligned ();

  timing_t  timing_fields;
  aligned_t aligned_fields;
  cfg_t     cfg_fields;

  // the tables read the phase alone
  always_comb begin
    timing_fields       = '0;
    timing_fields.phase = phase_i;
  end

  sey_timing_unpack u_timing_unpack (
      .timing_i(timing_fields),
      .timing  (timing)
  );

  // the tables read the enable mask alone
  always_comb begin
    cfg_fields                         = '0;
    cfg_fields.coord_enable[Links-1:0] = coord_enable_i;
  end

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_fields),
      .cfg  (cfg)
  );

  // row fields the selector reads, others tied
  always_comb begin
    aligned_fields        = '0;
    aligned_fields.row    = row_i;
    aligned_fields.strobe = strobe_i;
  end

  sey_aligned_unpack u_aligned_unpack (
      .aligned_i(aligned_fields),
      .aligned  (aligned)
  );

  // the aligner's side of the coordinate interface
  always_comb begin
    coord.load                = load_i;
    coord.position            = '0;
    coord.position[Links-1:0] = position_i;
  end

  assign access.req           = access_req_i;
  assign access.we            = access_we_i;
  assign access.table_index   = access_table_i;
  assign access.entry         = access_entry_i;
  assign access.wdata         = access_wdata_i;
  assign access.status_clear  = status_clear_i;
  assign access_ack_o         = access.ack;
  assign access_rdata_o       = access.rdata;
  assign access_rdata_error_o = access.rdata_error;
  assign status_latched_o     = access.status_latched;
  assign status_table_o       = access.status_table;
  assign status_entry_o       = access.status_entry;

  sey_coord_lut #(
      .Links(Links)
  ) u_coord_lut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timing      (timing),
      .cfg         (cfg),
      .coord       (coord),
      .access      (access),
      .ecc_single_o(ecc_single_o),
      .ecc_double_o(ecc_double_o),
      .seu_o       (seu_o)
  );

  sey_selector u_selector (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .aligned (aligned),
      .coord   (coord),
      .frame_o (frame_o),
      .strobe_o(strobe_o)
  );

endmodule
