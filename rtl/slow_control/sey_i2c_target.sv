module sey_i2c_target
  import sey_pkg::*;
#(
    parameter int FilterSamples = 5,
    // SDA moves at least 300 ns after the SCL fall at the pin: two synchronizer
    // cycles and the filter come before these
    parameter int HoldCycles = 17,
    // START and STOP are judged on SDA delayed by this many cycles, so an SDA
    // change right at the SCL fall (zero hold) is seen with SCL already low
    parameter int StartStopDelay = 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                scl_i,
    input  logic                sda_i,
    output logic                sda_oe_o,
    input  logic [         2:0] dev_addr_i,
    output logic [RegAddrW-1:0] reg_addr_o,
    input  logic                reg_mapped_i,
    output logic                write_o,
    output logic [    RegW-1:0] wdata_o,
    output logic                read_o,
    input  logic [    RegW-1:0] rdata_i,
    output logic                seu_o
);

  localparam int HoldW = $clog2(HoldCycles + 1);
  localparam int ByteW = 8;
  localparam int BitIndexW = 3;
  localparam int ByteIndexW = 2;
  localparam logic [3:0] DeviceBase = 4'b0101;
  localparam logic [BitIndexW-1:0] LastBit = '1;
  localparam logic [ByteIndexW-1:0] LastByte = '1;

  typedef enum logic [2:0] {
    BusIdle   = 3'd0,
    BusRxByte = 3'd1,
    BusRxAck  = 3'd2,
    BusTxByte = 3'd3,
    BusTxAck  = 3'd4
  } bus_state_e;

  typedef enum logic [1:0] {
    ByteDevice   = 2'd0,
    ByteRegister = 2'd1,
    ByteData     = 2'd2
  } byte_kind_e;

  typedef struct packed {
    bus_state_e              state;
    byte_kind_e              kind;
    logic [BitIndexW-1:0]    bit_index;
    logic [ByteIndexW-1:0]   byte_index;
    logic [RegAddrW-1:0]     pointer;
    logic                    ack;
    logic [HoldW-1:0]        hold;
    logic                    sda_oe;
    logic                    scl_previous;
    logic [StartStopDelay:0] sda_history;
  } control_t;

  localparam control_t ControlReset = '{
      state: BusIdle,
      kind: ByteDevice,
      bit_index: '0,
      byte_index: '0,
      pointer: RegId,
      ack: 1'b0,
      hold: '0,
      sda_oe: 1'b0,
      scl_previous: 1'b1,
      sda_history: '1
  };

  logic scl_level;
  logic scl_rise;
  logic scl_fall;
  logic sda_level;
  logic scl_seu;
  logic sda_seu;
  logic control_seu;

  control_t control_q;
  control_t control_d;

  logic [ByteW-2:0] shift_q;
  logic [3*ByteW-1:0] write_buffer_q;
  logic [RegW-1:0] tx_data_q;

  logic [ByteW-1:0] byte_in;
  logic sda_late;
  logic sda_late_prev;
  logic start_seen;
  logic stop_seen;
  logic ack_now;
  logic tx_bit;
  logic drive;
  logic store_byte;
  logic snapshot;

  // line conditioning
  sey_i2c_filter #(
      .Samples(FilterSamples)
  ) u_scl_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (scl_i),
      .level_o(scl_level),
      .seu_o  (scl_seu)
  );

  sey_i2c_filter #(
      .Samples(FilterSamples)
  ) u_sda_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (sda_i),
      .level_o(sda_level),
      .seu_o  (sda_seu)
  );

  // bus conditions
  assign scl_rise = scl_level && !control_q.scl_previous;
  assign scl_fall = !scl_level && control_q.scl_previous;
  assign sda_late = control_q.sda_history[StartStopDelay-1];
  assign sda_late_prev = control_q.sda_history[StartStopDelay];
  assign start_seen = scl_level && sda_late_prev && !sda_late;
  assign stop_seen = scl_level && !sda_late_prev && sda_late;

  assign byte_in = {shift_q, sda_level};
  assign tx_bit = tx_data_q[{control_q.byte_index, ~control_q.bit_index}];

  // acknowledge of the byte just received; the register address byte is judged
  // once the register file has decoded the new pointer
  assign ack_now = (control_q.kind == ByteRegister) ? reg_mapped_i : control_q.ack;

  always_comb begin
    unique case (control_q.state)
      BusRxAck:  drive = ack_now;
      BusTxByte: drive = !tx_bit;
      default:   drive = 1'b0;
    endcase
  end

  // protocol
  always_comb begin
    control_d = control_q;
    control_d.scl_previous = scl_level;
    control_d.sda_history = {control_q.sda_history[StartStopDelay-1:0], sda_level};
    store_byte = 1'b0;
    snapshot = 1'b0;
    write_o = 1'b0;

    if (start_seen) begin
      control_d.state = BusRxByte;
      control_d.kind = ByteDevice;
      control_d.bit_index = '0;
      control_d.byte_index = '0;
    end else if (stop_seen) begin
      control_d.state = BusIdle;
      control_d.bit_index = '0;
      control_d.byte_index = '0;
    end else if (scl_rise) begin
      unique case (control_q.state)
        BusRxByte: begin
          control_d.bit_index = control_q.bit_index + 1'b1;
          if (control_q.bit_index == LastBit) begin
            control_d.state = BusRxAck;
            unique case (control_q.kind)
              ByteDevice: begin
                control_d.ack = (byte_in[ByteW-1:1] == {DeviceBase, dev_addr_i}) &&
                    (!byte_in[0] || reg_mapped_i);
              end
              ByteRegister: begin
                control_d.pointer = byte_in;
                control_d.ack = 1'b0;
              end
              default: begin
                control_d.ack = reg_mapped_i;
                if (reg_mapped_i) begin
                  control_d.byte_index = control_q.byte_index + 1'b1;
                  if (control_q.byte_index == LastByte) begin
                    write_o = 1'b1;
                    control_d.pointer = control_q.pointer + 1'b1;
                  end else begin
                    store_byte = 1'b1;
                  end
                end
              end
            endcase
          end
        end

        BusRxAck: begin
          control_d.bit_index = '0;
          if (!control_q.ack) begin
            control_d.state = BusIdle;
          end else if (control_q.kind == ByteDevice && shift_q[0]) begin
            control_d.state = BusTxByte;
            control_d.byte_index = '0;
            snapshot = 1'b1;
          end else begin
            control_d.state = BusRxByte;
            control_d.kind  = (control_q.kind == ByteDevice) ? ByteRegister : ByteData;
          end
        end

        BusTxByte: begin
          control_d.bit_index = control_q.bit_index + 1'b1;
          if (control_q.bit_index == LastBit) begin
            control_d.state = BusTxAck;
            control_d.byte_index = control_q.byte_index + 1'b1;
            if (control_q.byte_index == LastByte) begin
              control_d.pointer = control_q.pointer + 1'b1;
            end
          end
        end

        BusTxAck: begin
          control_d.bit_index = '0;
          if (sda_level) begin
            control_d.state = BusIdle;
          end else begin
            control_d.state = BusTxByte;
            snapshot = (control_q.byte_index == '0);
          end
        end

        default: ;
      endcase
    end

    // SDA output, moved only while SCL is low and HoldCycles after it fell
    if (scl_fall) begin
      control_d.hold = HoldW'(HoldCycles);
    end else if (scl_rise) begin
      control_d.hold = '0;
    end else if (control_q.hold != '0) begin
      control_d.hold = control_q.hold - 1'b1;
      if (control_q.hold == HoldW'(1) && !scl_level) begin
        control_d.sda_oe = drive;
        if (control_q.state == BusRxAck) begin
          control_d.ack = ack_now;
        end
      end
    end
  end

  sey_tmr_reg #(
      .Width     ($bits(control_t)),
      .ResetValue(ControlReset)
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_seu)
  );

  // byte data
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shift_q <= '0;
      write_buffer_q <= '0;
      tx_data_q <= '1;
    end else begin
      if (scl_rise && control_q.state == BusRxByte) begin
        shift_q <= byte_in[ByteW-2:0];
      end
      if (store_byte) begin
        write_buffer_q[control_q.byte_index*ByteW+:ByteW] <= byte_in;
      end
      if (snapshot) begin
        tx_data_q <= reg_mapped_i ? rdata_i : '1;
      end
    end
  end

  assign sda_oe_o = control_q.sda_oe;
  assign reg_addr_o = control_q.pointer;
  assign wdata_o = {byte_in, write_buffer_q};
  assign read_o = snapshot;
  assign seu_o = scl_seu | sda_seu | control_seu;

endmodule
