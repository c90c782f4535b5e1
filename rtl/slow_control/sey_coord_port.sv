module sey_coord_port
  import sey_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               addr_write_i,
    input  logic                               data_write_i,
    input  logic                               data_read_i,
    input  logic                               status_clear_i,
    input  logic                    [RegW-1:0] wdata_i,
    output logic                    [RegW-1:0] addr_reg_o,
    output logic                    [RegW-1:0] data_reg_o,
    output logic                    [RegW-1:0] status_reg_o,
           sey_coord_access_if.ctrl            access,
    output logic                               seu_o
);

  localparam int EntryIndexW = LinkIdxW + CoordAddrW;
  localparam int AutoIncrementBit = 31;
  localparam int ReadErrorBit = 30;
  localparam int StatusLatchedBit = 31;

  typedef struct packed {
    logic                   auto_increment;
    logic [EntryIndexW-1:0] entry;
    logic [EntryIndexW-1:0] write_entry;
    logic                   write_pending;
    logic                   read_pending;
    logic                   busy;
    logic                   busy_write;
    logic [EntryIndexW-1:0] busy_entry;
  } port_t;

  port_t                   port_q;
  port_t                   port_d;
  logic                    done;
  logic  [EntryIndexW-1:0] next_entry;
  logic  [ CoordWordW-1:0] write_code;
  logic  [ CoordWordW-1:0] write_code_q;
  logic  [     AngleW-1:0] data_q;
  logic                    read_error_q;

  assign done = port_q.busy && access.ack;
  assign next_entry = port_q.entry + 1'b1;

  // the table field takes the carry, so one burst can fill several tables
  always_comb begin
    port_d = port_q;

    if (addr_write_i) begin
      port_d.auto_increment = wdata_i[AutoIncrementBit];
      port_d.entry = wdata_i[EntryIndexW-1:0];
      port_d.read_pending = 1'b1;
    end else if (data_write_i) begin
      port_d.write_entry   = port_q.entry;
      port_d.write_pending = 1'b1;
      if (port_q.auto_increment) begin
        port_d.entry = next_entry;
        port_d.read_pending = 1'b1;
      end
    end else if (data_read_i && port_q.auto_increment) begin
      port_d.entry = next_entry;
      port_d.read_pending = 1'b1;
    end

    // A request goes out at the edge that commits its register write, so that the tables see it
    // in the first cycle of the crossing. One access at a time, a write before the read after it.
    if (done) begin
      port_d.busy = 1'b0;
    end else if (!port_q.busy) begin
      if (port_d.write_pending) begin
        port_d.busy = 1'b1;
        port_d.busy_write = 1'b1;
        port_d.busy_entry = port_d.write_entry;
        port_d.write_pending = 1'b0;
      end else if (port_d.read_pending) begin
        port_d.busy = 1'b1;
        port_d.busy_write = 1'b0;
        port_d.busy_entry = port_d.entry;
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

  // The write is held as its code word until the free edge that stores it, so an upset in
  // that time leaves a correctable entry and never a valid wrong angle. It is held apart from the
  // read-back, so a read that ends late cannot replace it.
  sey_secded_enc #(
      .DataW (AngleW),
      .CheckW(CoordCheckW)
  ) u_write_enc (
      .data_i(wdata_i[AngleW-1:0]),
      .code_o(write_code)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_code_q <= '0;
    end else if (data_write_i) begin
      write_code_q <= write_code;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_q       <= '0;
      read_error_q <= 1'b0;
    end else if (data_write_i) begin
      data_q       <= wdata_i[AngleW-1:0];
      read_error_q <= 1'b0;
    end else if (done && !port_q.busy_write) begin
      data_q       <= access.rdata;
      read_error_q <= access.rdata_error;
    end
  end

  assign access.req = port_q.busy;
  assign access.we = port_q.busy_write;
  assign access.table_index = port_q.busy_entry[CoordAddrW+:LinkIdxW];
  assign access.entry = port_q.busy_entry[CoordAddrW-1:0];
  assign access.wdata = write_code_q;
  assign access.status_clear = status_clear_i;

  // register views
  always_comb begin
    addr_reg_o = '0;
    addr_reg_o[AutoIncrementBit] = port_q.auto_increment;
    addr_reg_o[ReadErrorBit] = read_error_q;
    addr_reg_o[EntryIndexW-1:0] = port_q.entry;

    data_reg_o = '0;
    data_reg_o[AngleW-1:0] = data_q;

    // the location reads 0 while nothing is latched
    status_reg_o = '0;
    status_reg_o[StatusLatchedBit] = access.status_latched;
    if (access.status_latched) begin
      status_reg_o[EntryIndexW-1:0] = {access.status_table, access.status_entry};
    end
  end

endmodule
