module sey_latency_buffer
  import sey_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
           sey_timing_if.unit timing,
           sey_cfg_if.unit    cfg,
           sey_aligned_if.dst aligned,
           sey_row_if.src     row,
    output logic              ecc_single_o,
    output logic              ecc_double_o,
    output logic              seu_o
);

  // read by the bound checker: injected rows arrive in the timing.xing cycle, so row.strobe
  // comes one cycle after it
  /* verilator lint_off UNUSEDPARAM */
  localparam int RowStrobeAfterXing = 1;
  /* verilator lint_on UNUSEDPARAM */
  localparam int RowW = NumLinks * EccWordW;

  typedef logic [LatencyAddrW-1:0] address_t;

  logic                         write;
  logic                         write_seu;
  logic                         read;
  address_t                     write_address;
  address_t                     write_address_d;
  logic                         write_address_seu;
  address_t                     written;
  address_t                     written_d;
  logic                         written_seu;

  address_t                     depth;
  address_t                     depth_q;
  logic                         depth_seu;
  address_t                     read_address;

  logic          [    RowW-1:0] code;
  logic          [    RowW-1:0] ram_rdata;
  logic          [    RowW-1:0] read_code_q;
  logic                         ram_req;
  address_t                     ram_addr;

  aligned_word_t [NumLinks-1:0] decoded;
  logic          [NumLinks-1:0] single;
  logic          [NumLinks-1:0] double;
  logic          [NumLinks-1:0] single_q;
  logic          [NumLinks-1:0] double_q;
  logic                         stale;
  aligned_row_t                 row_q;
  logic                         stale_q;
  logic                         stale_seu;

  // The macro is read in the strobe cycle and written in the cycle after, so that its output
  // is registered before the decode and the row still reaches row_q at the next strobe. The
  // depth changes only between crossings, so the earlier read sees the same depth.
  assign read = aligned.strobe;

  sey_tmr_reg #(
      .Width(1)
  ) u_write (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (read),
      .q_o       (write),
      .mismatch_o(write_seu)
  );

  // active depth
  assign depth = cfg.depth < address_t'(DepthMin) ? address_t'(DepthMin) : cfg.depth;

  // write pointer
  assign write_address_d = write_address + 1'b1;

  sey_tmr_reg #(
      .Width(LatencyAddrW)
  ) u_write_address (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (write),
      .d_i       (write_address_d),
      .q_o       (write_address),
      .mismatch_o(write_address_seu)
  );

  // The read serves the next crossing, whose row will take write_address + 1, so it addresses
  // D - 1 rows before that one.
  assign read_address = write_address + address_t'(2) - depth;

  // rows written since reset or discontinuity, saturating
  always_comb begin
    written_d = written;
    if (aligned.discontinuity) begin
      written_d = address_t'(1);
    end else if (written != '1) begin
      written_d = written + 1'b1;
    end
  end

  sey_tmr_reg #(
      .Width(LatencyAddrW)
  ) u_written (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (aligned.strobe),
      .d_i       (written_d),
      .q_o       (written),
      .mismatch_o(written_seu)
  );

  // buffer memory, written from the row that the aligner holds for the crossing
  for (genvar link = 0; link < NumLinks; link++) begin : gen_encode
    sey_secded_enc #(
        .DataW (AlignedW),
        .CheckW(EccCheckW)
    ) u_enc (
        .data_i(aligned.row[link]),
        .code_o(code[link*EccWordW+:EccWordW])
    );
  end

  assign ram_req  = write | read;
  assign ram_addr = write ? write_address : read_address;

  sey_ram_1p #(
      .Depth(LatencyDepth),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (write),
      .addr_i (ram_addr),
      .wdata_i(code),
      .wmask_i('1),
      .rdata_o(ram_rdata)
  );

  // raw code word, registered as it leaves the macro
  always_ff @(posedge clk_i) begin
    if (write) begin
      read_code_q <= ram_rdata;
    end
  end

  // decode at the next strobe, when the count includes the row arriving with it
  for (genvar link = 0; link < NumLinks; link++) begin : gen_decode
    sey_secded_dec #(
        .DataW (AlignedW),
        .CheckW(EccCheckW)
    ) u_dec (
        .code_i  (read_code_q[link*EccWordW+:EccWordW]),
        .data_o  (decoded[link]),
        .single_o(single[link]),
        .double_o(double[link])
    );
  end

  // The depth of the read decides the stale test too. It resets to the largest depth, so rows
  // presented before the first read after reset are stale.
  sey_tmr_reg #(
      .Width     (LatencyAddrW),
      .ResetValue('1)
  ) u_depth (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (read),
      .d_i       (depth),
      .q_o       (depth_q),
      .mismatch_o(depth_seu)
  );

  assign stale = written_d < depth_q;

  sey_tmr_reg #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_stale (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (aligned.strobe),
      .d_i       (stale),
      .q_o       (stale_q),
      .mismatch_o(stale_seu)
  );

  // per-link error flags, combined only after the register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      single_q <= '0;
      double_q <= '0;
    end else begin
      single_q <= {NumLinks{aligned.strobe & ~stale}} & single;
      double_q <= {NumLinks{aligned.strobe & ~stale}} & double;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aligned.strobe) begin
      for (int link = 0; link < NumLinks; link++) begin
        row_q[link] <= decoded[link];
        if (stale) begin
          row_q[link] <= '{status: StatusErrored, stub: '0};
        end else if (double[link]) begin
          row_q[link].status <= StatusErrored;
        end
      end
    end
  end

  assign row.row      = row_q;
  assign row.stale    = stale_q;
  assign row.strobe   = write;
  assign ecc_single_o = |single_q;
  assign ecc_double_o = |double_q;

  assign seu_o        = write_seu | write_address_seu | written_seu | depth_seu | stale_seu;

endmodule
