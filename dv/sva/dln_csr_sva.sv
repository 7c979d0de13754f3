// Bound checker of dln_csr: APB response, table handshake, interrupt and banks
module dln_csr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] prdata,
    input logic        irq,
    input logic        sw_rst,
    input logic        sync_adopt,
    input logic        sync_adopt_bank,
    input logic [ 1:0] csr_bank_busy,
    input logic [ 3:0] csr_use0,
    input logic [ 3:0] csr_use1,
    input logic        tbl_pmap_req,
    input logic        tbl_pmap_we,
    input logic [15:0] tbl_pmap_addr,
    input logic [31:0] tbl_pmap_wdata,
    input logic        tbl_pmap_ack,
    input logic        tbl_sig_req,
    input logic        tbl_sig_we,
    input logic [15:0] tbl_sig_addr,
    input logic [31:0] tbl_sig_wdata,
    input logic        tbl_sig_ack,
    input logic [ 9:0] csr_irq_status_q,
    input logic [ 9:0] csr_irq_enable_q,
    input logic        csr_enable_q,
    input logic        csr_soft_reset_q,
    input logic        csr_ctrl_wait_q
);

  // The first rising edge of a run is left out of the reset check, because a simulation that
  // starts from random state applies the reset on that edge.
  logic first_edge_q = 1'b0;
  always_ff @(posedge clk) first_edge_q <= 1'b1;

  // The table requests take rst_n at a clock edge, so that no table RAM input moves before it,
  // and are checked from the second edge in reset.
  logic reset_edge_q = 1'b0;
  always_ff @(posedge clk) reset_edge_q <= !rst_n;

  // RESET
  csr_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && first_edge_q |-> !pready && !pslverr && !irq)
  else $error("csr: response or irq during reset");

  csr_table_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_q |-> !tbl_pmap_req && !tbl_sig_req)
  else $error("csr: table request after the first edge in reset");

  // APB RESPONSE
  csr_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("csr: pslverr without pready");

  csr_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("csr: pready outside an access phase");

  csr_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("csr: pready held for two cycles");

  // TABLE HANDSHAKE
  csr_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_pmap_req && tbl_sig_req))
  else $error("csr: both table requests at once");

  csr_pmap_held :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_pmap_req && !tbl_pmap_ack |=>
      tbl_pmap_req && $stable(
      tbl_pmap_we
  ) && $stable(
      tbl_pmap_addr
  ) && $stable(
      tbl_pmap_wdata
  ))
  else $error("csr: pmap table request changed before its ack");

  csr_sig_held :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_sig_req && !tbl_sig_ack |=>
      tbl_sig_req && $stable(
      tbl_sig_we
  ) && $stable(
      tbl_sig_addr
  ) && $stable(
      tbl_sig_wdata
  ))
  else $error("csr: sig table request changed before its ack");

  csr_pmap_released :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_pmap_req && tbl_pmap_ack |=> !tbl_pmap_req)
  else $error("csr: pmap table request held after its ack");

  csr_sig_released :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_sig_req && tbl_sig_ack |=> !tbl_sig_req)
  else $error("csr: sig table request held after its ack");

  csr_ack_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_pmap_req && tbl_pmap_ack) || (tbl_sig_req && tbl_sig_ack) |=> pready)
  else $error("csr: table ack not answered with pready");

  // INTERRUPT AND SOFTWARE RESET
  csr_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(csr_irq_status_q & csr_irq_enable_q))
  else $error("csr: irq differs from status and enable");

  csr_sw_rst_source :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rst == (!csr_enable_q || csr_soft_reset_q))
  else $error("csr: sw_rst differs from its sources");

  csr_soft_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_soft_reset_q |=> !csr_soft_reset_q)
  else $error("csr: software reset longer than one cycle");

  // CTRL WRITE
  csr_ctrl_wait :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ctrl_wait_q |-> psel && penable && !pready)
  else $error("csr: CTRL write wait cycle outside its access phase");

  csr_ctrl_complete :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ctrl_wait_q |=> pready && !pslverr)
  else $error("csr: CTRL write not complete after one wait state");

  csr_soft_reset_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) csr_soft_reset_q |-> csr_ctrl_wait_q)
  else $error("csr: software reset outside a CTRL write's wait cycle");

  csr_enable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) csr_enable_q != $past(csr_enable_q) |-> csr_ctrl_wait_q)
  else $error("csr: ENABLE changed outside a CTRL write's wait cycle");

  cover_ctrl_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) csr_soft_reset_q && csr_enable_q);

  cover_ctrl_disable :
  cover property (@(posedge clk) disable iff (!rst_n) csr_ctrl_wait_q && !csr_enable_q && $past(csr_enable_q));

  // SHADOW BANKS
  csr_adopt_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_adopt && !sw_rst |-> !csr_bank_busy[sync_adopt_bank])
  else $error("csr: adoption into a bank in use");

  // a count that wraps has seen an end without its tag
  csr_use_no_wrap0 :
  assert property (@(posedge clk) disable iff (!rst_n) csr_use0 <= 4'd8)
  else $error("csr: symbols in use of bank 0 out of range");

  csr_use_no_wrap1 :
  assert property (@(posedge clk) disable iff (!rst_n) csr_use1 <= 4'd8)
  else $error("csr: symbols in use of bank 1 out of range");

  cover_table_wait :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_pmap_req && !tbl_pmap_ack);

  cover_adopt_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) sync_adopt && sync_adopt_bank);

  cover_both_banks_busy :
  cover property (@(posedge clk) disable iff (!rst_n) csr_bank_busy == 2'b11);

  wire unused_ok = &{1'b0, prdata, 1'b0};

endmodule

bind dln_csr dln_csr_sva u_csr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .prdata          (prdata),
    .irq             (irq),
    .sw_rst          (sw_rst),
    .sync_adopt      (sync_adopt),
    .sync_adopt_bank (sync_adopt_bank),
    .csr_bank_busy   (csr_bank_busy),
    .csr_use0        (csr_use_q[0]),
    .csr_use1        (csr_use_q[1]),
    .tbl_pmap_req    (tbl_pmap_req),
    .tbl_pmap_we     (tbl_pmap_we),
    .tbl_pmap_addr   (tbl_pmap_addr),
    .tbl_pmap_wdata  (tbl_pmap_wdata),
    .tbl_pmap_ack    (tbl_pmap_ack),
    .tbl_sig_req     (tbl_sig_req),
    .tbl_sig_we      (tbl_sig_we),
    .tbl_sig_addr    (tbl_sig_addr),
    .tbl_sig_wdata   (tbl_sig_wdata),
    .tbl_sig_ack     (tbl_sig_ack),
    .csr_irq_status_q(csr_irq_status_q),
    .csr_irq_enable_q(csr_irq_enable_q),
    .csr_enable_q    (csr_enable_q),
    .csr_soft_reset_q(csr_soft_reset_q),
    .csr_ctrl_wait_q (csr_ctrl_wait_q)
);
