module tb_i2c_master
  import tb_top_pkg::*;
(
    output logic scl_o,
    output logic sda_low_o,
    input logic sda_i,
    input logic [6:0] device_i
);

  // fast-mode-plus timing, 1 MHz
  localparam longint LowPs = 600_000;
  localparam longint HighPs = 400_000;
  localparam longint HoldPs = 150_000;

  bit busy = 0;

  // a held write parks with SCL low before its last data bit until release_at
  bit parked = 0;
  longint release_at = 0;
  longint last_rise_ps = 0;

  // crossing that samples the last data bit of the latest write reported to the model
  longint write_sampled_w = -1;
  event write_sampled;

  initial begin
    scl_o = 1'b1;
    sda_low_o = 1'b0;
  end

  task automatic start_condition();
    sda_low_o = 1'b0;
    scl_o = 1'b1;
    #(HighPs);
    sda_low_o = 1'b1;
    #(HighPs);
    scl_o = 1'b0;
  endtask

  task automatic repeated_start();
    #(HoldPs);
    sda_low_o = 1'b0;
    #(LowPs - HoldPs);
    scl_o = 1'b1;
    #(HighPs);
    sda_low_o = 1'b1;
    #(HighPs);
    scl_o = 1'b0;
  endtask

  task automatic stop_condition();
    #(HoldPs);
    sda_low_o = 1'b1;
    #(LowPs - HoldPs);
    scl_o = 1'b1;
    #(HighPs);
    sda_low_o = 1'b0;
    #(LowPs);
  endtask

  // the crossing and phase of the cycle that samples a bit whose SCL rise is now, the cycle that the
  // seventh edge after the first edge that sees SCL high ends. A cycle counts in the crossing and
  // phase of the edge that closes it, as the strobe edge closes the phase-0 cycle and a frame launched
  // there is in the phase-1 cycle. The fast-command driver may or may not have moved to a new crossing
  // in this time step, so the count is taken from the strobe edge of the crossing it last started.
  task automatic scl_sample_crossing(output longint w, output int phase);
    longint edge_ps, close_ps;
    edge_ps = (longint'($time) - CorePeriodPs / 2) / CorePeriodPs * CorePeriodPs + CorePeriodPs / 2;
    check(edge_ps != longint'($time), "SCL rise of a last data bit away from a core edge");
    if (edge_ps <= longint'($time)) edge_ps += CorePeriodPs;
    close_ps = edge_ps + I2cSampleEdges * CorePeriodPs;
    w = w_now + (close_ps - t_now_crossing) / CrossingPs;
    phase = int'(((close_ps - t_now_crossing) % CrossingPs) / CorePeriodPs);
  endtask

  // one bit, SCL low on entry and on return; hook runs at the rising edge
  task automatic clock_bit(input bit value, output bit sampled);
    #(HoldPs);
    sda_low_o = !value;
    #(LowPs - HoldPs);
    scl_o = 1'b1;
    #(HighPs / 2);
    sampled = sda_i;
    #(HighPs / 2);
    scl_o = 1'b0;
  endtask

  task automatic write_byte(input logic [7:0] value, output bit ack, input int model_addr = -1,
                            input int unsigned model_value = 0, input bit hold = 1'b0);
    bit s;
    for (int i = 7; i >= 0; i--) begin
      if (i == 0 && (model_addr >= 0 || hold)) begin
        // last data bit of a register: held, or reported to the model
        #(HoldPs);
        sda_low_o = !value[i];
        if (hold) begin
          longint parked_at;
          parked_at = $time;
          parked = 1;
          wait (release_at != 0);
          check(release_at >= parked_at + LowPs - HoldPs, $sformatf(
                "held SCL low for %0d ps before the last data bit", release_at - parked_at + HoldPs
                ));
          if (release_at > $time) #(release_at - $time);
          release_at = 0;
          parked = 0;
        end else begin
          #(LowPs - HoldPs);
        end
        scl_o = 1'b1;
        last_rise_ps = $time;
        if (model_addr >= 0) begin
          longint sampled_w;
          int phase;
          scl_sample_crossing(sampled_w, phase);
          smp_i2c_sampled(sampled_w, phase);
          sm_reg_write(model_addr, model_value, sampled_w + 1, sampled_w + 1);
          write_sampled_w = sampled_w;
          ->write_sampled;
        end
        #(HighPs);
        scl_o = 1'b0;
      end else begin
        clock_bit(value[i], s);
      end
    end
    clock_bit(1'b1, s);
    ack = !s;
  endtask

  task automatic read_byte(input bit ack, output logic [7:0] value);
    bit s;
    for (int i = 7; i >= 0; i--) begin
      clock_bit(1'b1, s);
      value[i] = s;
    end
    clock_bit(!ack, s);
  endtask

  // Transactions run in one server process, so that the bus sequence exists once in the compiled
  // testbench instead of once per call site.
  typedef enum int {
    ReqWrite,
    ReqRead,
    ReqReadAt
  } request_e;

  request_e        req_kind;
  logic     [ 7:0] req_addr;
  logic     [31:0] req_data;
  bit              req_to_model;
  bit              req_hold;
  int              req_count;
  longint          req_t_fall;
  bit              req_pending = 0;
  logic     [31:0] rsp_data        [];
  bit              rsp_ok;
  longint          rsp_w_capture;

  task automatic acquire();
    while (busy) #(LowPs);
    busy = 1;
  endtask

  task automatic transact();
    req_pending = 1;
    wait (!req_pending);
  endtask

  task automatic do_write();
    bit a0, a1, a2;
    bit ad[4];
    start_condition();
    write_byte({device_i, 1'b0}, a0);
    write_byte(req_addr, a1);
    for (int b = 0; b < 4; b++)
      write_byte(req_data[8*b+:8], ad[b], (b == 3 && req_to_model) ? int'(req_addr) : -1, req_data,
                 b == 3 && req_hold);
    stop_condition();
    a2 = ad[0] && ad[1] && ad[2] && ad[3];
    rsp_ok = a0 && a1 && a2;
  endtask

  task automatic do_read();
    bit a0, a1, a2;
    logic [7:0] v;
    rsp_data = new[req_count];
    start_condition();
    write_byte({device_i, 1'b0}, a0);
    write_byte(req_addr, a1);
    repeated_start();
    write_byte({device_i, 1'b1}, a2);
    rsp_w_capture = w_now;
    rsp_ok = a0 && a1 && a2;
    if (rsp_ok) begin
      for (int r = 0; r < req_count; r++)
      for (int b = 0; b < 4; b++) begin
        read_byte(!(r == req_count - 1 && b == 3), v);
        rsp_data[r][8*b+:8] = v;
      end
    end
    stop_condition();
  endtask

  task automatic do_read_at();
    bit a0, a1, a2;
    logic [7:0] v;
    rsp_data = new[1];
    sda_low_o = 1'b0;
    scl_o = 1'b1;
    if (req_t_fall > $time) #(req_t_fall - $time);
    sda_low_o = 1'b1;
    #(HighPs);
    scl_o = 1'b0;
    write_byte({device_i, 1'b0}, a0);
    write_byte(req_addr, a1);
    repeated_start();
    write_byte({device_i, 1'b1}, a2);
    rsp_ok = a0 && a1 && a2;
    rsp_data[0] = '0;
    if (rsp_ok)
      for (int b = 0; b < 4; b++) begin
        read_byte(b != 3, v);
        rsp_data[0][8*b+:8] = v;
      end
    stop_condition();
  endtask

  initial begin
    forever begin
      wait (req_pending);
      case (req_kind)
        ReqWrite: do_write();
        ReqRead:  do_read();
        default:  do_read_at();
      endcase
      req_pending = 0;
    end
  end

  // with hold set, SCL stays low before the last data bit until release_at is given a time
  task automatic reg_write(input logic [7:0] addr, input logic [31:0] data, output bit ok,
                           input bit to_model = 1'b1, input bit hold = 1'b0);
    acquire();
    req_kind = ReqWrite;
    req_addr = addr;
    req_data = data;
    req_to_model = to_model;
    req_hold = hold;
    transact();
    ok   = rsp_ok;
    busy = 0;
  endtask

  // a read of count registers from addr on; values land in data[0..count-1]
  task automatic reg_read(input logic [7:0] addr, input int count, output logic [31:0] data[],
                          output bit ok, output longint w_capture);
    acquire();
    req_kind  = ReqRead;
    req_addr  = addr;
    req_count = count;
    transact();
    data = rsp_data;
    ok = rsp_ok;
    w_capture = rsp_w_capture;
    busy = 0;
  endtask

  task automatic read1(input logic [7:0] addr, output logic [31:0] value, output bit ok);
    logic [31:0] d[];
    longint w;
    reg_read(addr, 1, d, ok, w);
    value = ok ? d[0] : 32'hDEAD_BEEF;
  endtask

  // a start whose SDA fall lands at a chosen time, then a read of one register
  task automatic read1_start_at(input longint t_fall_ps, input logic [7:0] addr,
                                output logic [31:0] value, output bit ok);
    acquire();
    req_kind   = ReqReadAt;
    req_addr   = addr;
    req_t_fall = t_fall_ps;
    transact();
    value = rsp_data[0];
    ok = rsp_ok;
    busy = 0;
  endtask

endmodule
