// Offset tracking: frequency, phase and rate words and the integer search
module dln_trk #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    input wire [32*16-1:0] cfg_acq,
    input wire [32*18-1:0] cfg_sym0,
    input wire [32*18-1:0] cfg_sym1,

    // ACQUISITION ESTIMATES
    input wire        sig_done,
    input wire        sig_strong,
    input wire        sig_size_ok,
    input wire [ 6:0] sig_int_offset,
    input wire [31:0] sig_frac_word,
    input wire        gi_frac_valid,
    input wire [31:0] gi_frac_word,
    input wire        sync_rate_valid,
    input wire [23:0] sync_rate_est,
    input wire [ 2:0] sync_state,
    input wire        sync_tracking,

    // WORK BUFFER
    input  wire        fft_work_valid,
    input  wire [31:0] fft_work_desc,
    input  wire [23:0] fft_rd_data,
    output wire        trk_search_active,
    output wire        trk_rd_en,
    output wire [14:0] trk_rd_addr,
    output wire        trk_cp_en,
    output wire [10:0] trk_cp_addr,
    input  wire [15:0] pmap_cp_data,
    output wire        trk_work_done,

    // PILOT TAPS
    input wire        ch_tap_valid,
    input wire [14:0] ch_tap_carrier,
    input wire [23:0] ch_tap_est,
    input wire        ch_tap_first,
    input wire        ch_tap_last,
    input wire [31:0] ch_tap_desc,

    // WORDS TO THE FRONT END
    output reg  [31:0] trk_freq_word,
    output wire [15:0] trk_phase_word,
    output reg  [23:0] trk_rate_word,
    output reg         trk_search_done,
    output wire [ 6:0] trk_int_offset
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer W_TRK = 32 * DLN_A_TRK;
  localparam integer TRK_ENABLE = 8;
  localparam [DLN_CP_ADDR_W:0] TAP_LIMIT = DLN_CP_MAX[DLN_CP_ADDR_W:0];

  // OFFSET STATE ENTRY
  reg         offset_state_q;
  wire        offset_state = (sync_state == DLN_ST_OFFSET);
  wire        offset_enter = offset_state && !offset_state_q;
  wire        search_enable = cfg_acq[W_TRK+TRK_ENABLE];
  wire        search_done;
  wire [31:0] search_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_state_q <= 1'b0;
    end else if (sw_rst) begin
      offset_state_q <= 1'b0;
    end else begin
      offset_state_q <= offset_state;
    end
  end

  // INTEGER SEARCH
  dln_trk_search #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_search (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_rst        (sw_rst),
      .start         (offset_enter && search_enable),
      .cancel        (!offset_state),
      .range         (cfg_acq[W_TRK+0+:6]),
      .cfg_sym0      (cfg_sym0),
      .cfg_sym1      (cfg_sym1),
      .fft_work_valid(fft_work_valid),
      .fft_work_desc (fft_work_desc),
      .fft_rd_data   (fft_rd_data),
      .active        (trk_search_active),
      .rd_en         (trk_rd_en),
      .rd_addr       (trk_rd_addr),
      .cp_en         (trk_cp_en),
      .cp_addr       (trk_cp_addr),
      .cp_data       (pmap_cp_data),
      .work_done     (trk_work_done),
      .done          (search_done),
      .offset        (trk_int_offset),
      .offset_word   (search_word)
  );

  // FREQUENCY AND RATE WORDS
  // Every estimate is a residual measured after the front end, so each is added.
  // The preamble's coarse fraction is taken only until the guard is adopted. A
  // later one would move the word while the guard correlator measures its finer
  // fraction, or after it, by far more than that estimate's error at 16K and 32K.
  wire sig_take = sig_done && sig_strong && sig_size_ok && !sync_tracking;
  wire sig_frac_take = (sync_state == DLN_ST_SEARCH) || (sync_state == DLN_ST_GUARD);
  wire [31:0] sig_frac_term = sig_frac_take ? sig_frac_word : 32'd0;
  wire [31:0] sig_term = sig_take ?
                         sig_frac_term + {{3{sig_int_offset[6]}}, sig_int_offset, 22'd0} : 32'd0;
  wire [31:0] gi_term = gi_frac_valid ? gi_frac_word : 32'd0;
  wire [31:0] search_term = search_done ? search_word : 32'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_freq_word   <= 32'd0;
      trk_rate_word   <= 24'd0;
      trk_search_done <= 1'b0;
    end else if (sw_rst) begin
      trk_freq_word   <= 32'd0;
      trk_rate_word   <= 24'd0;
      trk_search_done <= 1'b0;
    end else begin
      trk_freq_word   <= trk_freq_word + sig_term + gi_term + search_term;
      trk_search_done <= search_done || (offset_enter && !search_enable);
      if (sync_rate_valid) begin
        trk_rate_word <= trk_rate_word + sync_rate_est;
      end
    end
  end

  // The phase loop is not built yet, so the phase word stays at zero.
  assign trk_phase_word = 16'd0;

  // PREVIOUS-SYMBOL TAPS
  reg  [DLN_CP_ADDR_W:0] tap_index_q;
  reg  [DLN_CP_ADDR_W:0] tap_count_q;
  reg  [ DLN_DESC_W-1:0] tap_desc_q;
  wire [DLN_CP_ADDR_W:0] tap_index = ch_tap_first ? {(DLN_CP_ADDR_W + 1) {1'b0}} : tap_index_q;
  wire                   tap_write = ch_tap_valid && (tap_index < TAP_LIMIT);
  wire [           23:0] tap_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_index_q <= {(DLN_CP_ADDR_W + 1) {1'b0}};
      tap_count_q <= {(DLN_CP_ADDR_W + 1) {1'b0}};
      tap_desc_q  <= {DLN_DESC_W{1'b0}};
    end else if (sw_rst) begin
      tap_index_q <= {(DLN_CP_ADDR_W + 1) {1'b0}};
      tap_count_q <= {(DLN_CP_ADDR_W + 1) {1'b0}};
    end else if (ch_tap_valid) begin
      if (tap_write) begin
        tap_index_q <= tap_index + 1'b1;
      end
      if (ch_tap_last) begin
        tap_count_q <= tap_write ? tap_index + 1'b1 : tap_index;
        tap_desc_q  <= ch_tap_desc;
      end
    end
  end

  dln_ram_sp #(
      .WIDTH(24),
      .DEPTH(DLN_CP_MAX)
  ) u_tap_store (
      .clk  (clk),
      .en   (tap_write),
      .we   (tap_write),
      .addr (tap_index[DLN_CP_ADDR_W-1:0]),
      .wmask({24{1'b1}}),
      .wdata(ch_tap_est),
      .rdata(tap_rdata)
  );

  // The loops that read the store are not built yet.
  wire unused_trk = &{1'b0, cfg_acq, cfg_sym0, cfg_sym1, ch_tap_carrier, tap_rdata, tap_count_q,
                      tap_desc_q};

endmodule
