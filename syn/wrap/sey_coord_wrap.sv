module sey_coord_wrap
  import sey_pkg::*;
#(
    parameter int Links = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     phase_i,
    input  logic [     Links-1:0]                    coord_enable_i,
    input  logic                                     load_i,
    input  logic [     Links-1:0][StubPositionW-1:0] position_i,
    output logic [     Links-1:0][       AngleW-1:0] angle_o,
    output logic [     Links-1:0]                    convert_o,
    input  logic                                     access_req_i,
    input  logic                                     access_we_i,
    input  logic [  LinkIdxW-1:0]                    access_table_i,
    input  logic [CoordAddrW-1:0]                    access_entry_i,
    input  logic [    AngleW-1:0]                    access_wdata_i,
    output logic                                     access_ack_o,
    output logic [    AngleW-1:0]                    access_rdata_o,
    output logic                                     access_rdata_error_o,
    input  logic                                     status_clear_i,
    output logic                                     status_latched_o,
    output logic [  LinkIdxW-1:0]                    status_table_o,
    output logic [CoordAddrW-1:0]                    status_entry_o,
    output logic                                     ecc_single_o,
    output logic                                     ecc_double_o,
    output logic                                     seu_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_coord_if coord ();
  sey_coord_access_if access ();

  // The wrapper package's configuration word has no coordinate enable yet, so the interface is
  // driven here, with every field the tables do not read tied to zero.
  always_comb begin
    timing.phase        = phase_i;
    timing.xing         = 1'b0;
    timing.bx           = '0;
    timing.l1a          = 1'b0;
    timing.evt          = '0;
    timing.bc0          = 1'b0;
    timing.bcr          = 1'b0;
    timing.ecr          = 1'b0;
    timing.resync       = 1'b0;
    timing.test_pulse   = 1'b0;
    timing.rephase      = 1'b0;
    timing.apply_shadow = 1'b0;
    timing.xing_next    = 1'b0;
    timing.stretch      = 1'b0;
    timing.quiet        = 1'b0;
  end

  always_comb begin
    cfg.link_enable             = '0;
    cfg.pattern_enable          = '0;
    cfg.depth                   = '0;
    cfg.window                  = '0;
    cfg.orbit                   = '0;
    cfg.global_offset           = '0;
    cfg.err_consecutive         = '0;
    cfg.err_in_span             = '0;
    cfg.order_slip              = '0;
    cfg.trunc_limit             = '0;
    cfg.throttle_high           = '0;
    cfg.throttle_low            = '0;
    cfg.pattern_last            = '0;
    cfg.pattern_loop            = 1'b0;
    cfg.pattern_on_test_pulse   = 1'b0;
    cfg.align_timeout           = '0;
    cfg.guard                   = '0;
    cfg.prbs_enable             = '0;
    cfg.coord_enable            = '0;
    cfg.coord_enable[Links-1:0] = coord_enable_i;
    cfg.spy_link                = '0;
    cfg.spy_source              = spy_source_e'(0);
    cfg.spy_pretrigger          = '0;
    cfg.realign                 = 1'b0;
    cfg.pattern_start           = 1'b0;
    cfg.pattern_stop            = 1'b0;
    cfg.clear_counters          = 1'b0;
    cfg.spy_arm                 = 1'b0;
    cfg.spy_trigger             = 1'b0;
  end

  // the links past Links are left out
  always_comb begin
    coord.load                = load_i;
    coord.position            = '0;
    coord.position[Links-1:0] = position_i;
  end

  assign angle_o              = coord.angle[Links-1:0];
  assign convert_o            = coord.convert[Links-1:0];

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

endmodule
