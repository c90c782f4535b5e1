module tb_seu_tmr_tap #(
    parameter int Width = 1
) (
    input logic                  clk_i,
    input logic [2:0][Width-1:0] copy_q
);

  class access extends tb_seu_pkg::tmr_handle;
    function new(string instance_path);
      super.new(instance_path, Width);
    endfunction

    virtual task upset(int copy_mask, int index);
      longint edge_ps;
      upset_copies(copy_mask, index, edge_ps);
      last_edge_ps = edge_ps;
      upsets++;
    endtask
  endclass

  access handle;

  initial begin
    handle = new($sformatf("%m"));
    tb_seu_pkg::register(handle);
  end

  // The upset is deposited just after a rising edge and lasts until the next one loads the vote.
  // A nonblocking write is used because Verilator does not support force and release on a variable
  // that the primitive assigns per copy with nonblocking writes.
  task automatic upset_copies(input int copy_mask, input int index, output longint edge_ps);
    if (index < 0 || index >= Width) $fatal(1, "%m: bit %0d of a %0d-bit register", index, Width);
    @(posedge clk_i);
    edge_ps = longint'($time);
    #1;
    for (int copy = 0; copy < 3; copy++)
      if (copy_mask[copy]) sey_tmr_reg.copy_q[copy][index] <= ~copy_q[copy][index];
    @(negedge clk_i);
  endtask

endmodule
