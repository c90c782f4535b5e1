module sey_async_fifo #(
    parameter int Width = 39,
    parameter int Depth = 8
) (
    // write side
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             wr_stop_i,
    output logic             wr_seu_o,

    // read side
    input  logic                   rd_clk_i,
    input  logic                   rd_rst_ni,
    input  logic                   rd_flush_i,
    input  logic                   rd_pop_i,
    output logic                   rd_open_o,
    output logic                   rd_ready_o,
    output logic                   rd_lost_o,
    output logic                   rd_overflow_o,
    output logic [$clog2(Depth):0] rd_level_o,
    output logic [$clog2(Depth):0] rd_written_o,
    output logic                   rd_writing_o,
    output logic [      Width-1:0] rd_data_o,
    output logic                   rd_parity_error_o,
    output logic                   rd_seu_o
);

  localparam int AddrW = $clog2(Depth);
  localparam int PtrW = AddrW + 1;
  localparam int WrStateW = 3;
  localparam int RdStateW = 2;
  localparam int OverflowBit = 2;

  // write side states. Every change the read side can see while it reads moves one bit,
  // and bit 2 is set only after a real overflow, so a sample caught half-way never reads
  // as an overflow. Leaving Run always passes through a state with bit 0 clear.
  typedef enum logic [WrStateW-1:0] {
    WrIdle         = 3'b000,
    WrAck          = 3'b001,
    WrRun          = 3'b011,
    WrStop         = 3'b010,
    WrOverflow     = 3'b111,
    WrOverflowStop = 3'b110
  } wr_state_e;

  // bit 1 is the flush request itself, so the synchronizer sees a single voted flop
  typedef enum logic [RdStateW-1:0] {
    RdRelease = 2'b00,
    RdOpen    = 2'b01,
    RdFlush   = 2'b10
  } rd_state_e;

  function automatic logic [PtrW-1:0] to_gray(logic [PtrW-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PtrW-1:0] to_binary(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] binary;
    binary[PtrW-1] = gray[PtrW-1];
    for (int bit_index = PtrW - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  // storage, parity in the top bit
  logic [Width:0] mem_q[Depth];

  // write side
  wr_state_e wr_state_q;
  wr_state_e wr_state_d;
  logic [WrStateW-1:0] wr_state_raw;
  logic wr_alive_q;
  logic wr_clear_n;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] wr_gray_q;
  logic [PtrW-1:0] wr_gray_d;
  logic [PtrW-1:0] rd_gray_sync;
  logic [PtrW-1:0] rd_ptr_sync;
  logic flush_req_sync;
  logic wr_full;
  logic wr_write;
  logic [2:0] wr_mismatch;

  // read side
  rd_state_e rd_state_q;
  rd_state_e rd_state_d;
  logic [RdStateW-1:0] rd_state_raw;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [PtrW-1:0] rd_gray_q;
  logic [PtrW-1:0] wr_gray_sync;
  wr_state_e wr_state_sync;
  logic [WrStateW-1:0] wr_state_sync_raw;
  logic rd_pop;
  logic [2:0] rd_mismatch;

  // write side synchronizers
  sey_sync #(
      .Width(1)
  ) u_flush_req_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_state_q[1]),
      .q_o   (flush_req_sync)
  );

  sey_sync #(
      .Width(PtrW)
  ) u_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_sync)
  );

  assign rd_ptr_sync = to_binary(rd_gray_sync);
  assign wr_full = (wr_ptr_q[AddrW-1:0] == rd_ptr_sync[AddrW-1:0]) &&
                   (wr_ptr_q[AddrW] != rd_ptr_sync[AddrW]);

  // a receive reset first leaves Run with the pointers held, and clears state and
  // pointers only from its second cycle, so the read side sees the write side stop
  // before the pointer jumps to zero
  always_ff @(posedge wr_clk_i) begin
    wr_alive_q <= wr_rst_ni;
  end

  assign wr_clear_n = wr_rst_ni || wr_alive_q;

  // write side handshake and pointer
  always_comb begin
    wr_state_d = wr_state_q;
    wr_ptr_d   = wr_ptr_q;
    wr_gray_d  = wr_gray_q;
    wr_write   = 1'b0;

    unique case (wr_state_q)
      WrIdle: begin
        if (flush_req_sync) wr_state_d = WrAck;
      end

      // the read side is flushing and waits for WrAck, so the two-bit step is not seen
      WrOverflow: begin
        if (flush_req_sync) wr_state_d = WrAck;
      end

      // rebase on the frozen read pointer; it is copied every cycle of the
      // acknowledge, so it has settled by the time the request falls
      WrAck: begin
        wr_ptr_d  = rd_ptr_sync;
        wr_gray_d = rd_gray_sync;
        if (!flush_req_sync) wr_state_d = WrRun;
      end

      WrRun: begin
        if (flush_req_sync) begin
          wr_state_d = WrAck;
        end else if (wr_stop_i) begin
          wr_state_d = WrStop;
        end else if (wr_valid_i && wr_full) begin
          wr_state_d = WrOverflow;
        end else if (wr_valid_i) begin
          wr_write  = 1'b1;
          wr_ptr_d  = wr_ptr_q + 1'b1;
          wr_gray_d = to_gray(wr_ptr_d);
        end
      end

      WrStop: wr_state_d = WrIdle;

      WrOverflowStop: wr_state_d = WrStop;

      default: wr_state_d = WrIdle;
    endcase

    // first reset cycle
    if (!wr_rst_ni) begin
      wr_state_d = wr_state_e'(wr_state_q & ~WrStateW'(1));
      wr_ptr_d   = wr_ptr_q;
      wr_gray_d  = wr_gray_q;
      wr_write   = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width     (WrStateW),
      .ResetValue(WrIdle)
  ) u_wr_state (
      .clk_i     (wr_clk_i),
      .rst_ni    (wr_clear_n),
      .en_i      (1'b1),
      .d_i       (wr_state_d),
      .q_o       (wr_state_raw),
      .mismatch_o(wr_mismatch[0])
  );

  assign wr_state_q = wr_state_e'(wr_state_raw);

  sey_tmr_reg #(
      .Width(PtrW)
  ) u_wr_ptr (
      .clk_i     (wr_clk_i),
      .rst_ni    (wr_clear_n),
      .en_i      (1'b1),
      .d_i       (wr_ptr_d),
      .q_o       (wr_ptr_q),
      .mismatch_o(wr_mismatch[1])
  );

  sey_tmr_reg #(
      .Width(PtrW)
  ) u_wr_gray (
      .clk_i     (wr_clk_i),
      .rst_ni    (wr_clear_n),
      .en_i      (1'b1),
      .d_i       (wr_gray_d),
      .q_o       (wr_gray_q),
      .mismatch_o(wr_mismatch[2])
  );

  always_ff @(posedge wr_clk_i) begin
    if (wr_write) begin
      mem_q[wr_ptr_q[AddrW-1:0]] <= {^wr_data_i, wr_data_i};
    end
  end

  assign wr_seu_o = |wr_mismatch;

  // read side synchronizers
  sey_sync #(
      .Width(WrStateW)
  ) u_wr_state_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_state_raw),
      .q_o   (wr_state_sync_raw)
  );

  sey_sync #(
      .Width(PtrW)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_sync)
  );

  assign wr_state_sync = wr_state_e'(wr_state_sync_raw);

  // read side handshake and pointer
  always_comb begin
    rd_state_d = rd_state_q;

    unique case (rd_state_q)
      RdFlush: begin
        if (wr_state_sync == WrAck) rd_state_d = RdRelease;
      end

      // a write side that drops out of the acknowledge without running was reset
      RdRelease: begin
        if (wr_state_sync == WrRun) begin
          rd_state_d = RdOpen;
        end else if (wr_state_sync != WrAck) begin
          rd_state_d = RdFlush;
        end
      end

      RdOpen: ;

      default: rd_state_d = RdFlush;
    endcase

    if (rd_flush_i) rd_state_d = RdFlush;
  end

  assign rd_pop   = rd_pop_i && (rd_state_q == RdOpen);
  assign rd_ptr_d = rd_ptr_q + PtrW'(rd_pop);

  sey_tmr_reg #(
      .Width     (RdStateW),
      .ResetValue(RdFlush)
  ) u_rd_state (
      .clk_i     (rd_clk_i),
      .rst_ni    (rd_rst_ni),
      .en_i      (1'b1),
      .d_i       (rd_state_d),
      .q_o       (rd_state_raw),
      .mismatch_o(rd_mismatch[0])
  );

  assign rd_state_q = rd_state_e'(rd_state_raw);

  sey_tmr_reg #(
      .Width(PtrW)
  ) u_rd_ptr (
      .clk_i     (rd_clk_i),
      .rst_ni    (rd_rst_ni),
      .en_i      (1'b1),
      .d_i       (rd_ptr_d),
      .q_o       (rd_ptr_q),
      .mismatch_o(rd_mismatch[1])
  );

  sey_tmr_reg #(
      .Width(PtrW)
  ) u_rd_gray (
      .clk_i     (rd_clk_i),
      .rst_ni    (rd_rst_ni),
      .en_i      (1'b1),
      .d_i       (to_gray(rd_ptr_d)),
      .q_o       (rd_gray_q),
      .mismatch_o(rd_mismatch[2])
  );

  // read port
  logic [Width:0] rd_entry;

  assign rd_entry          = mem_q[rd_ptr_q[AddrW-1:0]];
  assign rd_data_o         = rd_entry[Width-1:0];
  assign rd_parity_error_o = ^rd_entry;
  assign rd_level_o        = to_binary(wr_gray_sync) - rd_ptr_q;
  assign rd_written_o      = to_binary(wr_gray_sync);
  assign rd_writing_o      = wr_state_sync == WrRun;
  assign rd_open_o         = rd_state_q == RdOpen;
  assign rd_ready_o        = rd_open_o && (wr_state_sync == WrRun);
  assign rd_lost_o         = rd_open_o && (wr_state_sync != WrRun);
  assign rd_overflow_o     = rd_open_o && wr_state_sync_raw[OverflowBit];
  assign rd_seu_o          = |rd_mismatch;

endmodule
