module tb_trig_monitor
  import tb_top_pkg::*;
(
    input logic         clk_i,
    input logic         rst_pin_ni,
    input logic [147:0] frame_i,
    input logic         strobe_i,
    input logic         throttle_i
);

  int reset_cycles = 0;
  longint frames = 0;
  longint last_row_seen[16];
  longint run_start[16];

  initial
    for (int n = 0; n < 16; n++) begin
      last_row_seen[n] = -10;
      run_start[n] = -10;
    end

  // first row of the current run of rows in which the link is shown, if it began after row
  function automatic longint first_row_after(input int link, input longint row);
    return run_start[link] > row ? run_start[link] : -1;
  endfunction

  always @(negedge clk_i) begin
    reset_cycles = rst_pin_ni ? 0 : reset_cycles + 1;
    if (reset_cycles > 3) begin
      check(!strobe_i, "trig_strobe_o low while the core reset is held");
      check(!frame_i[36] && !frame_i[73] && !frame_i[110] && !frame_i[147],
            "trigger slot valid bits low while the core reset is held");
      check(!throttle_i, "throttle_o low while the core reset is held");
    end
    if (rst_pin_ni && strobe_i) begin
      frames++;
      for (int i = 0; i < 4; i++)
      if (frame_i[37*i+36]) begin
        int link;
        link = int'(frame_i[37*i+32+:4]);
        if (w_now - 1 - last_row_seen[link] > 1) run_start[link] = w_now - 1;
        last_row_seen[link] = w_now - 1;
      end
      void'(smd_frame(
          $time - 6250,
          frame_i[31:0],
          frame_i[63:32],
          frame_i[95:64],
          frame_i[127:96],
          {
            12'd0, frame_i[147:128]
          }
      ));
    end
  end

endmodule
