// No-loss proof harness for the de-interleaver at a 64-cell symbol
module dln_fdi_formal (
    input logic clk,
    input logic tready,
    input logic indep_pick
);

  localparam int FFT_MAX_LOG2 = 13;
  localparam int CELLS = 64;
  `include "dln_defs.vh"
  `include "dln_regs.vh"

  // RESET
  logic [1:0] reset_count = 2'd0;
  wire rst_n = reset_count == 2'd3;
  always_ff @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  // the mode is picked during reset and kept
  logic indep;
  always_ff @(posedge clk) if (!rst_n) indep <= indep_pick;

  // CYCLES SINCE RESET
  logic [9:0] cycle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 10'd0;
    else if (cycle != 10'h3FF) cycle <= cycle + 10'd1;
  end

  // SINK READY
  // The stall task leaves tready free in every cycle, which the solver
  // follows to a smaller depth only. The pattern tasks fix it from the first
  // offered beat on: a burst of 64 cycles low, or high one cycle in four. The
  // random task takes it from a 16-bit LFSR, high in half the cycles and low
  // for up to 15 in a row.
  wire        tvalid;
  logic [9:0] since_first;  // cycles since the first beat was offered
  logic [15:0] sink_lfsr;
  wire        started = tvalid || since_first != 10'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_first <= 10'd0;
      sink_lfsr   <= 16'hACE1;
    end else begin
      if (started && since_first != 10'h3FF) since_first <= since_first + 10'd1;
      sink_lfsr <= {sink_lfsr[14:0], sink_lfsr[15] ^ sink_lfsr[13] ^ sink_lfsr[12] ^ sink_lfsr[10]};
    end
  end

  wire ready;
`ifdef DLN_FORMAL_BURST
  assign ready = !started || since_first >= 10'd64;
`elsif DLN_FORMAL_THROTTLE
  assign ready = !started || since_first[1:0] == 2'd3;
`elsif DLN_FORMAL_RANDOM
  assign ready = sink_lfsr[0];
`else
  assign ready = tready;
`endif

  // SETTINGS
  // Nr = 7 with maximal-length taps, identity even and reversed odd permutation
  logic [DLN_SYM_W-1:0] cfg;
  always_comb begin
    cfg = '0;
    cfg[32*DLN_S_CELLS+:32] = {1'b0, 15'd64, 1'b0, 15'd64};
    cfg[32*DLN_S_FDI+:32] = {27'd0, indep, 4'd7};
    cfg[32*DLN_S_FDI_TAPS+:32] = {2'd0, 14'h21, 2'd0, 14'h03};
    cfg[32*DLN_S_PERM_E0+:32] = 32'h0054_3210;
    cfg[32*DLN_S_PERM_O0+:32] = 32'h0001_2345;
  end

  // CARRIER SOURCE
  // two symbols of 64 cells, even then odd and frame end; each cell carries
  // its symbol and cell number
  logic                  src_symbol;
  logic [           6:0] src_cell;
  wire                   src_valid = rst_n && (src_cell != 7'd64 || !src_symbol);
  wire                   ch_ready;
  wire                   src_take = src_valid && ch_ready && (src_cell != 7'd64);
  logic [DLN_DESC_W-1:0] src_desc;

  always_comb begin
    src_desc = '0;
    src_desc[DLN_DESC_SYM_LSB] = src_symbol;
    src_desc[DLN_DESC_FIRST] = !src_symbol;
    src_desc[DLN_DESC_LAST] = src_symbol;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_symbol <= 1'b0;
      src_cell   <= 7'd0;
    end else if (src_take) begin
      if (src_cell == 7'd63) begin
        src_cell   <= src_symbol ? 7'd64 : 7'd0;
        src_symbol <= 1'b1;
      end else begin
        src_cell <= src_cell + 7'd1;
      end
    end
  end

  // DE-INTERLEAVER
  wire [31:0] tdata;
  wire [13:0] tuser;
  wire        tlast;
  wire        drop_sym;
  wire [15:0] drop_cells;
  wire        count_err;
  wire        cfg_err;

  dln_fdi #(
      .FFT_MAX_LOG2 (FFT_MAX_LOG2),
      .CELLS_SMALL  (CELLS),
      .ELASTIC_SMALL(4),
      .NR_LOW       (7)
  ) u_fdi (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (1'b0),
      .cfg_sym0       (cfg),
      .cfg_sym1       (cfg),
      .ch_valid       (src_valid && src_cell != 7'd64),
      .ch_ready       (ch_ready),
      .ch_i           ({5'd0, src_symbol, src_cell[5:0]}),
      .ch_q           (12'd0),
      .ch_csi         (8'd0),
      .ch_first       (src_cell == 7'd0),
      .ch_last        (src_cell == 7'd63),
      .ch_abort       (1'b0),
      .ch_empty       (1'b0),
      .ch_desc        (src_desc[DLN_DESC_STREAM_W-1:0]),
      .sync_stop      (1'b0),
      .pmap_late      (1'b0),
      .pmap_late_sym  (12'd0),
      .pmap_drop_sym  (1'b0),
      .pmap_drop_cells(16'd0),
      .sync_slot_cancel(7'd0),
      .m_axis_tvalid  (tvalid),
      .m_axis_tready  (ready),
      .m_axis_tdata   (tdata),
      .m_axis_tuser   (tuser),
      .m_axis_tlast   (tlast),
      .fdi_drop_sym   (drop_sym),
      .fdi_drop_cells (drop_cells),
      .fdi_count_err  (count_err),
      .fdi_cfg_err    (cfg_err),
      .fdi_end        (),
      .fdi_end_bank   (),
      .fdi_slot_free  ()
  );

  // REFERENCE ORDER
  // With Nr = 7 and 64 cells every odd candidate is skipped, so H0(q) is
  // R' at i = 2q under the identity permutation.
  function automatic logic [5:0] lfsr_step(input logic [5:0] r);
    return {^(r & 6'h03), r[5:1]};
  endfunction

  logic [6:0] out_beats;
  logic [5:0] ref_r;
  wire  [5:0] ref_h = (out_beats == 7'd0) ? 6'd0 : ref_r;

  // SINK CHECKS
  // the first symbol comes out as 64 beats, beat q holding cell H0(q), so
  // each cell once; nothing of the second symbol slips in
  wire beat = tvalid && ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beats <= 7'd0;
      ref_r     <= 6'd0;
    end else if (beat && tuser[0] == 1'b0) begin
      out_beats <= out_beats + 7'd1;
      ref_r     <= (out_beats == 7'd0) ? 6'd1 : lfsr_step(lfsr_step(ref_r));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!drop_sym && !count_err && !cfg_err);
      if (beat && tuser[0] == 1'b0) begin
        assert (out_beats < 7'd64);
        assert (tuser[12] == (out_beats == 7'd0));
        assert (tlast == (out_beats == 7'd63));
        assert (tdata[6:0] == {1'b0, ref_h});
      end
      if (beat && tuser[0] == 1'b1) assert (tdata[6] && out_beats == 7'd64);
`ifdef DLN_FORMAL_READY
      // with the sink always ready the first symbol is out within 272 cycles
      assume (tready);
      assert (cycle < 10'd272 || out_beats == 7'd64);
`endif
`ifdef DLN_FORMAL_SINK_END
      // the pattern tasks' depths cover the first symbol's end
      assert (cycle < `DLN_FORMAL_SINK_END || out_beats == 7'd64);
`endif
    end
  end

endmodule
