// Control outputs of dln_top known from reset on, with every register started at X
`timescale 1ns / 1ps

module tb_reset_x;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 200;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        in_valid = 1'b0;
  logic [11:0] in_i = '0;
  logic [11:0] in_q = '0;
  logic        m_axis_tready = 1'b1;
  logic [15:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  wire         m_axis_tvalid;
  wire  [31:0] m_axis_tdata;
  wire  [13:0] m_axis_tuser;
  wire         m_axis_tlast;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  int          n_errors = 0;

  always #5 clk = ~clk;

  dln_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_i         (in_i),
      .in_q         (in_q),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  task automatic check_outputs(string when);
    if ($isunknown({m_axis_tvalid, m_axis_tlast, m_axis_tuser, irq, pready, pslverr})) begin
      n_errors++;
      $error("%s: tvalid %b tlast %b tuser %h irq %b pready %b pslverr %b", when, m_axis_tvalid, m_axis_tlast,
             m_axis_tuser, irq, pready, pslverr);
    end
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("cycle %0d after reset", cycle));
    end
    if (n_errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
