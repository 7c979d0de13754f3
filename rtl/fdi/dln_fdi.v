// Frequency de-interleaver with in-place cell buffer and output elastic buffer
module dln_fdi #(
    parameter integer FFT_MAX_LOG2 = 15,
    // reduced sizes for the formal proof, 0 keeps the build's limits
    parameter integer CELLS_SMALL = 0,
    parameter integer ELASTIC_SMALL = 0,
    parameter integer NR_LOW = 10
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sw_rst,
    input  wire [32*18-1:0] cfg_sym0,
    input  wire [32*18-1:0] cfg_sym1,
    input  wire             ch_valid,
    output wire             ch_ready,
    input  wire [     11:0] ch_i,
    input  wire [     11:0] ch_q,
    input  wire [      7:0] ch_csi,
    input  wire             ch_first,
    input  wire             ch_last,
    input  wire             ch_abort,
    input  wire             ch_empty,
    input  wire [     32:0] ch_desc,
    input  wire             sync_stop,
    input  wire             pmap_late,
    input  wire [     11:0] pmap_late_sym,
    input  wire             pmap_drop_sym,
    input  wire [     15:0] pmap_drop_cells,
    input  wire [      6:0] sync_slot_cancel,
    output wire             m_axis_tvalid,
    input  wire             m_axis_tready,
    output wire [     31:0] m_axis_tdata,
    output wire [     13:0] m_axis_tuser,
    output wire             m_axis_tlast,
    output reg              fdi_drop_sym,
    output reg  [     15:0] fdi_drop_cells,
    output reg              fdi_count_err,
    output reg              fdi_cfg_err,
    output wire             fdi_end,
    output wire             fdi_end_bank,
    output reg  [      6:0] fdi_slot_free
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer CELL_W = 32;  // {CSI, Q, I}
  localparam integer CELLS_MAX = (CELLS_SMALL != 0) ? CELLS_SMALL : DLN_CMAX;
  localparam integer ELASTIC_MAX = (ELASTIC_SMALL != 0) ? ELASTIC_SMALL : DLN_ELASTIC_DEPTH;
  localparam integer ADDR_W = $clog2(CELLS_MAX);
  localparam integer LEVEL_W = $clog2(ELASTIC_MAX) + 1;
  localparam integer BEAT_W = 4 + DLN_DESC_STREAM_W + CELL_W;
  localparam [3:0] NR_MIN = NR_LOW[3:0];  // the field tops out at 15
  localparam [14:0] CMAX_CELLS = CELLS_MAX[14:0];
  localparam [LEVEL_W-1:0] ELASTIC_FULL = ELASTIC_MAX[LEVEL_W-1:0];

  // states
  localparam [2:0] ST_IDLE = 3'd0;  // buffer empty
  localparam [2:0] ST_STORED = 3'd1;  // one complete symbol in the buffer
  localparam [2:0] ST_LATCH = 3'd2;  // take the next symbol's settings
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_PASS = 3'd4;
  localparam [2:0] ST_DISCARD = 3'd5;

  // address sources
  localparam [1:0] SRC_LINEAR = 2'd0;
  localparam [1:0] SRC_EVEN = 2'd1;
  localparam [1:0] SRC_ODD = 2'd2;

  // INPUT BEATS
  wire                         in_ready;
  wire                         head_valid;
  wire                         head_pop;
  wire [           BEAT_W-1:0] head_beat;
  // chest ends a symbol with no data cell with an abort beat marked empty
  wire                         head_empty = head_beat[BEAT_W-1];
  wire                         head_abort = head_beat[BEAT_W-2];
  wire                         head_last = head_beat[BEAT_W-3];
  wire [DLN_DESC_STREAM_W-1:0] head_desc = head_beat[CELL_W+:DLN_DESC_STREAM_W];
  wire [           CELL_W-1:0] head_cell = head_beat[CELL_W-1:0];
  wire                         head_warm = head_desc[DLN_DESC_DISCARD] && head_desc[DLN_DESC_WARM];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  1:0] in_fifo_count;  // the handshake alone is used
  /* verilator lint_on UNUSEDSIGNAL */

  // The input FIFO has room in reset, so its ready is gated by a flop that
  // reset clears, to keep ch_ready low until the first cycle after reset.
  reg                          in_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
    end else begin
      in_open_q <= 1'b1;
    end
  end

  assign ch_ready = in_ready && in_open_q && !sw_rst;

  dln_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2)
  ) u_in_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (sw_rst),
      .in_valid  (ch_valid && ch_ready),
      .in_ready  (in_ready),
      .in_data   ({ch_empty, ch_abort, ch_last, ch_first, ch_desc, ch_csi, ch_q, ch_i}),
      .out_valid (head_valid),
      .out_ready (head_pop),
      .out_data  (head_beat),
      .next_valid(),
      .next_data (),
      .count     (in_fifo_count)
  );

  // SETTINGS OF THE ARRIVING SYMBOL
  wire [DLN_SYM_W-1:0] head_cfg = head_desc[DLN_DESC_BANK] ? cfg_sym1 : cfg_sym0;
  wire [14:0] head_cells_data = head_cfg[32*DLN_S_CELLS+:15];
  wire [14:0] head_cells_p2 = head_cfg[32*DLN_S_CELLS+16+:15];
  wire [3:0] head_nr = head_cfg[32*DLN_S_FDI+:4];
  wire head_indep = head_cfg[32*DLN_S_FDI+4];
  wire [13:0] head_taps_even = head_cfg[32*DLN_S_FDI_TAPS+:14];
  wire [13:0] head_taps_odd = head_cfg[32*DLN_S_FDI_TAPS+16+:14];
  wire [55:0] head_perm_even = {head_cfg[32*DLN_S_PERM_E1+:24], head_cfg[32*DLN_S_PERM_E0+:32]};
  wire [55:0] head_perm_odd = {head_cfg[32*DLN_S_PERM_O1+:24], head_cfg[32*DLN_S_PERM_O0+:32]};
  wire head_parity = head_desc[DLN_DESC_SYM_LSB];
  wire head_p2 = head_desc[DLN_DESC_P2];
  wire [14:0] head_cells = head_p2 ? head_cells_p2 : head_cells_data;
  wire head_use_odd = head_indep && head_parity;
  reg head_perm_bad;
  integer entry_j;

  // PERMUTATION RANGE CHECK
  always @(*) begin
    head_perm_bad = 1'b0;
    for (entry_j = 0; entry_j < 14; entry_j = entry_j + 1) begin
      if ((entry_j < {28'd0, head_nr} - 1) &&
          ((head_perm_even[4*entry_j+:4] >= head_nr - 4'd1) ||
           (head_perm_odd[4*entry_j+:4] >= head_nr - 4'd1))) begin
        head_perm_bad = 1'b1;
      end
    end
  end

  wire head_cfg_bad = (head_nr < NR_MIN) || head_perm_bad || (head_cells > CMAX_CELLS);

  // DROP EVENTS
  // pmap reports symbols taken back by the buffer swap. One of them that meets
  // a drop found here waits one cycle, so that the counter sees both.
  reg drop_wait_q;
  reg [15:0] drop_wait_cells_q;

  // ABANDONED SYMBOLS
  // After a late readout every beat up to the end of the late symbol is
  // taken and discarded at full rate, so that the readout meets its swap.
  reg abandon_q;
  reg [DLN_SYMIDX_W-1:0] abandon_sym_q;
  wire head_taken;  // the head beat's symbol is taken back
  reg [14:0] head_count_q;  // cells of the head beat's symbol taken so far
  reg head_closed_q;  // the head beat's symbol has ended here

  // CONTROL STATE
  reg [2:0] fdi_state_q;
  reg fdi_phase_q;
  reg fdi_flush_stop_q;
  reg discard_refused_q;  // the symbol discarded was refused for its settings
  reg [14:0] discard_count_q;  // its cells taken so far

  // next symbol
  reg [14:0] new_cells_q;
  reg new_parity_q;
  reg new_bank_q;
  reg new_indep_q;
  reg new_first_q;
  reg new_last_q;
  reg new_p2_q;
  reg [DLN_SYMIDX_W-1:0] new_symidx_q;
  reg [3:0] new_nr_q;
  reg [13:0] new_taps_q;
  reg [55:0] new_perm_q;
  reg new_bad_q;

  // stored symbol
  reg old_stored_q;
  reg [14:0] old_cells_q;
  reg old_parity_q;
  reg old_bank_q;
  reg old_indep_q;
  reg old_last_q;
  reg old_p2_q;
  reg [DLN_SYMIDX_W-1:0] old_symidx_q;
  reg [3:0] old_nr_q;
  reg [13:0] old_taps_q;
  reg [55:0] old_perm_q;

  // pass
  reg pass_rd_q;
  reg pass_wr_q;
  reg [1:0] pass_src_q;
  reg [14:0] pass_step_q;
  reg pass_new_ok_q;
  reg pass_discard_q;

  // step registers, read in the even cycle and written in the odd one
  reg step_rd_s1;
  reg step_wr_s1;
  reg [ADDR_W-1:0] step_addr_s1;
  reg [CELL_W-1:0] step_wdata_s1;
  reg [13:0] step_tuser_s1;
  reg step_tlast_s1;

  // ADDRESS GENERATORS
  reg gen_start_even;
  reg gen_start_odd;
  reg [3:0] gen_nr;
  reg [13:0] gen_taps;
  reg [55:0] gen_perm;
  reg [14:0] gen_cells;
  wire gen_even_valid;
  wire gen_odd_valid;
  wire [ADDR_W-1:0] gen_even_addr;
  wire [ADDR_W-1:0] gen_odd_addr;
  wire gen_even_pop;
  wire gen_odd_pop;

  dln_fdi_gen #(
      .ADDR_W(ADDR_W)
  ) u_gen_even (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (sw_rst),
      .start     (gen_start_even),
      .cfg_nr    (gen_nr),
      .cfg_taps  (gen_taps),
      .cfg_perm  (gen_perm),
      .cfg_cells (gen_cells),
      .addr_valid(gen_even_valid),
      .addr_ready(gen_even_pop),
      .addr      (gen_even_addr)
  );

  dln_fdi_gen #(
      .ADDR_W(ADDR_W)
  ) u_gen_odd (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (sw_rst),
      .start     (gen_start_odd),
      .cfg_nr    (gen_nr),
      .cfg_taps  (gen_taps),
      .cfg_perm  (gen_perm),
      .cfg_cells (gen_cells),
      .addr_valid(gen_odd_valid),
      .addr_ready(gen_odd_pop),
      .addr      (gen_odd_addr)
  );

  // OUTPUT ELASTIC BUFFER
  wire [LEVEL_W-1:0] out_level;
  wire               out_space = (out_level < ELASTIC_FULL);
  wire [ CELL_W-1:0] cell_rdata;

  dln_fdi_out #(
      .DEPTH(ELASTIC_MAX)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .sw_rst       (sw_rst),
      .phase        (fdi_phase_q),
      .wr_en        (fdi_phase_q && step_rd_s1),
      .wr_data      ({step_tlast_s1, step_tuser_s1, cell_rdata}),
      .level        (out_level),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // STEP DECISION
  wire              pass_rd_left = pass_rd_q && (pass_step_q < old_cells_q);
  wire              pass_over = pass_wr_q && (pass_step_q >= new_cells_q);
  reg               step_addr_ok;
  reg  [ADDR_W-1:0] step_addr;

  always @(*) begin
    case (pass_src_q)
      SRC_EVEN: begin
        step_addr_ok = gen_even_valid;
        step_addr    = gen_even_addr;
      end
      SRC_ODD: begin
        step_addr_ok = gen_odd_valid;
        step_addr    = gen_odd_addr;
      end
      default: begin
        step_addr_ok = 1'b1;
        step_addr    = pass_step_q[ADDR_W-1:0];
      end
    endcase
  end

  wire in_pass = (fdi_state_q == ST_PASS) && !fdi_phase_q;
  wire pass_writes = pass_wr_q && !abandon_q;
  wire step_go = in_pass && step_addr_ok && (!pass_rd_left || out_space) &&
      (pass_writes ? (head_valid && !head_abort && !pass_over) : pass_rd_left);
  wire step_wr = step_go && pass_writes;
  wire step_rd = step_go && pass_rd_left;
  wire wr_abort = in_pass && pass_writes && head_valid && head_abort;
  wire wr_excess = in_pass && pass_writes && head_valid && !head_abort && pass_over;
  wire wr_short = step_wr && head_last && (pass_step_q != new_cells_q - 1'b1);
  wire wr_done_ok = step_wr && head_last && (pass_step_q == new_cells_q - 1'b1);
  wire pass_end = in_pass && !pass_wr_q && !pass_rd_left;
  // A symbol already counted, refused or taken back ends here without a count.
  wire abandon_pop = abandon_q && head_valid;
  wire abandon_end = abandon_pop && (head_last || head_abort) &&
      (head_desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] == abandon_sym_q);
  // pmap leaves a symbol whose extra cell reached the stream to fdi, also
  // when it aborts the readout later, so an abandoned symbol ends at its
  // first extra cell if it has one, and at its last beat otherwise.
  wire abandon_counted = (fdi_state_q == ST_DISCARD) || ((fdi_state_q == ST_PASS) && pass_discard_q) ||
      head_closed_q;
  wire abandon_extra = !head_abort && (head_count_q >= head_cells);
  wire abandon_close = abandon_pop && !abandon_counted && !head_warm &&
      ((head_last && (!head_abort || head_empty)) || abandon_extra);
  wire abandon_drop = abandon_close && !head_taken;
  wire empty_end = (fdi_state_q == ST_DECIDE) && !abandon_q && !new_bad_q && head_valid &&
      head_empty;
  wire own_drop = wr_excess || wr_short || abandon_drop || empty_end;

  assign gen_even_pop = step_go && (pass_src_q == SRC_EVEN);
  assign gen_odd_pop  = step_go && (pass_src_q == SRC_ODD);

  // EXCHANGE RULE
  // An exchange needs the same sequence and cell count on both sides and
  // alternating parity, so that every stored layout is linear or H0.
  wire exchange_ok = !old_indep_q && !new_indep_q && (old_bank_q == new_bank_q) &&
      (old_cells_q == new_cells_q) && (old_parity_q != new_parity_q) && !new_first_q;
  wire old_flush = old_indep_q || old_last_q || fdi_flush_stop_q;

  // TAKE-BACK
  // A symbol that sync takes back keeps the cancel bit of its slot until fdi
  // releases the slot, so the bit is read where each symbol is decided: at
  // the head, at the end of the write pass, and before the stored symbol's
  // read pass or exchange. A stored symbol's bank use ended when it was
  // written.
  localparam integer SLOT_SPAN = 1 << DLN_DESC_SLOT_W;
  wire [SLOT_SPAN-1:0] cancel_all = {{(SLOT_SPAN - DLN_SLOTS) {1'b0}}, sync_slot_cancel};
  wire [DLN_DESC_SLOT_W-1:0] head_slot = head_desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W];
  reg [DLN_DESC_SLOT_W-1:0] new_slot_q;
  reg [DLN_DESC_SLOT_W-1:0] old_slot_q;
  wire old_take = old_stored_q && cancel_all[old_slot_q];
  wire new_take = cancel_all[new_slot_q];
  assign head_taken = cancel_all[head_slot];

  wire discard_pop = (fdi_state_q == ST_DISCARD) && head_valid;
  wire decide_skip = (fdi_state_q == ST_DECIDE) && abandon_q;
  wire abort_only = (fdi_state_q == ST_DECIDE) && !abandon_q && !new_bad_q && head_valid && head_abort &&
      !head_empty;
  wire bad_start = (fdi_state_q == ST_DECIDE) && !abandon_q && new_bad_q;

  // A symbol ends here once it is written whole, dropped here, refused, found
  // empty or abandoned; a symbol that pmap aborted ends with pmap's drop
  // instead. A refused symbol therefore ends at its last beat, not when it is
  // refused, since pmap may still abort its readout. pmap leaves a symbol with
  // an extra cell to fdi, so a refused one ends at that cell.
  wire refused_extra = discard_pop && discard_refused_q && !head_abort && (discard_count_q == new_cells_q);
  wire refused_end = refused_extra || (discard_pop && discard_refused_q && (head_last || head_abort) &&
      (!head_abort || head_empty));
  wire warm_last = head_pop && head_warm && head_last && (!head_abort || head_empty);
  assign fdi_end = wr_done_ok || wr_excess || wr_short || refused_end || empty_end || abandon_close ||
      warm_last;
  assign fdi_end_bank = (abandon_close || warm_last) ? head_desc[DLN_DESC_BANK] : new_bank_q;

  // WARM SYMBOLS
  // Their beats are taken at full rate between symbols and go nowhere. They
  // count nowhere, but the last one ends the use of the symbol's bank.
  wire warm_pop = head_valid && head_warm && !abandon_q &&
      ((fdi_state_q == ST_IDLE) || ((fdi_state_q == ST_STORED) && !old_flush));

  assign head_pop = step_wr || wr_abort || wr_excess || discard_pop || abort_only || empty_end ||
      abandon_pop || warm_pop;


  // GENERATOR START
  // read pass of the stored symbol, exchange, or write pass of the next one
  // With dependent sequences H1 is the inverse of H0, so an odd symbol is
  // stored through H0 and read linearly, and the odd taps go unused.
  wire start_read = (fdi_state_q == ST_STORED) && old_flush && !old_take;
  wire decide_go = (fdi_state_q == ST_DECIDE) && !abandon_q && !new_bad_q && !abort_only && !empty_end;
  wire start_exchange = decide_go && old_stored_q && !old_take && exchange_ok;
  wire start_flush = decide_go && old_stored_q && !old_take && !exchange_ok;
  wire start_write = decide_go && (!old_stored_q || old_take);
  wire start_old = start_read || start_flush || start_exchange;
  reg [1:0] start_src;

  always @(*) begin
    if (start_old) begin
      if (old_indep_q) begin
        start_src = old_parity_q ? SRC_ODD : SRC_EVEN;
      end else begin
        start_src = old_parity_q ? SRC_LINEAR : SRC_EVEN;
      end
      gen_nr    = old_nr_q;
      gen_taps  = old_taps_q;
      gen_perm  = old_perm_q;
      gen_cells = old_cells_q;
    end else begin
      start_src = (!new_indep_q && new_parity_q) ? SRC_EVEN : SRC_LINEAR;
      gen_nr    = new_nr_q;
      gen_taps  = new_taps_q;
      gen_perm  = new_perm_q;
      gen_cells = new_cells_q;
    end
    gen_start_even = (start_old || start_write) && (start_src == SRC_EVEN);
    gen_start_odd  = (start_old || start_write) && (start_src == SRC_ODD);
  end

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdi_state_q       <= ST_IDLE;
      fdi_phase_q       <= 1'b0;
      fdi_flush_stop_q  <= 1'b0;
      discard_refused_q <= 1'b0;
      discard_count_q   <= 15'd0;
      old_stored_q      <= 1'b0;
      pass_rd_q         <= 1'b0;
      pass_wr_q         <= 1'b0;
      pass_src_q        <= SRC_LINEAR;
      pass_step_q       <= 15'd0;
      pass_new_ok_q     <= 1'b0;
      pass_discard_q    <= 1'b0;
      step_rd_s1        <= 1'b0;
      step_wr_s1        <= 1'b0;
      fdi_drop_sym      <= 1'b0;
      fdi_drop_cells    <= 16'd0;
      fdi_count_err     <= 1'b0;
      fdi_cfg_err       <= 1'b0;
      drop_wait_q       <= 1'b0;
      drop_wait_cells_q <= 16'd0;
      abandon_q         <= 1'b0;
      abandon_sym_q     <= {DLN_SYMIDX_W{1'b0}};
      head_count_q      <= 15'd0;
      head_closed_q     <= 1'b0;
    end else if (sw_rst) begin
      fdi_state_q       <= ST_IDLE;
      fdi_phase_q       <= 1'b0;
      fdi_flush_stop_q  <= 1'b0;
      discard_refused_q <= 1'b0;
      old_stored_q      <= 1'b0;
      pass_rd_q         <= 1'b0;
      pass_wr_q         <= 1'b0;
      pass_new_ok_q     <= 1'b0;
      pass_discard_q    <= 1'b0;
      step_rd_s1        <= 1'b0;
      step_wr_s1        <= 1'b0;
      fdi_drop_sym      <= 1'b0;
      fdi_count_err     <= 1'b0;
      fdi_cfg_err       <= 1'b0;
      drop_wait_q       <= 1'b0;
      abandon_q         <= 1'b0;
      head_count_q      <= 15'd0;
      head_closed_q     <= 1'b0;
    end else begin
      fdi_phase_q   <= !fdi_phase_q;
      fdi_drop_sym  <= 1'b0;
      fdi_count_err <= 1'b0;
      fdi_cfg_err   <= 1'b0;
      if (sync_stop) begin
        fdi_flush_stop_q <= 1'b1;
      end

      // cells of the head symbol
      if (head_pop && (head_last || head_abort)) begin
        head_count_q  <= 15'd0;
        head_closed_q <= 1'b0;
      end else if (head_pop) begin
        head_count_q <= head_count_q + 1'b1;
        if (abandon_close) begin
          head_closed_q <= 1'b1;
        end
      end

      // abandoned symbols
      if (pmap_late) begin
        abandon_q     <= 1'b1;
        abandon_sym_q <= pmap_late_sym;
      end else if (abandon_end) begin
        abandon_q <= 1'b0;
      end
      if (abandon_drop) begin
        fdi_drop_sym   <= 1'b1;
        fdi_drop_cells <= {1'b0, head_cells};
      end
      if (abandon_pop && head_last && pass_discard_q) begin
        pass_discard_q <= 1'b0;
      end

      // drops reported by pmap
      if (!own_drop) begin
        if (drop_wait_q) begin
          fdi_drop_sym   <= 1'b1;
          fdi_drop_cells <= drop_wait_cells_q;
        end else if (pmap_drop_sym) begin
          fdi_drop_sym   <= 1'b1;
          fdi_drop_cells <= pmap_drop_cells;
        end
      end
      if (pmap_drop_sym && (own_drop || drop_wait_q)) begin
        drop_wait_q       <= 1'b1;
        drop_wait_cells_q <= pmap_drop_cells;
      end else if (!own_drop) begin
        drop_wait_q <= 1'b0;
      end

      // step registers
      if (!fdi_phase_q) begin
        step_rd_s1 <= step_rd;
        step_wr_s1 <= step_wr;
      end else begin
        step_rd_s1 <= 1'b0;
        step_wr_s1 <= 1'b0;
      end

      case (fdi_state_q)
        ST_IDLE: begin
          if (head_valid && !abandon_q && !head_warm) begin
            fdi_state_q <= ST_LATCH;
          end
        end

        ST_STORED: begin
          if (old_take) begin
            old_stored_q <= 1'b0;
            fdi_state_q  <= ST_IDLE;
          end else if (old_flush) begin
            fdi_state_q <= ST_PASS;
          end else if (head_valid && !abandon_q && !head_warm) begin
            fdi_state_q <= ST_LATCH;
          end
        end

        ST_LATCH: begin
          fdi_state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          if (new_first_q && decide_go) begin
            fdi_flush_stop_q <= 1'b0;
          end
          if (decide_go && old_take) begin
            old_stored_q <= 1'b0;
          end
          if (decide_skip) begin
            fdi_state_q <= old_stored_q ? ST_STORED : ST_IDLE;
          end else if (bad_start) begin
            fdi_cfg_err       <= 1'b1;
            discard_refused_q <= 1'b1;
            discard_count_q   <= 15'd0;
            fdi_state_q       <= ST_DISCARD;
          end else if (abort_only) begin
            fdi_state_q <= old_stored_q ? ST_STORED : ST_IDLE;
          end else if (empty_end) begin
            fdi_drop_sym   <= !new_take;
            fdi_drop_cells <= {1'b0, new_cells_q};
            fdi_count_err  <= 1'b1;
            fdi_state_q    <= old_stored_q ? ST_STORED : ST_IDLE;
          end else begin
            fdi_state_q <= ST_PASS;
          end
        end

        ST_PASS: begin
          if (abandon_q && pass_wr_q) begin
            pass_wr_q <= 1'b0;
          end
          if (wr_abort) begin
            pass_wr_q <= 1'b0;
          end else if (wr_excess) begin
            pass_wr_q      <= 1'b0;
            pass_discard_q <= !head_last;
            fdi_drop_sym   <= !new_take;
            fdi_drop_cells <= {1'b0, new_cells_q};
            fdi_count_err  <= 1'b1;
          end else if (step_go) begin
            pass_step_q <= pass_step_q + 1'b1;
            if (wr_done_ok) begin
              pass_wr_q     <= 1'b0;
              pass_new_ok_q <= 1'b1;
            end else if (wr_short) begin
              pass_wr_q      <= 1'b0;
              fdi_drop_sym   <= !new_take;
              fdi_drop_cells <= {1'b0, new_cells_q};
              fdi_count_err  <= 1'b1;
            end
          end else if (pass_end) begin
            old_stored_q   <= pass_new_ok_q && !new_take;
            pass_rd_q      <= 1'b0;
            pass_new_ok_q  <= 1'b0;
            pass_discard_q <= 1'b0;
            if (pass_discard_q) begin
              fdi_state_q <= ST_DISCARD;
            end else begin
              fdi_state_q <= (pass_new_ok_q && !new_take) ? ST_STORED : ST_IDLE;
            end
          end
        end

        ST_DISCARD: begin
          if (discard_pop && (head_last || head_abort)) begin
            discard_refused_q <= 1'b0;
            fdi_state_q       <= old_stored_q ? ST_STORED : ST_IDLE;
          end else if (refused_extra) begin
            discard_refused_q <= 1'b0;
          end
          if (discard_pop && !head_abort) begin
            discard_count_q <= discard_count_q + 1'b1;
          end
        end

        default: begin
          fdi_state_q <= ST_IDLE;
        end
      endcase

      // PASS START
      if (start_read || start_flush) begin
        pass_rd_q   <= 1'b1;
        pass_wr_q   <= 1'b0;
        pass_src_q  <= start_src;
        pass_step_q <= 15'd0;
      end else if (start_exchange) begin
        pass_rd_q   <= 1'b1;
        pass_wr_q   <= 1'b1;
        pass_src_q  <= start_src;
        pass_step_q <= 15'd0;
      end else if (start_write) begin
        pass_rd_q   <= 1'b0;
        pass_wr_q   <= 1'b1;
        pass_src_q  <= start_src;
        pass_step_q <= 15'd0;
      end
      if (start_flush) begin
        // the next symbol is written after the flush, from ST_IDLE
        pass_new_ok_q <= 1'b0;
      end
    end
  end

  // SLOT RELEASE
  // A symbol on the stream releases its slot with its last or abort beat,
  // unless it is written whole into the cell buffer. A stored symbol releases
  // it at the start of the pass that outputs its first cell, or when it is
  // discarded as taken back.
  wire [DLN_SLOTS-1:0] head_slot_hot = {{(DLN_SLOTS - 1) {1'b0}}, 1'b1} << head_slot;
  wire [DLN_SLOTS-1:0] old_slot_hot = {{(DLN_SLOTS - 1) {1'b0}}, 1'b1} << old_slot_q;
  wire [DLN_SLOTS-1:0] new_slot_hot = {{(DLN_SLOTS - 1) {1'b0}}, 1'b1} << new_slot_q;
  wire head_end = head_pop && (head_last || head_abort) && !wr_done_ok;
  wire old_end = start_read || start_flush || start_exchange ||
      (((fdi_state_q == ST_STORED) || decide_go) && old_take);
  wire new_end = pass_end && pass_new_ok_q && new_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdi_slot_free <= {DLN_SLOTS{1'b0}};
    end else if (sw_rst) begin
      fdi_slot_free <= {DLN_SLOTS{1'b0}};
    end else begin
      fdi_slot_free <= (head_end ? head_slot_hot : {DLN_SLOTS{1'b0}}) |
          (old_end ? old_slot_hot : {DLN_SLOTS{1'b0}}) |
          (new_end ? new_slot_hot : {DLN_SLOTS{1'b0}});
    end
  end

  // SYMBOL SETTINGS
  always @(posedge clk) begin
    if (fdi_state_q == ST_LATCH) begin
      new_cells_q  <= head_cells;
      new_parity_q <= head_parity;
      new_bank_q   <= head_desc[DLN_DESC_BANK];
      new_indep_q  <= head_indep;
      new_first_q  <= head_desc[DLN_DESC_FIRST];
      new_last_q   <= head_desc[DLN_DESC_LAST];
      new_p2_q     <= head_p2;
      new_symidx_q <= head_desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W];
      new_slot_q   <= head_slot;
      new_nr_q     <= head_nr;
      new_taps_q   <= head_use_odd ? head_taps_odd : head_taps_even;
      new_perm_q   <= head_use_odd ? head_perm_odd : head_perm_even;
      new_bad_q    <= head_cfg_bad;
    end
    if (pass_end && pass_new_ok_q) begin
      old_cells_q  <= new_cells_q;
      old_parity_q <= new_parity_q;
      old_bank_q   <= new_bank_q;
      old_indep_q  <= new_indep_q;
      old_last_q   <= new_last_q;
      old_p2_q     <= new_p2_q;
      old_symidx_q <= new_symidx_q;
      old_slot_q   <= new_slot_q;
      old_nr_q     <= new_nr_q;
      old_taps_q   <= new_taps_q;
      old_perm_q   <= new_perm_q;
    end
    if (!fdi_phase_q) begin
      step_addr_s1  <= step_addr;
      step_wdata_s1 <= head_cell;
      step_tuser_s1 <= {old_p2_q, (pass_step_q == 15'd0), old_symidx_q};
      step_tlast_s1 <= (pass_step_q == old_cells_q - 1'b1);
    end
  end

  // CELL BUFFER
  wire cell_en = step_rd || (fdi_phase_q && step_wr_s1);
  wire [ADDR_W-1:0] cell_addr = fdi_phase_q ? step_addr_s1 : step_addr;

  dln_ram_sp #(
      .WIDTH(CELL_W),
      .DEPTH(CELLS_MAX)
  ) u_cells (
      .clk  (clk),
      .en   (cell_en),
      .we   (fdi_phase_q),
      .addr (cell_addr),
      .wmask({CELL_W{1'b1}}),
      .wdata(step_wdata_s1),
      .rdata(cell_rdata)
  );

endmodule
