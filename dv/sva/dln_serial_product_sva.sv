// Checker for the serial product's start and done handshake.
module dln_serial_product_sva #(
    parameter int MULTIPLIER_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clr,
    input logic start,
    input logic busy,
    input logic done
);

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start && !clr |=> busy)
  else $error("start did not begin a product");

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (start && !clr) ##1 (!start && !clr) [* MULTIPLIER_W] |=> done)
  else $error("product not done one cycle per multiplier bit after its start");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy ##1 !done)
  else $error("done held, or done while busy");

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(busy))
  else $error("done without a product running");

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clr |=> !busy && !done)
  else $error("clear left a product running");

  c_done :
  cover property (@(posedge clk) done);

endmodule

bind dln_serial_product dln_serial_product_sva #(.MULTIPLIER_W(MULTIPLIER_W)) u_serial_product_sva (.*);
