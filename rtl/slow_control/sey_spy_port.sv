module sey_spy_port
  import sey_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      addr_write_i,
    input  logic                      data_read_i,
    input  logic           [RegW-1:0] wdata_i,
    output logic           [RegW-1:0] addr_reg_o,
    output logic           [RegW-1:0] data_reg_o,
           sey_spy_if.ctrl            access,
    output logic                      seu_o
);

  localparam int StatusLo = 16;
  localparam int NotReadyBit = 29;
  localparam int ReadErrorBit = 30;
  localparam int AutoIncrementBit = 31;

  typedef struct packed {
    logic                auto_increment;
    logic [SpyAddrW-1:0] word;
    logic                read_pending;
    logic                busy;
    logic [SpyAddrW-1:0] busy_word;
  } port_t;

  port_t port_q;
  port_t port_d;
  aligned_word_t data_q;
  logic read_error_q;
  logic not_ready_q;
  logic done;

  assign done = port_q.busy && access.ack;

  // address and read requests; 63 wraps to 0
  always_comb begin
    port_d = port_q;

    if (addr_write_i) begin
      port_d.auto_increment = wdata_i[AutoIncrementBit];
      port_d.word = wdata_i[SpyAddrW-1:0];
      port_d.read_pending = 1'b1;
    end else if (data_read_i && port_q.auto_increment) begin
      port_d.word = port_q.word + 1'b1;
      port_d.read_pending = 1'b1;
    end

    if (done) begin
      port_d.busy = 1'b0;
    end else if (!port_q.busy && port_q.read_pending) begin
      port_d.busy = 1'b1;
      port_d.busy_word = port_q.word;
      port_d.read_pending = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width($bits(port_t))
  ) u_port (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (port_d),
      .q_o       (port_q),
      .mismatch_o(seu_o)
  );

  // a read before the capture is done returns zeros and the not-ready flag
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_q <= '0;
      read_error_q <= 1'b0;
      not_ready_q <= 1'b0;
    end else if (done) begin
      data_q <= access.not_ready ? '0 : access.rdata;
      read_error_q <= !access.not_ready && access.rdata_error;
      not_ready_q <= access.not_ready;
    end
  end

  assign access.req  = port_q.busy;
  assign access.addr = port_q.busy_word;

  always_comb begin
    addr_reg_o = '0;
    addr_reg_o[SpyAddrW-1:0] = port_q.word;
    addr_reg_o[StatusLo+:StatusW] = data_q.status;
    addr_reg_o[NotReadyBit] = not_ready_q;
    addr_reg_o[ReadErrorBit] = read_error_q;
    addr_reg_o[AutoIncrementBit] = port_q.auto_increment;
  end

  assign data_reg_o = data_q.stub;

endmodule
