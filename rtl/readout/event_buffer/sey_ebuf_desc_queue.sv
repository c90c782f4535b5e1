module sey_ebuf_desc_queue
  import sey_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  write_i,
    input  desc_t write_desc_i,
    output logic  valid_o,
    output desc_t desc_o,
    output logic  error_o,
    output logic  run_o,
    input  logic  take_i,
    output logic  ecc_single_o,
    output logic  ecc_double_o,
    output logic  seu_o
);

  localparam int Copies = 2;
  localparam int Halves = 2;
  localparam int DataW = Halves * DescHalfDataW;
  localparam int CodeW = Halves * DescHalfW;

  typedef logic [DescAddrW:0] pointer_t;

  typedef struct packed {
    pointer_t write_pointer;
    pointer_t read_pointer;
    logic     in_flight;
    logic     in_flight_run;
    logic     out_valid;
    logic     out_run;
  } queue_t;

  queue_t                     queue_q;
  queue_t                     queue_d;
  logic   [    DescDepth-1:0] kind_q;
  logic   [    DescDepth-1:0] kind_d;
  logic   [              1:0] seu;

  logic                       read;
  logic                       pending;
  logic   [    DescAddrW-1:0] address;
  logic   [        DataW-1:0] write_data;
  logic   [        CodeW-1:0] write_code;
  logic   [        CodeW-1:0] read_code   [Copies];
  logic   [DescHalfDataW-1:0] half_data   [Copies] [Halves];
  logic   [Copies*Halves-1:0] half_single;
  logic   [Copies*Halves-1:0] half_double;
  logic   [       Copies-1:0] copy_good;
  // the bits above the descriptor are written as zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [        DataW-1:0] read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       read_error;
  logic   [        CodeW-1:0] out_code_q  [Copies];
  logic                       loaded_q;

  // One write per crossing has the port first and a read takes any other cycle. The read waits
  // for an empty output slot rather than for the take, to keep desc_ready off the macro inputs.
  assign pending = queue_q.write_pointer != queue_q.read_pointer;
  assign read = pending && !write_i && !queue_q.in_flight && !queue_q.out_valid;
  assign address = write_i ? queue_q.write_pointer[DescAddrW-1:0] :
      queue_q.read_pointer[DescAddrW-1:0];

  // two copies, each half with its own check bits
  assign write_data = DataW'(write_desc_i);

  for (genvar half = 0; half < Halves; half++) begin : gen_encode
    sey_secded_enc #(
        .DataW (DescHalfDataW),
        .CheckW(DescHalfCheckW)
    ) u_enc (
        .data_i(write_data[half*DescHalfDataW+:DescHalfDataW]),
        .code_o(write_code[half*DescHalfW+:DescHalfW])
    );
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
    sey_ram_1p #(
        .Depth(DescDepth),
        .Width(CodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write_i || read),
        .we_i   (write_i),
        .addr_i (address),
        .wdata_i(write_code),
        .wmask_i('1),
        .rdata_o(read_code[copy])
    );

    for (genvar half = 0; half < Halves; half++) begin : gen_decode
      sey_secded_dec #(
          .DataW (DescHalfDataW),
          .CheckW(DescHalfCheckW)
      ) u_dec (
          .code_i  (out_code_q[copy][half*DescHalfW+:DescHalfW]),
          .data_o  (half_data[copy][half]),
          .single_o(half_single[copy*Halves+half]),
          .double_o(half_double[copy*Halves+half])
      );
    end

    assign copy_good[copy] = ~|half_double[copy*Halves+:Halves];
  end

  // first copy that decodes
  always_comb begin
    read_data  = {half_data[1][1], half_data[1][0]};
    read_error = !copy_good[1];
    if (copy_good[0]) begin
      read_data  = {half_data[0][1], half_data[0][0]};
      read_error = 1'b0;
    end
  end

  // pointers and the output slot
  always_comb begin
    queue_d = queue_q;
    kind_d  = kind_q;
    if (write_i) begin
      queue_d.write_pointer = queue_q.write_pointer + 1'b1;
      kind_d[queue_q.write_pointer[DescAddrW-1:0]] = write_desc_i.is_run;
    end
    if (take_i) begin
      queue_d.out_valid = 1'b0;
    end
    queue_d.in_flight = read;
    if (read) begin
      queue_d.read_pointer  = queue_q.read_pointer + 1'b1;
      queue_d.in_flight_run = kind_q[queue_q.read_pointer[DescAddrW-1:0]];
    end
    if (queue_q.in_flight) begin
      queue_d.out_valid = 1'b1;
      queue_d.out_run   = queue_q.in_flight_run;
    end
  end

  sey_tmr_reg #(
      .Width($bits(queue_t))
  ) u_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(seu[0])
  );

  // the kind of every entry survives a loss of both copies, so its credit is returned correctly
  sey_tmr_reg #(
      .Width(DescDepth)
  ) u_kind (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (kind_d),
      .q_o       (kind_q),
      .mismatch_o(seu[1])
  );

  // The output slot keeps both raw code words and decodes them while it is offered. An upset there is
  // then corrected like a memory error, where a decoded copy could change the event count of a run.
  always_ff @(posedge clk_i) begin
    if (queue_q.in_flight) begin
      out_code_q <= read_code;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      ecc_single_o <= 1'b0;
      ecc_double_o <= 1'b0;
    end else begin
      loaded_q     <= queue_q.in_flight;
      ecc_single_o <= loaded_q && |half_single;
      ecc_double_o <= loaded_q && |half_double;
    end
  end

  always_comb begin
    desc_o = desc_t'(read_data[DescW-1:0]);
    desc_o.is_run = queue_q.out_run;
  end

  assign valid_o = queue_q.out_valid;
  assign error_o = read_error;
  assign run_o   = queue_q.out_run;
  assign seu_o   = |seu;

endmodule
