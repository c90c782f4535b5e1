module sey_pattern_port
  import sey_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 addr_write_i,
    input  logic                                 data_write_i,
    input  logic                                 data_read_i,
    input  logic                      [RegW-1:0] wdata_i,
    output logic                      [RegW-1:0] addr_reg_o,
    output logic                      [RegW-1:0] data_reg_o,
           sey_pattern_access_if.ctrl            access,
    output logic                                 seu_o
);

  localparam int WordAddrW = LinkIdxW + PatternAddrW;
  localparam int AutoIncrementBit = 31;
  localparam int ReadErrorBit = 30;

  typedef struct packed {
    logic                 auto_increment;
    logic [WordAddrW-1:0] word;
    logic [WordAddrW-1:0] write_word;
    logic                 write_pending;
    logic                 read_pending;
    logic                 busy;
    logic                 busy_write;
    logic [WordAddrW-1:0] busy_word;
  } port_t;

  port_t port_q;
  port_t port_d;
  logic [RegW-1:0] data_q;
  logic read_error_q;
  logic [WordAddrW-1:0] next_word;
  logic done;

  assign done = port_q.busy && access.ack;
  assign next_word = port_q.word + 1'b1;

  // the link field carries the increment, so one burst can fill several links
  always_comb begin
    port_d = port_q;

    if (addr_write_i) begin
      port_d.auto_increment = wdata_i[AutoIncrementBit];
      port_d.word = wdata_i[WordAddrW-1:0];
      port_d.read_pending = 1'b1;
    end else if (data_write_i) begin
      port_d.write_word = port_q.word;
      port_d.write_pending = 1'b1;
      if (port_q.auto_increment) begin
        port_d.word = next_word;
        port_d.read_pending = 1'b1;
      end
    end else if (data_read_i && port_q.auto_increment) begin
      port_d.word = next_word;
      port_d.read_pending = 1'b1;
    end

    // one access at a time; a write goes before the read that follows it
    if (done) begin
      port_d.busy = 1'b0;
    end else if (!port_q.busy) begin
      if (port_q.write_pending) begin
        port_d.busy = 1'b1;
        port_d.busy_write = 1'b1;
        port_d.busy_word = port_q.write_word;
        port_d.write_pending = 1'b0;
      end else if (port_q.read_pending) begin
        port_d.busy = 1'b1;
        port_d.busy_write = 1'b0;
        port_d.busy_word = port_q.word;
        port_d.read_pending = 1'b0;
      end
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_q <= '0;
      read_error_q <= 1'b0;
    end else if (data_write_i) begin
      data_q <= wdata_i;
      read_error_q <= 1'b0;
    end else if (done && !port_q.busy_write) begin
      data_q <= access.rdata;
      read_error_q <= access.rdata_error;
    end
  end

  assign access.req = port_q.busy;
  assign access.we = port_q.busy_write;
  assign access.link = port_q.busy_word[PatternAddrW+:LinkIdxW];
  assign access.addr = port_q.busy_word[PatternAddrW-1:0];
  assign access.wdata = data_q;

  always_comb begin
    addr_reg_o = '0;
    addr_reg_o[AutoIncrementBit] = port_q.auto_increment;
    addr_reg_o[ReadErrorBit] = read_error_q;
    addr_reg_o[WordAddrW-1:0] = port_q.word;
  end

  assign data_reg_o = data_q;

endmodule
