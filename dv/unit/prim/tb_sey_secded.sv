module tb_sey_secded;

  int   passed[3];
  int   failed[3];
  logic done  [3];

  tb_secded_case #(
      .DataW (34),
      .CheckW(7)
  ) u_case_34 (
      .passed_o(passed[0]),
      .failed_o(failed[0]),
      .done_o  (done[0])
  );

  tb_secded_case #(
      .DataW (32),
      .CheckW(7)
  ) u_case_32 (
      .passed_o(passed[1]),
      .failed_o(failed[1]),
      .done_o  (done[1])
  );

  tb_secded_case #(
      .DataW (56),
      .CheckW(8)
  ) u_case_56 (
      .passed_o(passed[2]),
      .failed_o(failed[2]),
      .done_o  (done[2])
  );

  // the cases clear their done flags at time zero, so look only after that
  initial begin
    #1;
    wait (done[0] === 1'b1 && done[1] === 1'b1 && done[2] === 1'b1);
    $display("%0d passed, %0d failed", passed[0] + passed[1] + passed[2],
             failed[0] + failed[1] + failed[2]);
    $finish;
  end

endmodule
