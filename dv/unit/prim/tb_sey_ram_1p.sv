module tb_sey_ram_1p;

  localparam int Cases = 8;

  logic clk = 1'b0;
  int passed[Cases];
  int failed[Cases];
  logic done[Cases];
  int total_passed;
  int total_failed;

  always #5 clk = ~clk;

  tb_ram_case #(
      .Depth(64),
      .Width(41)
  ) u_case_64x41 (
      .clk_i   (clk),
      .passed_o(passed[0]),
      .failed_o(failed[0]),
      .done_o  (done[0])
  );

  tb_ram_case #(
      .Depth(64),
      .Width(128)
  ) u_case_64x128 (
      .clk_i   (clk),
      .passed_o(passed[1]),
      .failed_o(failed[1]),
      .done_o  (done[1])
  );

  tb_ram_case #(
      .Depth(256),
      .Width(41)
  ) u_case_256x41 (
      .clk_i   (clk),
      .passed_o(passed[2]),
      .failed_o(failed[2]),
      .done_o  (done[2])
  );

  tb_ram_case #(
      .Depth(256),
      .Width(624)
  ) u_case_256x624 (
      .clk_i   (clk),
      .passed_o(passed[3]),
      .failed_o(failed[3]),
      .done_o  (done[3])
  );

  tb_ram_case #(
      .Depth(256),
      .Width(18)
  ) u_case_256x18 (
      .clk_i   (clk),
      .passed_o(passed[6]),
      .failed_o(failed[6]),
      .done_o  (done[6])
  );

  tb_ram_case #(
      .Depth(256),
      .Width(32)
  ) u_case_256x32 (
      .clk_i   (clk),
      .passed_o(passed[7]),
      .failed_o(failed[7]),
      .done_o  (done[7])
  );

  tb_ram_case #(
      .Depth(512),
      .Width(656)
  ) u_case_512x656 (
      .clk_i   (clk),
      .passed_o(passed[4]),
      .failed_o(failed[4]),
      .done_o  (done[4])
  );

  tb_ram_case #(
      .Depth(1024),
      .Width(656)
  ) u_case_1024x656 (
      .clk_i   (clk),
      .passed_o(passed[5]),
      .failed_o(failed[5]),
      .done_o  (done[5])
  );

  // the cases clear their done flags at time zero, so look only after that
  initial begin
    #1;
    for (int index = 0; index < Cases; index++) begin
      wait (done[index] === 1'b1);
    end
    total_passed = 0;
    total_failed = 0;
    for (int index = 0; index < Cases; index++) begin
      total_passed += passed[index];
      total_failed += failed[index];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
