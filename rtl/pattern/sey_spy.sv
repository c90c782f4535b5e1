module sey_spy
  import sey_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             xing_i,
    input  logic                             phase_i,
    input  logic                             l1a_i,
    input  logic                             arm_i,
    input  logic                             trigger_i,
    input  logic              [LinkIdxW-1:0] link_i,
    input  spy_source_e                      source_i,
    input  logic              [SpyAddrW-1:0] pretrigger_i,
           sey_aligned_if.dst                aligned,
           sey_spy_if.unit                   spy,
    output logic                             ecc_single_o,
    output logic                             ecc_double_o,
    output logic                             seu_o
);

  localparam int WaitW = 2;
  localparam int EventStages = 3;
  localparam logic [SpyAddrW-1:0] LastAddr = SpyAddrW'(SpyDepth - 1);

  typedef enum logic [1:0] {
    SpyIdle      = 2'd0,
    SpyArmed     = 2'd1,
    SpyTriggered = 2'd2,
    SpyDone      = 2'd3
  } spy_state_e;

  typedef struct packed {
    spy_state_e             fsm;
    logic [WaitW-1:0]       wait_rows;
    logic [LinkIdxW-1:0]    link;
    spy_source_e            source;
    logic [SpyAddrW-1:0]    pretrigger;
    logic [SpyAddrW-1:0]    pointer;
    logic [SpyAddrW-1:0]    filled;
    logic [SpyAddrW-1:0]    remaining;
    logic [SpyAddrW-1:0]    base;
    logic [BxW-1:0]         trigger_bx;
    logic [EventStages-1:0] command;
    logic [EventStages-1:0] accept;
  } control_t;

  typedef struct packed {
    logic           armed;
    logic           triggered;
    logic           done;
    logic [BxW-1:0] bx;
  } status_t;

  typedef struct packed {
    logic served;
    logic served_ready;
    logic ack;
    logic ack_ready;
  } read_t;

  control_t                     control;
  control_t                     control_d;
  status_t                      status;
  status_t                      status_d;
  read_t                        read_state;
  read_t                        read_d;
  logic          [         2:0] mismatch;

  aligned_word_t                word;
  logic                         capture;
  logic                         bc0_row;
  logic                         hit;
  logic                         take;
  logic                         serve;

  logic                         ram_req;
  logic                         ram_we;
  logic          [SpyAddrW-1:0] ram_addr;
  logic          [EccWordW-1:0] ram_wdata;
  logic          [EccWordW-1:0] ram_rdata;
  logic          [EccWordW-1:0] read_code_q;
  aligned_word_t                read_word;
  logic                         read_single;
  logic                         read_double;
  logic                         ecc_single_q;
  logic                         ecc_double_q;

  assign word = aligned.row[control.link];

  // a row holds aligned crossing 0 when a clean word of any link carries BC0
  always_comb begin
    bc0_row = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if ((aligned.row[link].status == StatusValid || aligned.row[link].status == StatusEmpty) &&
          stub_bc0(
              aligned.row[link].stub
          )) begin
        bc0_row = 1'b1;
      end
    end
  end

  always_comb begin
    case (control.source)
      SpyOnCommand:   hit = control.command[EventStages-1];
      SpyOnAccept:    hit = control.accept[EventStages-1];
      SpyOnBc0:       hit = bc0_row;
      SpyOnError:     hit = word.status == StatusErrored;
      SpyOnOutOfSync: hit = aligned.out_of_sync[control.link];
      default:        hit = 1'b0;
    endcase
  end

  assign capture = aligned.strobe && control.wait_rows == '0 &&
      (control.fsm == SpyArmed || control.fsm == SpyTriggered) && !arm_i;
  assign take = capture && control.fsm == SpyArmed && hit && control.filled >= control.pretrigger;

  // capture sequencer
  always_comb begin
    control_d = control;

    // commands and accepts reach the row two crossings after their own
    if (xing_i) begin
      control_d.command = {control.command[EventStages-2:0], trigger_i};
      control_d.accept  = {control.accept[EventStages-2:0], l1a_i};
    end else begin
      control_d.command[0] = control.command[0] | trigger_i;
      control_d.accept[0]  = control.accept[0] | l1a_i;
    end

    if (xing_i && control.wait_rows != '0) begin
      control_d.wait_rows = control.wait_rows - 1'b1;
    end

    if (capture) begin
      control_d.pointer = control.pointer + 1'b1;
      if (control.filled != LastAddr) begin
        control_d.filled = control.filled + 1'b1;
      end
      if (control.fsm == SpyTriggered) begin
        control_d.remaining = control.remaining - 1'b1;
        if (control.remaining == SpyAddrW'(1)) begin
          control_d.fsm = SpyDone;
        end
      end
    end

    if (take) begin
      control_d.fsm        = (control.pretrigger == LastAddr) ? SpyDone : SpyTriggered;
      control_d.remaining  = LastAddr - control.pretrigger;
      control_d.base       = control.pointer - control.pretrigger;
      control_d.trigger_bx = aligned.bx;
    end

    if (arm_i) begin
      control_d.fsm        = SpyArmed;
      control_d.wait_rows  = WaitW'(2);
      control_d.link       = link_i;
      control_d.source     = source_i;
      control_d.pretrigger = pretrigger_i;
      control_d.pointer    = '0;
      control_d.filled     = '0;
      control_d.remaining  = '0;
      control_d.base       = '0;
      control_d.trigger_bx = '0;
    end
  end

  sey_tmr_reg #(
      .Width($bits(control_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (control_d),
      .q_o       (control),
      .mismatch_o(mismatch[0])
  );

  // status changes only at crossing boundaries
  always_comb begin
    status_d.armed     = control_d.fsm == SpyArmed;
    status_d.triggered = control_d.fsm == SpyTriggered;
    status_d.done      = control_d.fsm == SpyDone;
    status_d.bx        = control_d.trigger_bx;
  end

  sey_tmr_reg #(
      .Width($bits(status_t))
  ) u_status (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (phase_i),
      .d_i       (status_d),
      .q_o       (status),
      .mismatch_o(mismatch[1])
  );

  // read requests, answered two cycles after they are served
  assign serve = spy.req && !read_state.served && !read_state.ack;

  always_comb begin
    read_d.served       = serve;
    read_d.served_ready = serve && status.done;
    read_d.ack          = read_state.served;
    read_d.ack_ready    = read_state.served_ready;
  end

  sey_tmr_reg #(
      .Width($bits(read_t))
  ) u_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (read_d),
      .q_o       (read_state),
      .mismatch_o(mismatch[2])
  );

  // spy memory: capture writes and reads never meet, because reads wait for done
  sey_secded_enc #(
      .DataW (AlignedW),
      .CheckW(EccCheckW)
  ) u_enc (
      .data_i(word),
      .code_o(ram_wdata)
  );

  assign ram_req  = capture || read_d.served_ready;
  assign ram_we   = capture;
  assign ram_addr = capture ? control.pointer : spy.addr + control.base;

  sey_ram_1p #(
      .Depth(SpyDepth),
      .Width(EccWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i('1),
      .rdata_o(ram_rdata)
  );

  // The word is registered as read and decoded in the acknowledge cycle. A decode in the
  // read cycle would not fit behind the macro clock-to-data time at the slow corner.
  always_ff @(posedge clk_i) begin
    if (read_state.served_ready) begin
      read_code_q <= ram_rdata;
    end
  end

  sey_secded_dec #(
      .DataW (AlignedW),
      .CheckW(EccCheckW)
  ) u_dec (
      .code_i  (read_code_q),
      .data_o  (read_word),
      .single_o(read_single),
      .double_o(read_double)
  );

  assign spy.ack = read_state.ack;
  assign spy.not_ready = !read_state.ack_ready;
  assign spy.rdata_error = read_state.ack_ready && read_double;

  always_comb begin
    spy.rdata = '0;
    if (read_state.ack_ready) begin
      spy.rdata = read_double ? read_code_q[AlignedW-1:0] : read_word;
    end
  end

  assign spy.armed = status.armed;
  assign spy.triggered = status.triggered;
  assign spy.done = status.done;
  assign spy.trigger_bx = status.bx;

  // memory error events
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ecc_single_q <= 1'b0;
      ecc_double_q <= 1'b0;
    end else begin
      ecc_single_q <= read_state.ack && read_state.ack_ready && read_single;
      ecc_double_q <= read_state.ack && read_state.ack_ready && read_double;
    end
  end

  assign ecc_single_o = ecc_single_q;
  assign ecc_double_o = ecc_double_q;
  assign seu_o = |mismatch;

endmodule
