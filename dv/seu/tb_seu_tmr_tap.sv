module tb_seu_tmr_tap #(
    parameter int Width = 1
) (
    input logic                  clk_i,
    input logic [2:0][Width-1:0] copy_q
);

  int instance_id;

  initial instance_id = tb_seu_pkg::register($sformatf("%m"), Width);

  // The upset is deposited just after a rising edge and lasts until the next one loads the vote.
  // A nonblocking write is used because Verilator does not support force and release on a variable
  // that the primitive assigns per copy with nonblocking writes.
  always @(tb_seu_pkg::request) begin
    if (tb_seu_pkg::target == instance_id) begin
      if (tb_seu_pkg::index < 0 || tb_seu_pkg::index >= Width) begin
        $fatal(1, "%m: bit %0d of a %0d-bit register", tb_seu_pkg::index, Width);
      end
      @(posedge clk_i);
      tb_seu_pkg::edge_ps = longint'($time);
      #1;
      for (int copy = 0; copy < 3; copy++) begin
        if (tb_seu_pkg::copy_mask[copy]) begin
          sey_tmr_reg.copy_q[copy][tb_seu_pkg::index] <= ~copy_q[copy][tb_seu_pkg::index];
        end
      end
      @(negedge clk_i);
      tb_seu_pkg::served++;
    end
  end

endmodule
