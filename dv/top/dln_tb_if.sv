// Pins of dln_top as seen by the testbench classes
`timescale 1ns / 1ps
interface dln_tb_if (
    input logic clk
);
  logic        rst_n = 1'b1;  // the first reset asserts it with an edge
  logic        in_valid;
  logic [11:0] in_i;
  logic [11:0] in_q;
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [13:0] tuser;
  logic        tlast;
  logic [15:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  longint      cycle = 0;

  int          edges_since_release = 0;  // rising edges of clk since rst_n rose

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) edges_since_release <= (rst_n !== 1'b1) ? 0 : edges_since_release + 1;
endinterface
