module sey_i2c_target_chk #(
    parameter int HoldCycles = 17
) (
    input logic clk_i,
    input logic rst_ni,
    input logic scl_level_i,
    input logic scl_fall_i,
    input logic sda_oe_i,
    input logic write_i,
    input logic read_i,
    input logic scl_rise_i
);

  // released in reset
  assert property (@(posedge clk_i) !rst_ni |=> !sda_oe_i)
  else $error("SDA driven after reset");

  // SDA moves only while SCL is low, never within the hold time
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(sda_oe_i) |-> !scl_level_i)
  else $error("SDA changed while SCL high");

  assert property (@(posedge clk_i) disable iff (!rst_ni) scl_fall_i |=> $stable(
      sda_oe_i
  ) [* (HoldCycles - 1)])
  else $error("SDA changed inside the hold time");

  // register strobes
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> scl_rise_i && !read_i)
  else $error("write strobe outside a sampling edge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> scl_rise_i)
  else $error("read snapshot outside a sampling edge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |=> !write_i)
  else $error("write strobe longer than one cycle");

endmodule
