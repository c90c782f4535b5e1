package tb_i2c_master_pkg;

  localparam int RateStandard = 0;
  localparam int RateFast = 1;
  localparam int RateFastPlus = 2;
  localparam int MaxWords = 16;
  localparam realtime SpikeWidth = 45.0;
  localparam realtime SpikeSettle = 150.0;

  typedef logic [31:0] word_t;
  typedef word_t words_t[MaxWords];

  // bus-level controller: drives SCL and SDA low or releases them, samples SDA
  // as a controller with its own spike filter would
  class tb_i2c_master;
    virtual tb_i2c_bus_if bus;
    logic [6:0] device;
    realtime t_low;
    realtime t_high;
    realtime t_su_dat;
    realtime t_hd_sta;
    realtime t_su_sta;
    realtime t_su_sto;
    realtime t_buf;
    realtime t_vd;
    realtime last_data_rise;
    bit spikes_on;
    int setup_errors;

    function new(virtual tb_i2c_bus_if bus_handle);
      bus = bus_handle;
      device = '0;
      spikes_on = 1'b0;
      setup_errors = 0;
      last_data_rise = 0.0;
      set_rate(RateFastPlus);
    endfunction

    // standard, fast and fast-mode plus timing; the clock runs at its top rate
    function void set_rate(int rate);
      unique case (rate)
        RateStandard: begin
          t_low = 4700.0;
          t_high = 5300.0;
          t_su_dat = 250.0;
          t_hd_sta = 4000.0;
          t_su_sta = 4700.0;
          t_su_sto = 4000.0;
          t_buf = 4700.0;
          t_vd = 3450.0;
        end
        RateFast: begin
          t_low = 1300.0;
          t_high = 1200.0;
          t_su_dat = 100.0;
          t_hd_sta = 600.0;
          t_su_sta = 600.0;
          t_su_sto = 600.0;
          t_buf = 1300.0;
          t_vd = 900.0;
        end
        default: begin
          t_low = 500.0;
          t_high = 500.0;
          t_su_dat = 50.0;
          t_hd_sta = 260.0;
          t_su_sta = 260.0;
          t_su_sto = 260.0;
          t_buf = 500.0;
          t_vd = 450.0;
        end
      endcase
    endfunction

    // SDA changes anywhere from the SCL fall (zero hold) to the setup limit
    function realtime data_change_time();
      int choice;
      realtime latest;
      latest = t_low - t_su_dat;
      choice = $urandom_range(0, 3);
      if (choice == 0) return 0.0;
      if (choice == 1) return latest;
      return real'($urandom_range(0, int'(latest * 10.0))) / 10.0;
    endfunction

    task spike(bit on_scl);
      if (on_scl) bus.scl_glitch = 1'b1;
      else bus.sda_glitch = 1'b1;
      #(SpikeWidth);
      bus.scl_glitch = 1'b0;
      bus.sda_glitch = 1'b0;
    endtask

    // low phase: data change, then an SCL spike where both lines have settled
    task low_phase(logic release_sda, logic value);
      realtime change;
      realtime remaining;
      change = data_change_time();
      #(change);
      bus.sda_low = release_sda ? 1'b0 : !value;
      remaining   = t_low - change;
      if (spikes_on && remaining > SpikeSettle + SpikeWidth + 100.0) begin
        #(SpikeSettle);
        spike(1'b1);
        #(remaining - SpikeSettle - SpikeWidth);
      end else begin
        #(remaining);
      end
    endtask

    // high phase: an SDA spike and an SCL spike when enabled
    task high_phase();
      if (spikes_on) begin
        #(t_high / 4.0);
        spike(1'b0);
        #(t_high / 4.0);
        spike(1'b1);
        #(t_high / 2.0 - 2.0 * SpikeWidth);
      end else begin
        #(t_high);
      end
      bus.scl_low = 1'b1;
    endtask

    // every primitive but stop leaves SCL low
    task start();
      bus.sda_low = 1'b1;
      #(t_hd_sta);
      bus.scl_low = 1'b1;
    endtask

    task restart();
      realtime change;
      change = data_change_time();
      #(change);
      bus.sda_low = 1'b0;
      #(t_low - change);
      bus.scl_low = 1'b0;
      #(t_su_sta);
      bus.sda_low = 1'b1;
      #(t_hd_sta);
      bus.scl_low = 1'b1;
    endtask

    task stop();
      realtime change;
      change = data_change_time();
      #(change);
      bus.sda_low = 1'b1;
      #(t_low - change);
      bus.scl_low = 1'b0;
      #(t_su_sto);
      bus.sda_low = 1'b0;
      #(t_buf);
    endtask

    task write_bit(logic value);
      low_phase(1'b0, value);
      bus.scl_low = 1'b0;
      last_data_rise = $realtime;
      high_phase();
    endtask

    task read_bit(output logic value);
      low_phase(1'b1, 1'b1);
      bus.scl_low = 1'b0;
      value = bus.sda_clean;
      if ($realtime - bus.last_sda_change < t_su_dat) begin
        setup_errors++;
        $display("setup violation: SDA %0.1f ns before SCL rise", $realtime - bus.last_sda_change);
      end
      high_phase();
    endtask

    task write_byte(logic [7:0] value, output bit acked);
      logic ack_bit;
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        write_bit(value[bit_index]);
      end
      read_bit(ack_bit);
      acked = !ack_bit;
    endtask

    task read_byte(bit ack, output logic [7:0] value);
      logic sample;
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        read_bit(sample);
        value[bit_index] = sample;
      end
      write_bit(!ack);
    endtask

    function logic [7:0] device_byte(bit read);
      return {device, read};
    endfunction

    // S, device+W, register, data bytes least significant first, P
    task write_words(logic [7:0] addr, words_t words, int count, output bit ok);
      bit acked;
      ok = 1'b1;
      start();
      write_byte(device_byte(1'b0), acked);
      ok &= acked;
      if (acked) begin
        write_byte(addr, acked);
        ok &= acked;
        for (int word = 0; word < count && ok; word++) begin
          for (int byte_index = 0; byte_index < 4 && ok; byte_index++) begin
            write_byte(words[word][8*byte_index+:8], acked);
            ok &= acked;
          end
        end
      end
      stop();
    endtask

    // S, device+W, register, Sr, device+R, data bytes, P
    task read_words(logic [7:0] addr, int count, output words_t words, output bit ok);
      bit acked;
      logic [7:0] value;
      ok = 1'b1;
      words = '{default: '0};
      start();
      write_byte(device_byte(1'b0), acked);
      ok &= acked;
      if (ok) begin
        write_byte(addr, acked);
        ok &= acked;
      end
      if (ok) begin
        restart();
        write_byte(device_byte(1'b1), acked);
        ok &= acked;
      end
      if (ok) begin
        for (int word = 0; word < count; word++) begin
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            read_byte(!(word == count - 1 && byte_index == 3), value);
            words[word][8*byte_index+:8] = value;
          end
        end
      end
      stop();
    endtask
  endclass

endpackage
