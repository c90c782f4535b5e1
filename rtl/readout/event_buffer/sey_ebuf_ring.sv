module sey_ebuf_ring
  import sey_pkg::*;
#(
    parameter int Links = NumLinks,
    parameter int RingRows = RingDepth
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         write_i,
    input  logic         [RingAddrW-1:0] write_address_i,
    input  aligned_row_t                 write_row_i,
    input  logic                         offer_i,
    input  logic                         take_i,
    input  logic                         begin_i,
    input  logic         [RingAddrW-1:0] start_i,
    input  logic         [  WindowW-1:0] rows_i,
    output logic                         busy_o,
    output logic                         item_valid_o,
    input  logic                         item_ready_i,
    output logic                         item_is_xing_o,
    output logic                         item_last_o,
    output logic         [  StreamW-1:0] item_data_o,
    output logic                         item_errored_o,
    output logic         [ LinkIdxW-1:0] item_link_o,
    output logic                         item_ring_error_o,
    output logic                         ecc_single_o,
    output logic                         ecc_double_o,
    output logic                         seu_o
);

  localparam int RowAddrW = $clog2(RingRows);
  localparam int RowW = Links * EccWordW;

  logic window_done;

  typedef logic [RowAddrW-1:0] address_t;

  // window read: ram output (fetch), raw row register (held) and emit stage (row)
  typedef struct packed {
    logic               busy;
    address_t           read_address;
    logic [WindowW-1:0] rows_left;
    logic               fetch_valid;
    logic               fetch_last;
    logic               held_valid;
    logic               held_last;
    logic               row_valid;
    logic               row_last;
    logic               xing_pending;
    logic [Links-1:0]   pending;
  } read_t;

  typedef struct packed {
    logic                is_xing;
    logic                last;
    logic [StreamW-1:0]  data;
    logic                errored;
    logic [LinkIdxW-1:0] link;
    logic                ring_error;
  } item_t;

  typedef struct packed {
    logic head_valid;
    logic spare_valid;
  } skid_t;

  typedef struct packed {
    logic is_xing;
    logic last;
  } framing_t;

  typedef struct packed {
    logic [StreamW-1:0]  data;
    logic                errored;
    logic [LinkIdxW-1:0] link;
    logic                ring_error;
  } payload_t;

  read_t                read_q;
  read_t                read_d;
  skid_t                skid_q;
  skid_t                skid_d;
  logic  [         2:0] seu;

  logic                 ram_read;
  logic                 prime;
  logic                 ram_req;
  logic  [RowAddrW-1:0] ram_address;
  logic  [    RowW-1:0] write_code;
  logic  [    RowW-1:0] read_code;

  // encode
  for (genvar link = 0; link < Links; link++) begin : gen_encode
    sey_secded_enc #(
        .DataW (AlignedW),
        .CheckW(EccCheckW)
    ) u_enc (
        .data_i(write_row_i[link]),
        .code_o(write_code[link*EccWordW+:EccWordW])
    );
  end

  // The matcher writes at most one row per crossing and takes the port first; reads fill the rest.
  // While the ring is idle, the first row of the window descriptor on offer is read ahead, so the
  // decode register adds no cycle to the start of a window. Its rows are all written before the
  // descriptor, and the macro output holds the row until the next read.
  assign ram_req = write_i || ram_read || prime;
  assign ram_address = write_i ? write_address_i[RowAddrW-1:0] :
      read_q.busy ? read_q.read_address : start_i[RowAddrW-1:0];

  sey_ram_1p #(
      .Depth(RingRows),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (write_i),
      .addr_i (ram_address),
      .wdata_i(write_code),
      .wmask_i('1),
      .rdata_o(read_code)
  );

  // The raw row is registered before its decode, because the macro clock-to-data leaves no room
  // for the decode in the read cycle. A fetched row waits on the macro output while the held row is
  // busy.
  logic            capture;
  logic [RowW-1:0] held_code_q;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      held_code_q <= read_code;
    end
  end

  // decode the held row
  aligned_word_t [Links-1:0] decoded;
  logic          [Links-1:0] single;
  logic          [Links-1:0] double;
  logic          [Links-1:0] held_valid_bits;
  logic          [Links-1:0] held_error_bits;

  for (genvar link = 0; link < Links; link++) begin : gen_decode
    sey_secded_dec #(
        .DataW (AlignedW),
        .CheckW(EccCheckW)
    ) u_dec (
        .code_i  (held_code_q[link*EccWordW+:EccWordW]),
        .data_o  (decoded[link]),
        .single_o(single[link]),
        .double_o(double[link])
    );

    // an uncorrectable word is delivered errored, with its stub as read
    assign held_valid_bits[link] = !double[link] && decoded[link].status == StatusValid;
    assign held_error_bits[link] = double[link] || decoded[link].status == StatusErrored;
  end

  // emit stage row
  stub_t [Links-1:0] row_stub_q;
  logic  [Links-1:0] row_valid_bits_q;
  logic  [Links-1:0] row_error_bits_q;
  logic              row_double_q;
  logic  [Links-1:0] lowest;
  logic  [Links-1:0] remaining;
  logic              push;
  logic              row_done;
  logic              load;
  logic              skid_ready;
  item_t             item;

  assign lowest = read_q.pending & ~(read_q.pending - 1'b1);
  assign remaining = read_q.pending & ~lowest;

  always_comb begin
    item = '0;
    if (read_q.xing_pending) begin
      item.is_xing = 1'b1;
      item.last = read_q.row_last && read_q.pending == '0;
      item.data = {NumLinks'(row_valid_bits_q), NumLinks'(row_error_bits_q)};
      item.ring_error = row_double_q;
    end else begin
      item.last = read_q.row_last && remaining == '0;
      for (int link = 0; link < Links; link++) begin
        if (lowest[link]) begin
          item.data = row_stub_q[link];
          item.errored = row_error_bits_q[link];
          item.link = LinkIdxW'(link);
        end
      end
    end
  end

  assign push = read_q.row_valid && skid_ready;
  assign row_done = push && (read_q.xing_pending ? read_q.pending == '0 : remaining == '0);
  assign load = read_q.held_valid && (!read_q.row_valid || row_done);
  assign capture = read_q.busy && read_q.fetch_valid && (!read_q.held_valid || load);
  assign ram_read = read_q.busy && read_q.rows_left != '0 && !write_i &&
      (!read_q.fetch_valid || capture);
  assign prime = !read_q.busy && !read_q.fetch_valid && offer_i && !write_i;

  always_comb begin
    read_d = read_q;

    // fetch stage
    if (ram_read) begin
      read_d.read_address = read_q.read_address + 1'b1;
      read_d.rows_left = read_q.rows_left - 1'b1;
      read_d.fetch_valid = 1'b1;
      read_d.fetch_last = read_q.rows_left == WindowW'(1);
    end else if (capture) begin
      read_d.fetch_valid = 1'b0;
    end
    if (prime) begin
      read_d.fetch_valid = 1'b1;
    end

    // held stage
    if (capture) begin
      read_d.held_valid = 1'b1;
      read_d.held_last  = read_q.fetch_last;
    end else if (load) begin
      read_d.held_valid = 1'b0;
    end

    // emit stage
    if (push) begin
      if (read_q.xing_pending) begin
        read_d.xing_pending = 1'b0;
      end else begin
        read_d.pending = remaining;
      end
    end
    if (row_done) begin
      read_d.row_valid = 1'b0;
    end
    if (load) begin
      read_d.row_valid = 1'b1;
      read_d.row_last = read_q.held_last;
      read_d.xing_pending = 1'b1;
      read_d.pending = held_valid_bits | held_error_bits;
    end

    // window start and end
    if (window_done) begin
      read_d.busy = 1'b0;
    end
    if (begin_i) begin
      read_d.busy = 1'b1;
      if (read_q.fetch_valid || prime) begin
        read_d.read_address = start_i[RowAddrW-1:0] + 1'b1;
        read_d.rows_left = (rows_i == '0) ? '0 : rows_i - 1'b1;
        read_d.fetch_last = rows_i <= WindowW'(1);
      end else begin
        read_d.read_address = start_i[RowAddrW-1:0];
        read_d.rows_left = (rows_i == '0) ? WindowW'(1) : rows_i;
      end
    end else if (take_i) begin
      // a run or an errored descriptor drops the row read ahead
      read_d.fetch_valid = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width($bits(read_t))
  ) u_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (read_d),
      .q_o       (read_q),
      .mismatch_o(seu[0])
  );

  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int link = 0; link < Links; link++) begin
        row_stub_q[link] <= decoded[link].stub;
      end
      row_valid_bits_q <= held_valid_bits;
      row_error_bits_q <= held_error_bits;
      row_double_q <= |double;
    end
  end

  // ecc events, per-link flags registered before the or
  logic             loaded_q;
  logic [Links-1:0] single_q;
  logic [Links-1:0] double_q;

  always_ff @(posedge clk_i) begin
    single_q <= single;
    double_q <= double;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      ecc_single_o <= 1'b0;
      ecc_double_o <= 1'b0;
    end else begin
      loaded_q     <= load;
      ecc_single_o <= loaded_q && |single_q;
      ecc_double_o <= loaded_q && |double_q;
    end
  end

  // item skid: two entries, so item_ready never reaches the ram
  framing_t head_q;
  framing_t head_d;
  framing_t spare_q;
  framing_t spare_d;
  framing_t item_framing;
  payload_t head_data_q;
  payload_t spare_data_q;
  payload_t item_payload;
  logic pop;

  assign skid_ready = !skid_q.spare_valid;
  assign pop = skid_q.head_valid && item_ready_i;

  always_comb begin
    skid_d = skid_q;
    if (pop) begin
      skid_d.head_valid  = skid_q.spare_valid || push;
      skid_d.spare_valid = 1'b0;
    end else if (push) begin
      skid_d.head_valid  = 1'b1;
      skid_d.spare_valid = skid_q.head_valid;
    end
  end

  sey_tmr_reg #(
      .Width($bits(skid_t))
  ) u_skid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (skid_d),
      .q_o       (skid_q),
      .mismatch_o(seu[1])
  );

  assign item_payload = '{
          data: item.data,
          errored: item.errored,
          link: item.link,
          ring_error: item.ring_error
      };
  assign item_framing = '{is_xing: item.is_xing, last: item.last};

  always_ff @(posedge clk_i) begin
    if (pop) begin
      head_data_q <= skid_q.spare_valid ? spare_data_q : item_payload;
    end else if (push && !skid_q.head_valid) begin
      head_data_q <= item_payload;
    end
    if (push && skid_q.head_valid && !pop) begin
      spare_data_q <= item_payload;
    end
  end

  // The last flag ends the window for both the builder and the read state, so a flipped flag
  // would stall the readout. The framing bits of the skid entries are therefore voted.
  always_comb begin
    head_d  = head_q;
    spare_d = spare_q;
    if (pop) begin
      head_d = skid_q.spare_valid ? spare_q : item_framing;
    end else if (!skid_q.head_valid && push) begin
      head_d = item_framing;
    end
    if (!pop && push && skid_q.head_valid) begin
      spare_d = item_framing;
    end
  end

  sey_tmr_reg #(
      .Width(2 * $bits(framing_t))
  ) u_framing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({head_d, spare_d}),
      .q_o       ({head_q, spare_q}),
      .mismatch_o(seu[2])
  );

  assign item_valid_o      = skid_q.head_valid;
  assign item_is_xing_o    = head_q.is_xing;
  assign item_last_o       = head_q.last;
  assign item_data_o       = head_data_q.data;
  assign item_errored_o    = head_data_q.errored;
  assign item_link_o       = head_data_q.link;
  assign item_ring_error_o = head_data_q.ring_error;
  assign window_done       = pop && head_q.last;
  assign busy_o            = read_q.busy;
  assign seu_o             = |seu;

endmodule
