module tb_sey_tmr_reg;

  localparam int Width = 8;
  localparam logic [Width-1:0] ResetValue = 8'hA5;
  localparam int Trials = 2000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             en;
  logic [Width-1:0] d;
  logic [Width-1:0] q;
  logic             mismatch;
  logic             bit_en;
  logic             bit_d;
  logic             bit_q;
  logic             bit_mismatch;

  int               passed = 0;
  int               failed = 0;
  int               errors;

  always #5 clk = ~clk;

  sey_tmr_reg #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .en_i      (en),
      .d_i       (d),
      .q_o       (q),
      .mismatch_o(mismatch)
  );

  sey_tmr_reg u_dut_bit (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .en_i      (bit_en),
      .d_i       (bit_d),
      .q_o       (bit_q),
      .mismatch_o(bit_mismatch)
  );

  task automatic note(string what);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches", what, errors);
    end
  endtask

  task automatic expect_state(string where, logic [Width-1:0] value, logic flag);
    if (q !== value || mismatch !== flag) begin
      errors++;
      if (errors <= 5) begin
        $display("  %s: q %h mismatch %b, expected %h %b", where, q, mismatch, value, flag);
      end
    end
  endtask

  function automatic logic all_copies_equal(logic [Width-1:0] value);
    return u_dut.copy_q[0] === value && u_dut.copy_q[1] === value && u_dut.copy_q[2] === value;
  endfunction

  // force one copy between two rising edges, as a single-event upset would
  task automatic upset(int copy, logic [Width-1:0] value);
    case (copy)
      0: force u_dut.copy_q[0] = value;
      1: force u_dut.copy_q[1] = value;
      default: force u_dut.copy_q[2] = value;
    endcase
    #1;
    case (copy)
      0: release u_dut.copy_q[0];
      1: release u_dut.copy_q[1];
      default: release u_dut.copy_q[2];
    endcase
  endtask

  initial begin
    logic [Width-1:0] value;
    logic [Width-1:0] held;

    rst_n  = 1'b0;
    en     = 1'b0;
    d      = '0;
    bit_en = 1'b0;
    bit_d  = 1'b0;
    repeat (3) @(posedge clk);
    #1;

    // reset
    errors = 0;
    expect_state("reset", ResetValue, 1'b0);
    if (!all_copies_equal(ResetValue)) errors++;
    if (bit_q !== 1'b0 || bit_mismatch !== 1'b0) errors++;
    note("reset loads ResetValue into all copies");

    rst_n  = 1'b1;

    // load and hold
    errors = 0;
    for (int trial = 0; trial < Trials; trial++) begin
      en = 1'($urandom_range(1));
      d = Width'($urandom());
      bit_en = 1'($urandom_range(1));
      bit_d = 1'($urandom_range(1));
      held = q;
      @(posedge clk);
      #1;
      expect_state("load", en ? d : held, 1'b0);
    end
    note("load with en_i and hold without it");

    // vote over every combination of copies
    errors = 0;
    en = 1'b0;
    for (int trial = 0; trial < Trials; trial++) begin
      logic [Width-1:0] copy_value[3];
      logic [Width-1:0] majority;
      logic             differ;
      @(negedge clk);
      for (int copy = 0; copy < 3; copy++) copy_value[copy] = Width'($urandom());
      if (trial % 4 == 0) copy_value[1] = copy_value[0];
      if (trial % 8 == 0) copy_value[2] = copy_value[0];
      for (int index = 0; index < Width; index++) begin
        int ones;
        ones = int'(copy_value[0][index]) + int'(copy_value[1][index]) + int'(copy_value[2][index]);
        majority[index] = ones >= 2;
      end
      differ = copy_value[0] != copy_value[1] || copy_value[1] != copy_value[2];
      force u_dut.copy_q[0] = copy_value[0];
      force u_dut.copy_q[1] = copy_value[1];
      force u_dut.copy_q[2] = copy_value[2];
      #1;
      expect_state("vote", majority, differ);
      release u_dut.copy_q[0];
      release u_dut.copy_q[1];
      release u_dut.copy_q[2];
      @(posedge clk);
      #1;
      if (!all_copies_equal(majority) || mismatch !== 1'b0) begin
        errors++;
        if (errors <= 5) $display("  vote: copies not rewritten with %h", majority);
      end
    end
    note("bitwise majority, mismatch flag and rewrite of the vote");

    // single upset corrected in the background
    errors = 0;
    for (int trial = 0; trial < Trials; trial++) begin
      int copy;
      @(negedge clk);
      en = 1'b0;
      held = q;
      copy = int'($urandom_range(2));
      value = held ^ Width'($urandom_range(255, 1));
      upset(copy, value);
      expect_state("upset", held, 1'b1);
      @(posedge clk);
      #1;
      expect_state("corrected", held, 1'b0);
      if (!all_copies_equal(held)) begin
        errors++;
        if (errors <= 5) $display("  copy %0d not corrected", copy);
      end
    end
    note("single upset voted out and corrected after one edge");

    // upset in the cycle of a load
    errors = 0;
    for (int trial = 0; trial < Trials; trial++) begin
      @(negedge clk);
      held = q;
      upset(int'($urandom_range(2)), ~held);
      en = 1'b1;
      d = Width'($urandom());
      value = d;
      @(posedge clk);
      #1;
      en = 1'b0;
      expect_state("load over upset", value, 1'b0);
      if (!all_copies_equal(value)) errors++;
    end
    note("load in the cycle of an upset writes all copies");

    // reset clears an upset copy
    errors = 0;
    @(negedge clk);
    upset(1, 8'h00);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    expect_state("reset over upset", ResetValue, 1'b0);
    if (!all_copies_equal(ResetValue)) errors++;
    rst_n = 1'b1;
    note("reset over an upset copy");

    // single-bit register
    errors = 0;
    for (int trial = 0; trial < 200; trial++) begin
      int copy;
      @(negedge clk);
      bit_en = 1'b0;
      held[0] = bit_q;
      copy = int'($urandom_range(2));
      case (copy)
        0: force u_dut_bit.copy_q[0] = ~held[0];
        1: force u_dut_bit.copy_q[1] = ~held[0];
        default: force u_dut_bit.copy_q[2] = ~held[0];
      endcase
      #1;
      release u_dut_bit.copy_q[0];
      release u_dut_bit.copy_q[1];
      release u_dut_bit.copy_q[2];
      if (bit_q !== held[0] || bit_mismatch !== 1'b1) errors++;
      @(posedge clk);
      #1;
      if (bit_q !== held[0] || bit_mismatch !== 1'b0) errors++;
      @(negedge clk);
      bit_en = 1'b1;
      bit_d  = ~held[0];
      @(posedge clk);
      #1;
      bit_en = 1'b0;
      if (bit_q !== ~held[0]) errors++;
    end
    note("single-bit register upset and load");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
