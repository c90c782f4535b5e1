module sey_shadow_regs
  import sey_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     apply_shadow_i,
    input  logic                     write_i,
    input  logic [     RegAddrW-1:0] write_addr_i,
    input  logic [          BxW-1:0] write_data_i,
    output logic [ LatencyAddrW-1:0] depth_shadow_o,
    output logic [ LatencyAddrW-1:0] depth_active_o,
    output logic [      WindowW-1:0] window_shadow_o,
    output logic [      WindowW-1:0] window_active_o,
    output logic [          BxW-1:0] orbit_shadow_o,
    output logic [          BxW-1:0] orbit_active_o,
    output logic [GlobalOffsetW-1:0] offset_shadow_o,
    output logic [GlobalOffsetW-1:0] offset_active_o,
    output logic [              1:0] status_o,
    output logic                     seu_o
);

  localparam int DepthW = LatencyAddrW;
  localparam int OrbitW = BxW;
  localparam int ShadowStatusW = 2;
  localparam int ShadowApplied = 0;
  localparam int ShadowPending = 1;
  localparam int NumVoters = 9;

  localparam logic [DepthW-1:0] DepthReset = DepthW'(DepthDefault);
  localparam logic [WindowW-1:0] WindowReset = WindowW'(3);
  localparam logic [OrbitW-1:0] OrbitReset = OrbitW'(OrbitDefault);

  logic [NumVoters-1:0] mismatch;
  logic [DepthW-1:0] depth_shadow_q;
  logic [DepthW-1:0] depth_active_q;
  logic [WindowW-1:0] window_shadow_q;
  logic [WindowW-1:0] window_active_q;
  logic [OrbitW-1:0] orbit_shadow_q;
  logic [OrbitW-1:0] orbit_active_q;
  logic [GlobalOffsetW-1:0] offset_shadow_q;
  logic [GlobalOffsetW-1:0] offset_active_q;
  logic [ShadowStatusW-1:0] shadow_status_q;
  logic [ShadowStatusW-1:0] shadow_status_d;
  logic shadow_write;

  function automatic logic hit(logic [RegAddrW-1:0] reg_addr);
    return write_i && (write_addr_i == reg_addr);
  endfunction

  sey_tmr_reg #(
      .Width     (DepthW),
      .ResetValue(DepthReset)
  ) u_depth_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegLatencyDepth)),
      .d_i       (write_data_i[DepthW-1:0]),
      .q_o       (depth_shadow_q),
      .mismatch_o(mismatch[0])
  );

  sey_tmr_reg #(
      .Width     (DepthW),
      .ResetValue(DepthReset)
  ) u_depth_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (apply_shadow_i),
      .d_i       (depth_shadow_q),
      .q_o       (depth_active_q),
      .mismatch_o(mismatch[1])
  );

  sey_tmr_reg #(
      .Width     (WindowW),
      .ResetValue(WindowReset)
  ) u_window_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegWindowSize)),
      .d_i       (write_data_i[WindowW-1:0]),
      .q_o       (window_shadow_q),
      .mismatch_o(mismatch[2])
  );

  sey_tmr_reg #(
      .Width     (WindowW),
      .ResetValue(WindowReset)
  ) u_window_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (apply_shadow_i),
      .d_i       (window_shadow_q),
      .q_o       (window_active_q),
      .mismatch_o(mismatch[3])
  );

  sey_tmr_reg #(
      .Width     (OrbitW),
      .ResetValue(OrbitReset)
  ) u_orbit_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegOrbitLength)),
      .d_i       (write_data_i[OrbitW-1:0]),
      .q_o       (orbit_shadow_q),
      .mismatch_o(mismatch[4])
  );

  sey_tmr_reg #(
      .Width     (OrbitW),
      .ResetValue(OrbitReset)
  ) u_orbit_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (apply_shadow_i),
      .d_i       (orbit_shadow_q),
      .q_o       (orbit_active_q),
      .mismatch_o(mismatch[5])
  );

  sey_tmr_reg #(
      .Width(GlobalOffsetW)
  ) u_offset_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (hit(RegGlobalOffset)),
      .d_i       (write_data_i[GlobalOffsetW-1:0]),
      .q_o       (offset_shadow_q),
      .mismatch_o(mismatch[6])
  );

  sey_tmr_reg #(
      .Width(GlobalOffsetW)
  ) u_offset_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (apply_shadow_i),
      .d_i       (offset_shadow_q),
      .q_o       (offset_active_q),
      .mismatch_o(mismatch[7])
  );

  // a shadow write in the apply_shadow cycle stays pending: the active copy
  // takes the value from before the write
  assign shadow_write = write_i && (write_addr_i inside {[RegLatencyDepth : RegGlobalOffset]});

  always_comb begin
    shadow_status_d = shadow_status_q;
    if (shadow_write) begin
      shadow_status_d[ShadowApplied] = 1'b0;
      shadow_status_d[ShadowPending] = 1'b1;
    end else if (apply_shadow_i) begin
      shadow_status_d[ShadowApplied] = 1'b1;
      shadow_status_d[ShadowPending] = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width(ShadowStatusW)
  ) u_shadow_status (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (shadow_status_d),
      .q_o       (shadow_status_q),
      .mismatch_o(mismatch[8])
  );

  assign depth_shadow_o = depth_shadow_q;
  assign depth_active_o = depth_active_q;
  assign window_shadow_o = window_shadow_q;
  assign window_active_o = window_active_q;
  assign orbit_shadow_o = orbit_shadow_q;
  assign orbit_active_o = orbit_active_q;
  assign offset_shadow_o = offset_shadow_q;
  assign offset_active_o = offset_active_q;
  assign status_o = shadow_status_q;
  assign seu_o = |mismatch;

endmodule
