module sey_coord_lut
  import sey_pkg::*;
#(
    parameter int Links = NumLinks
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
           sey_timing_if.unit       timing,
           sey_cfg_if.unit          cfg,
           sey_coord_if.lut         coord,
           sey_coord_access_if.unit access,
    output logic                    ecc_single_o,
    output logic                    ecc_double_o,
    output logic                    seu_o
);

  localparam int MacroWordW = 32;

  typedef struct packed {
    logic reading;
    logic ack;
    logic [LinkIdxW-1:0] table_index;
  } access_state_t;

  typedef struct packed {
    logic                  checking;
    logic                  pending;
    logic                  reserved;
    logic [LinkIdxW-1:0]   table_index;
    logic [CoordAddrW-1:0] entry;
    logic [LinkIdxW-1:0]   next_table;
    logic [CoordAddrW-1:0] next_entry;
  } scrub_t;

  typedef struct packed {
    logic                  latched;
    logic [LinkIdxW-1:0]   table_index;
    logic [CoordAddrW-1:0] entry;
  } status_t;

  logic                                            free;
  logic                                            access_serve;
  logic                                            access_write;
  logic                                            writeback_serve;
  logic                                            scrub_read;
  logic                                            cancel;

  access_state_t                                   access_state;
  access_state_t                                   access_state_d;
  scrub_t                                          scrub;
  scrub_t                                          scrub_d;
  status_t                                         status;
  status_t                                         status_d;
  logic          [      Links-1:0]                 convert;
  logic          [            3:0]                 mismatch;

  logic          [      Links-1:0]                 enabled;
  logic          [      Links-1:0]                 upper;
  logic          [      Links-1:0]                 candidates;
  logic          [      Links-1:0]                 first;
  logic                                            wrap;
  logic          [   LinkIdxW-1:0]                 read_table;
  logic          [ CoordAddrW-1:0]                 read_entry;
  logic                                            last_table;

  logic          [   LinkIdxW-1:0]                 op_table;
  logic          [ CoordAddrW-1:0]                 op_entry;
  logic                                            op_valid;
  logic                                            op_write;
  logic          [ CoordWordW-1:0]                 op_code;
  logic          [ CoordWordW-1:0]                 reserved_code;

  logic          [      Links-1:0]                 ram_req;
  logic          [      Links-1:0]                 ram_we;
  logic          [      Links-1:0][CoordAddrW-1:0] ram_addr;
  logic          [ MacroWordW-1:0]                 ram_wdata;
  // the upper bits of a macro word are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [      Links-1:0][MacroWordW-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [   LinkIdxW-1:0]                 read_select;
  logic          [ CoordWordW-1:0]                 read_word;
  logic          [     AngleW-1:0]                 check_angle;
  logic                                            check_single;
  logic                                            check_double;
  // the encoder also passes the data bits through
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ CoordWordW-1:0]                 check_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [CoordCheckW-1:0]                 syndrome;
  logic                                            check_bit_hit;
  logic          [ CoordWordW-1:0]                 repaired;
  logic          [ CoordWordW-1:0]                 held_q;

  logic          [ CoordWordW-1:0]                 access_code_q;
  logic          [     AngleW-1:0]                 access_angle;
  // a read-back is never counted, so its single-error flag has no reader
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            access_single;
  logic          [      Links-1:0]                 path_single;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            access_double;

  logic          [      Links-1:0][    AngleW-1:0] path_angle;
  logic          [      Links-1:0]                 path_double;

  logic                                            ecc_single_q;
  logic                                            ecc_double_q;

  // The free edge ends the first cycle of a crossing. A row edge is never free, because a row
  // loaded at the end of a middle cycle must stay on the macro outputs through the last cycle to
  // its strobe.
  assign free = ~timing.phase & ~coord.load;

  // Free-edge arbitration: slow control, then write-back, then scrubber read. The check cycle
  // after a scrubber read ends with a row edge in the aligner's timing, so it is never free. Where
  // a wrong phase makes it free, the scrubber still neither reads nor writes back at its end: the
  // check's outcome becomes pending at that edge and is written back at the next free one.
  assign access_serve = free & access.req & ~access_state.reading & ~access_state.ack;
  assign access_write = access_serve & access.we;
  assign writeback_serve = free & ~access_serve & scrub.pending;
  assign scrub_read = free & ~access_serve & ~scrub.pending & ~scrub.checking & (|enabled);

  // access handshake
  always_comb begin
    access_state_d         = access_state;
    access_state_d.reading = access_serve & ~access.we;
    access_state_d.ack     = access_state.reading;
    if (access_serve) begin
      access_state_d.table_index = access.table_index;
    end
  end

  sey_tmr_reg #(
      .Width($bits(access_state_t))
  ) u_access_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (access_state_d),
      .q_o       (access_state),
      .mismatch_o(mismatch[0])
  );

  // next enabled table from the pointer, by priority encoder
  assign enabled    = cfg.coord_enable[Links-1:0];
  assign upper      = enabled & ({Links{1'b1}} << scrub.next_table);
  assign wrap       = ~|upper;
  assign candidates = wrap ? enabled : upper;
  assign first      = candidates & (~candidates + 1'b1);

  always_comb begin
    read_table = '0;
    for (int link = 0; link < Links; link++) begin
      read_table |= LinkIdxW'(link) & {LinkIdxW{first[link]}};
    end
  end

  assign read_entry = scrub.next_entry + CoordAddrW'(wrap);
  assign last_table = read_table == LinkIdxW'(Links - 1);

  // A slow-control write to the entry in check or awaiting write-back cancels the write-back,
  // because the held word is older than the written one.
  assign cancel = access_write & (access.table_index == scrub.table_index) &
      (access.entry == scrub.entry);

  // scrubber
  always_comb begin
    scrub_d = scrub;
    scrub_d.checking = scrub_read;

    if (scrub_read) begin
      scrub_d.table_index = read_table;
      scrub_d.entry       = read_entry;
      scrub_d.next_table  = last_table ? '0 : read_table + 1'b1;
      scrub_d.next_entry  = read_entry + CoordAddrW'(last_table);
    end

    if (scrub.checking) begin
      scrub_d.pending  = check_single | check_double;
      scrub_d.reserved = check_double;
    end

    if (writeback_serve || cancel) begin
      scrub_d.pending = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width($bits(scrub_t))
  ) u_scrub (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (scrub_d),
      .q_o       (scrub),
      .mismatch_o(mismatch[1])
  );

  // A slow-control write is stored as the code word that the access port holds, never encoded
  // again, so an upset of the held word leaves an entry with an error and not a wrong angle.
  always_comb begin
    if (access_serve) begin
      op_table = access.table_index;
      op_entry = access.entry;
      op_code  = access.wdata;
    end else if (writeback_serve) begin
      op_table = scrub.table_index;
      op_entry = scrub.entry;
      op_code  = scrub.reserved ? reserved_code : held_q;
    end else begin
      op_table = read_table;
      op_entry = read_entry;
      op_code  = access.wdata;
    end
  end

  assign op_valid  = access_serve | writeback_serve | scrub_read;
  assign op_write  = access_write | writeback_serve;
  assign ram_wdata = MacroWordW'(op_code);

  sey_secded_enc #(
      .DataW (AngleW),
      .CheckW(CoordCheckW)
  ) u_reserved_enc (
      .data_i(AngleReserved),
      .code_o(reserved_code)
  );

  // tables
  for (genvar link = 0; link < Links; link++) begin : gen_table
    logic selected;

    assign selected = op_valid && op_table == LinkIdxW'(link);
    assign ram_req[link] = coord.load | selected;
    assign ram_we[link] = selected & op_write;
    assign ram_addr[link] = coord.load ? coord.position[link] : op_entry;

    sey_ram_1p #(
        .Depth(CoordDepth),
        .Width(MacroWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[link]),
        .we_i   (ram_we[link]),
        .addr_i (ram_addr[link]),
        .wdata_i(ram_wdata),
        .wmask_i('1),
        .rdata_o(ram_rdata[link])
    );

    // path decode in the strobe cycle, straight from the macro
    sey_secded_dec #(
        .DataW (AngleW),
        .CheckW(CoordCheckW)
    ) u_path_dec (
        .code_i  (ram_rdata[link][CoordWordW-1:0]),
        .data_o  (path_angle[link]),
        .single_o(path_single[link]),
        .double_o(path_double[link])
    );

    assign coord.angle[link] = path_double[link] ? AngleReserved : path_angle[link];
  end

  // links left out of a reduced instance
  for (genvar link = Links; link < NumLinks; link++) begin : gen_unused
    assign coord.angle[link]   = '0;
    assign coord.convert[link] = 1'b0;
  end

  // enable taken with the row
  sey_tmr_reg #(
      .Width(Links)
  ) u_convert (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (coord.load),
      .d_i       (enabled),
      .q_o       (convert),
      .mismatch_o(mismatch[2])
  );

  assign coord.convert[Links-1:0] = convert;

  // word read at the last free edge
  assign read_select = scrub.checking ? scrub.table_index : access_state.table_index;

  always_comb begin
    read_word = '0;
    for (int link = 0; link < Links; link++) begin
      read_word |= ram_rdata[link][CoordWordW-1:0] & {CoordWordW{read_select == LinkIdxW'(link)}};
    end
  end

  // scrubber check
  sey_secded_dec #(
      .DataW (AngleW),
      .CheckW(CoordCheckW)
  ) u_check_dec (
      .code_i  (read_word),
      .data_o  (check_angle),
      .single_o(check_single),
      .double_o(check_double)
  );

  sey_secded_enc #(
      .DataW (AngleW),
      .CheckW(CoordCheckW)
  ) u_check_enc (
      .data_i(read_word[AngleW-1:0]),
      .code_o(check_code)
  );

  // The write-back is the word as read with the located bit inverted, never a fresh encoding,
  // so an upset of the held word leaves an error for the next visit.
  assign syndrome = check_code[CoordWordW-1:AngleW] ^ read_word[CoordWordW-1:AngleW];
  assign check_bit_hit = check_single & (check_angle == read_word[AngleW-1:0]);
  assign repaired = {
    read_word[CoordWordW-1:AngleW] ^ (syndrome & {CoordCheckW{check_bit_hit}}), check_angle
  };

  always_ff @(posedge clk_i) begin
    if (scrub.checking) begin
      held_q <= repaired;
    end
  end

  // First uncorrectable entry, found a cycle after its check. The event of a clear's own cycle
  // comes from a read before the clear's crossing, so the clear wins over it.
  always_comb begin
    status_d = status;
    if (access.status_clear) begin
      status_d = '0;
    end else if (ecc_double_q && !status.latched) begin
      status_d.latched     = 1'b1;
      status_d.table_index = scrub.table_index;
      status_d.entry       = scrub.entry;
    end
  end

  sey_tmr_reg #(
      .Width($bits(status_t))
  ) u_status (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (status_d),
      .q_o       (status),
      .mismatch_o(mismatch[3])
  );

  assign access.status_latched = status.latched;
  assign access.status_table   = status.table_index;
  assign access.status_entry   = status.entry;

  // access read-back, decoded in the acknowledge cycle
  always_ff @(posedge clk_i) begin
    if (access_state.reading) begin
      access_code_q <= read_word;
    end
  end

  sey_secded_dec #(
      .DataW (AngleW),
      .CheckW(CoordCheckW)
  ) u_access_dec (
      .code_i  (access_code_q),
      .data_o  (access_angle),
      .single_o(access_single),
      .double_o(access_double)
  );

  // A write is acknowledged as it is served, so the read of an auto-increment step that follows
  // it can be requested in time for the next free edge.
  assign access.ack         = access_state.ack | access_write;
  assign access.rdata       = access_double ? access_code_q[AngleW-1:0] : access_angle;
  assign access.rdata_error = access_double;

  // table error events
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ecc_single_q <= 1'b0;
      ecc_double_q <= 1'b0;
    end else begin
      ecc_single_q <= scrub.checking & check_single;
      ecc_double_q <= scrub.checking & check_double;
    end
  end

  assign ecc_single_o = ecc_single_q;
  assign ecc_double_o = ecc_double_q;

  assign seu_o = |mismatch;

endmodule
