// Checker for the pilot mapper's handshakes, table port and readout sharing.
module dln_pmap_sva #(
    parameter int FFT_MAX_LOG2 = 15,
    parameter int TBL_BOUND = 14
) (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_rst,
    input logic        tbl_req,
    input logic        tbl_ack,
    input logic        fft_work_valid,
    input logic        fft_rd_en,
    input logic [14:0] fft_rd_addr,
    input logic        pmap_work_done,
    input logic        trk_search_active,
    input logic        trk_rd_en,
    input logic [14:0] trk_rd_addr,
    input logic        pm_valid,
    input logic        pm_ready,
    input logic [23:0] pm_cell,
    input logic [ 2:0] pm_type,
    input logic        pm_ref,
    input logic [ 1:0] pm_boost,
    input logic [14:0] pm_carrier,
    input logic        pm_first,
    input logic        pm_last,
    input logic        pm_abort,
    input logic [32:0] pm_desc,
    input logic        fft_drop,
    input logic        pmap_drop_sym,
    input logic [15:0] pmap_drop_cells,
    input logic        pmap_count_err,
    input logic        pmap_cfg_err,
    input logic [ 5:0] pmap_cfg_cause,
    input logic        out_push,
    input logic        out_room,
    input logic        turn_start,
    input logic        turn_ready,
    input logic        turn_cell,
    input logic        pmap_drop_end,
    input logic        pmap_drop_held,
    input logic        abort_own,
    input logic        abort_closed,
    input logic [47:0] sym_desc,
    input logic [15:0] push_data,
    input logic [14:0] sym_cells
);

  // TABLE WAIT
  logic [4:0] tbl_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_wait_q <= '0;
    end else if (!tbl_req || tbl_ack) begin
      tbl_wait_q <= '0;
    end else if (tbl_wait_q != '1) begin
      tbl_wait_q <= tbl_wait_q + 1'b1;
    end
  end

  a_tbl_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wait_q < TBL_BOUND)
  else $error("table request waited past the bound");

  a_tbl_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> tbl_req)
  else $error("table answer without request");

  // CARRIER STREAM
  // Disable clauses take the software reset at its sampled value, so that both simulators leave out
  // the cycle it acts in. One of them reads a plain clause after the clock edge, where that cycle is checked.
  a_pm_hold :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
      pm_valid && !pm_ready |=> pm_valid &&
      $stable(
      {pm_cell, pm_type, pm_ref, pm_boost, pm_carrier, pm_first, pm_last, pm_abort, pm_desc}
  ))
  else $error("carrier beat changed before it was taken");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_room)
  else $error("output FIFO written while full");

  a_pm_abort_last :
  assert property (@(posedge clk) disable iff (!rst_n) pm_valid && pm_abort |-> pm_last)
  else $error("abort beat without last");

  // WORK BUFFER
  a_rd_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_rd_en && !trk_search_active |-> fft_work_valid)
  else $error("readout without a work buffer");

  a_rd_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_search_active |-> (fft_rd_en == trk_rd_en) && (!trk_rd_en || fft_rd_addr == trk_rd_addr))
  else $error("search readout not passed through");

  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pmap_work_done |-> fft_work_valid)
  else $error("release without a work buffer");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pmap_work_done |=> !pmap_work_done)
  else $error("release longer than one cycle");

  // READOUT TURN
  // A cell enters the turn only once its symbol's first phase is known, and a
  // new symbol's product starts with no cell of the last one left before the turn.
  a_turn_ready :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) turn_cell |-> turn_ready)
  else $error("cell turned before its symbol's phase was known");

  a_turn_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) turn_start |-> !turn_cell)
  else $error("turn restarted with a cell in its input");

  c_turn_wait :
  cover property (@(posedge clk) disable iff (!rst_n) turn_start ##1 !turn_ready [* 10]);

  // EVENTS
  a_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pmap_cfg_err |-> pmap_cfg_cause != '0)
  else $error("configuration error without cause");

  a_cause_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pmap_cfg_err |-> pmap_cfg_cause == '0)
  else $error("cause without configuration error");

  // DROP REPORTS
  a_drop_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) pmap_drop_sym |-> $past(fft_drop))
  else $error("drop reported without a buffer taken back");

  a_drop_single :
  assert property (@(posedge clk) disable iff (!rst_n) pmap_drop_sym |=> !pmap_drop_sym)
  else $error("drop reported in two consecutive cycles");

  c_drop_report :
  cover property (@(posedge clk) disable iff (!rst_n) pmap_drop_sym && pmap_drop_cells != '0);

  // BANK-USE ENDS
  // A refused symbol ends at its refusal and never also as a drop. A symbol
  // taken in mid-readout ends here unless fdi can see an extra cell of it,
  // which needs two past its count, since chest drops the newest data cell
  // at an abort.
  `include "dln_defs.vh"

  wire sym_read = !sym_desc[DLN_DESC_DISCARD] || sym_desc[DLN_DESC_WARM];

  a_refusal_single :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) pmap_cfg_err |-> !pmap_drop_end)
  else $error("refused symbol also ended as a drop");

  a_abort_ends :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
      abort_own && !abort_closed && sym_read && (push_data <= {1'b0, sym_cells} + 16'd1) |=>
      pmap_drop_end && !pmap_drop_held)
  else $error("symbol taken in mid-readout, which fdi cannot end, not ended here");

  c_abort_beat :
  cover property (@(posedge clk) pm_valid && pm_ready && pm_abort);

  c_count_err :
  cover property (@(posedge clk) pmap_count_err);

endmodule

bind dln_pmap dln_pmap_sva #(
    .FFT_MAX_LOG2(FFT_MAX_LOG2)
) u_pmap_sva (
    .*,
    .out_push(u_sym.u_read.pipe_push || u_sym.abort_push),
    .out_room(u_sym.out_in_ready),
    .turn_start(u_sym.u_read.turn_start),
    .turn_ready(u_sym.u_read.turn_ready),
    .turn_cell(u_sym.u_read.pipe_valid_q[u_sym.PIPE_LEN-1]),
    .abort_own(u_sym.drop_own),
    .abort_closed(u_sym.drop_closed),
    .sym_desc(u_sym.sym_desc_q),
    .push_data(u_sym.push_data_q),
    .sym_cells(u_sym.sym_cells_q)
);
