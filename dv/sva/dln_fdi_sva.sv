// Handshake, framing and buffer invariants of dln_fdi
module dln_fdi_sva #(
    parameter integer ADDR_W = 15,
    parameter integer LEVEL_W = 11,
    parameter integer ELASTIC_DEPTH = 1024
) (
    input wire               clk,
    input wire               rst_n,
    input wire               sw_rst,
    input wire               ch_valid,
    input wire               ch_ready,
    input wire               m_axis_tvalid,
    input wire               m_axis_tready,
    input wire [       31:0] m_axis_tdata,
    input wire [       13:0] m_axis_tuser,
    input wire               m_axis_tlast,
    input wire               fdi_drop_sym,
    input wire               fdi_count_err,
    input wire               pmap_drop_sym,
    input wire               abandon_q,
    input wire               head_valid,
    input wire               head_pop,
    input wire               step_wr,
    input wire               own_drop,
    input wire               drop_wait_q,
    input wire [LEVEL_W-1:0] out_level,
    input wire [       14:0] pass_step_q,
    input wire [       14:0] old_cells_q,
    input wire               pass_rd_q,
    input wire               cell_en,
    input wire               step_rd,
    input wire               fdi_phase_q,
    input wire               fdi_end,
    input wire               head_last,
    input wire               head_abort,
    input wire               head_warm,
    input wire [       14:0] head_cells
);

  // OUTPUT STREAM TRACKING
  // A software reset cuts the symbol short after the beat it leaves offered.
  logic        out_in_symbol_q;
  logic        out_cut_q;
  logic [11:0] out_symidx_q;
  wire         out_beat = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_symbol_q <= 1'b0;
      out_cut_q       <= 1'b0;
      out_symidx_q    <= '0;
    end else begin
      if (out_beat) begin
        out_in_symbol_q <= !m_axis_tlast && !out_cut_q && !sw_rst;
        out_symidx_q    <= m_axis_tuser[11:0];
        out_cut_q       <= 1'b0;
      end else if (sw_rst) begin
        if (m_axis_tvalid) begin
          out_cut_q <= 1'b1;
        end else begin
          out_in_symbol_q <= 1'b0;
        end
      end
    end
  end

  // The first rising edge of a run is left out of the reset check, because a simulation that
  // starts from random state applies the reset on that edge.
  logic first_edge_q = 1'b0;
  always_ff @(posedge clk) first_edge_q <= 1'b1;

  // AXI4-STREAM
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_no_beat_in_reset :
  assert property (@(posedge clk) !rst_n && first_edge_q |-> !m_axis_tvalid);

  // FRAMING
  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_beat && !out_in_symbol_q |-> m_axis_tuser[12]);

  a_no_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_beat && out_in_symbol_q |-> !m_axis_tuser[12] &&
      (m_axis_tuser[11:0] == out_symidx_q));

  // INPUT
  a_no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rst |-> !ch_ready);

  // BUFFERS
  a_elastic_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_level <= ELASTIC_DEPTH);

  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pass_rd_q |-> pass_step_q <= old_cells_q);

  a_read_even_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) step_rd |-> !fdi_phase_q && cell_en);

  // EVENTS
  a_count_err_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fdi_count_err |-> fdi_drop_sym);

  // Disable clauses take the software reset at its sampled value, so that both simulators leave out
  // the cycle it acts in. One of them reads a plain clause after the clock edge, where that cycle is checked.
  // A report from pmap waits at most one slot, so none may arrive while one waits behind a drop found here.
  a_drop_wait_single :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) !(pmap_drop_sym && drop_wait_q && own_drop));

  a_drop_report_passed :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) pmap_drop_sym && !own_drop && !drop_wait_q |=>
                   fdi_drop_sym);

  // ABANDONED SYMBOLS
  // every beat is taken while symbols are abandoned, and none is written
  a_abandon_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) abandon_q && head_valid |-> head_pop);

  a_abandon_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) abandon_q |-> !step_wr);

  // BANK-USE ENDS
  // An end is reported with a beat of its symbol, once per symbol. pmap
  // leaves every symbol whose extra cell reaches fdi to fdi, so such a
  // symbol that is not warm has ended here by its last or abort beat.
  logic [15:0] end_cells_q;
  logic        end_done_q;
  wire         end_closing = head_pop && (head_last || head_abort);
  wire  [15:0] end_cells_now = end_cells_q + {15'd0, head_pop && !head_abort};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_cells_q <= '0;
      end_done_q  <= 1'b0;
    end else if (sw_rst || end_closing) begin
      end_cells_q <= '0;
      end_done_q  <= 1'b0;
    end else begin
      end_cells_q <= end_cells_now;
      end_done_q  <= end_done_q || fdi_end;
    end
  end

  a_end_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) fdi_end |-> head_pop)
  else $error("bank-use end without a beat of its symbol");

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) fdi_end |-> !end_done_q)
  else $error("symbol ended twice");

  a_extra_ends :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
      end_closing && !head_warm && (end_cells_now > {1'b0, head_cells}) |-> end_done_q || fdi_end)
  else $error("symbol with an extra cell not ended");

  c_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_q && head_valid);

  c_drop_report_waits :
  cover property (@(posedge clk) disable iff (!rst_n) pmap_drop_sym && own_drop);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) ch_valid && !ch_ready && !sw_rst);

  c_elastic_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_level == ELASTIC_DEPTH);

endmodule

bind dln_fdi dln_fdi_sva #(
    .ADDR_W       (ADDR_W),
    .LEVEL_W      (LEVEL_W),
    .ELASTIC_DEPTH(ELASTIC_MAX)
) u_fdi_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .sw_rst       (sw_rst),
    .ch_valid     (ch_valid),
    .ch_ready     (ch_ready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .fdi_drop_sym (fdi_drop_sym),
    .fdi_count_err(fdi_count_err),
    .pmap_drop_sym(pmap_drop_sym),
    .abandon_q    (abandon_q),
    .head_valid   (head_valid),
    .head_pop     (head_pop),
    .step_wr      (step_wr),
    .own_drop     (own_drop),
    .drop_wait_q  (drop_wait_q),
    .out_level    (out_level),
    .pass_step_q  (pass_step_q),
    .old_cells_q  (old_cells_q),
    .pass_rd_q    (pass_rd_q),
    .cell_en      (cell_en),
    .step_rd      (step_rd),
    .fdi_phase_q  (fdi_phase_q),
    .fdi_end      (fdi_end),
    .head_last    (head_last),
    .head_abort   (head_abort),
    .head_warm    (head_warm),
    .head_cells   (head_cells)
);
