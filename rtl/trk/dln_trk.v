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
    input wire [15:0] gi_centroid,
    input wire        sync_rate_valid,
    input wire [23:0] sync_rate_est,
    input wire [ 2:0] sync_state,
    input wire        sync_tracking,

    // WORK BUFFER
    input  wire        fft_work_valid,
    input  wire [47:0] fft_work_desc,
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
    input wire        ch_tap_loop,

    // WORDS TO THE FRONT END
    output reg  [31:0] trk_freq_word,
    output reg  [15:0] trk_phase_word,
    output reg  [23:0] trk_rate_word,
    output reg         trk_search_done,
    output wire        trk_cp_no_pair,
    output wire [ 6:0] trk_int_offset,

    // PILOT-BASED MER
    output wire [15:0] trk_mer,
    output wire        trk_mer_valid,
    output wire        trk_mer_loss
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer W_TRK = 32 * DLN_A_TRK;
  localparam integer TRK_ENABLE = 8;
  localparam integer LOOP_ENABLE = 9;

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
      .no_pair       (trk_cp_no_pair),
      .offset        (trk_int_offset),
      .offset_word   (search_word)
  );

  // LOOP PILOT PAIRS
  localparam integer SUM_W = 36;
  localparam integer POWER_W = 36;
  localparam integer WIDE_W = POWER_W + 6;
  localparam integer W_MER = 32 * DLN_A_MER_CTRL;

  wire                   loop_clr = sw_rst || !sync_tracking;
  wire                   loop_track = (sync_state == DLN_ST_TRACK);
  wire                   pair_valid;
  wire [4*2*SUM_W-1:0]   pair_z;
  wire [          3:0]   pair_filled;
  wire [  POWER_W-1:0]   pair_power_prev;
  wire [  POWER_W-1:0]   pair_power_cur;
  wire signed [     2:0] pair_exp_diff;
  wire [          3:0]   pair_log2;
  wire                   pair_warm;
  reg                    pair_warm_q;

  dln_trk_pair #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .SUM_W       (SUM_W),
      .POWER_W     (POWER_W)
  ) u_pair (
      .clk            (clk),
      .rst_n          (rst_n),
      .clr            (loop_clr),
      .track          (loop_track),
      .cfg_sym0       (cfg_sym0),
      .cfg_sym1       (cfg_sym1),
      .tap_valid      (ch_tap_valid),
      .tap_carrier    (ch_tap_carrier),
      .tap_est        (ch_tap_est),
      .tap_first      (ch_tap_first),
      .tap_last       (ch_tap_last),
      .tap_loop       (ch_tap_loop),
      .tap_desc       (ch_tap_desc),
      .pair_valid     (pair_valid),
      .pair_z         (pair_z),
      .pair_filled    (pair_filled),
      .pair_power_prev(pair_power_prev),
      .pair_power_cur (pair_power_cur),
      .pair_exp_diff  (pair_exp_diff),
      .pair_log2      (pair_log2),
      .pair_warm      (pair_warm)
  );

  // the next pair comes a symbol later, long after this one's evaluation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_warm_q <= 1'b0;
    end else if (loop_clr) begin
      pair_warm_q <= 1'b0;
    end else if (pair_valid) begin
      pair_warm_q <= pair_warm;
    end
  end

  // PAIR EVALUATION
  wire                     eval_valid;
  wire signed [      15:0] eval_theta;
  wire signed [      17:0] eval_slope;
  wire                     eval_slope_ok;
  wire        [       3:0] eval_log2;
  wire        [WIDE_W-1:0] eval_error;
  wire        [WIDE_W-1:0] eval_quarter_error;
  wire        [WIDE_W-1:0] eval_reference;

  dln_trk_eval #(
      .SUM_W  (SUM_W),
      .POWER_W(POWER_W)
  ) u_eval (
      .clk            (clk),
      .rst_n          (rst_n),
      .clr            (loop_clr),
      .pair_valid     (pair_valid),
      .pair_z         (pair_z),
      .pair_filled    (pair_filled),
      .pair_power_prev(pair_power_prev),
      .pair_power_cur (pair_power_cur),
      .pair_exp_diff  (pair_exp_diff),
      .pair_log2      (pair_log2),
      .eval_valid     (eval_valid),
      .eval_theta     (eval_theta),
      .eval_slope     (eval_slope),
      .eval_slope_ok  (eval_slope_ok),
      .eval_log2      (eval_log2),
      .eval_error     (eval_error),
      .eval_quarter_error(eval_quarter_error),
      .eval_reference (eval_reference)
  );

  // PILOT-BASED MER
  wire mer_pair_done;
  wire mer_pair_good;
  wire mer_pair_rate;

  dln_trk_mer #(
      .WIDE_W(WIDE_W)
  ) u_mer (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_rst        (sw_rst),
      .clr           (!sync_tracking),
      .mer_ctrl      (cfg_acq[W_MER+:32]),
      .eval_valid    (eval_valid),
      .eval_error    (eval_error),
      .eval_quarter_error(eval_quarter_error),
      .eval_reference(eval_reference),
      .eval_warm     (pair_warm_q),
      .trk_mer       (trk_mer),
      .trk_mer_valid (trk_mer_valid),
      .trk_mer_loss  (trk_mer_loss),
      .mer_pair_done (mer_pair_done),
      .mer_pair_good (mer_pair_good),
      .mer_pair_rate (mer_pair_rate)
  );

  // LOOP FILTERS
  // Errors in word units: one turn per symbol is 2^32 / N in either word.
  localparam signed [32:0] INT_FREQ_MAX = 33'sd16777215;
  localparam signed [26:0] INT_RATE_MAX = 27'sd524287;
  localparam signed [26:0] RATE_MAX = 27'sd8388607;

  wire [3:0] gain_freq_p = cfg_acq[W_TRK+12+:4];
  wire [3:0] gain_freq_i = cfg_acq[W_TRK+16+:4];
  wire [3:0] gain_rate_p = cfg_acq[W_TRK+20+:4];
  wire [3:0] gain_rate_i = cfg_acq[W_TRK+24+:4];
  wire [3:0] gain_phase = cfg_acq[W_TRK+28+:4];
  wire loop_enable = cfg_acq[W_TRK+LOOP_ENABLE];
  wire [4:0] error_shift = 5'd16 - {1'b0, eval_log2};

  wire signed [31:0] error_freq = {{16{eval_theta[15]}}, eval_theta} <<< error_shift;
  wire signed [25:0] error_rate = -({{8{eval_slope[17]}}, eval_slope} <<< error_shift);

  // Each gain rounds to nearest with ties to even. A shift that truncated
  // towards minus infinity would take half a step off every update, and the
  // frequency integral would settle where the error makes up for it, about
  // 2^(Kif-1) word units of carrier offset left standing.
  function automatic signed [31:0] gain32;
    input signed [31:0] value;
    input [3:0] shift;
    reg signed [32:0] wide;
    begin
      wide = {value[31], value};
      if (shift != 4'd0) begin
        wide = wide + ($signed(33'sd1) <<< (shift - 4'd1)) - 33'sd1 + $signed({32'd0, wide[{2'b00, shift}]});
      end
      wide = wide >>> shift;
      gain32 = (shift == 4'd0) ? 32'sd0 : wide[31:0];
    end
  endfunction

  function automatic signed [25:0] gain26;
    input signed [25:0] value;
    input [3:0] shift;
    reg signed [26:0] wide;
    begin
      wide = {value[25], value};
      if (shift != 4'd0) begin
        wide = wide + ($signed(27'sd1) <<< (shift - 4'd1)) - 27'sd1 + $signed({26'd0, wide[{1'b0, shift}]});
      end
      wide = wide >>> shift;
      gain26 = (shift == 4'd0) ? 26'sd0 : wide[25:0];
    end
  endfunction

  function automatic signed [15:0] gain16;
    input signed [15:0] value;
    input [3:0] shift;
    reg signed [16:0] wide;
    begin
      wide = {value[15], value};
      if (shift != 4'd0) begin
        wide = wide + ($signed(17'sd1) <<< (shift - 4'd1)) - 17'sd1 + $signed({16'd0, wide[{1'b0, shift}]});
      end
      wide = wide >>> shift;
      gain16 = (shift == 4'd0) ? 16'sd0 : wide[15:0];
    end
  endfunction

  reg                loop_step_q;
  reg                loop_rate_q;
  reg signed [31:0]  freq_prop_q;
  reg signed [31:0]  freq_int_step_q;
  reg signed [25:0]  rate_prop_q;
  reg signed [25:0]  rate_int_step_q;
  reg signed [15:0]  phase_step_q;
  reg signed [24:0]  int_freq_q;
  reg signed [20:0]  int_rate_q;

  wire signed [32:0] int_freq_sum = {{8{int_freq_q[24]}}, int_freq_q} + {freq_int_step_q[31], freq_int_step_q};
  wire signed [26:0] int_rate_sum = {{6{int_rate_q[20]}}, int_rate_q} + {rate_int_step_q[25], rate_int_step_q};
  wire signed [26:0] rate_sum = {{3{trk_rate_word[23]}}, trk_rate_word} + {rate_prop_q[25], rate_prop_q} +
      {{6{int_rate_q[20]}}, int_rate_q};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0] int_freq_sat = (int_freq_sum > INT_FREQ_MAX) ? INT_FREQ_MAX :
      (int_freq_sum < -INT_FREQ_MAX) ? -INT_FREQ_MAX : int_freq_sum;
  wire signed [26:0] int_rate_sat = (int_rate_sum > INT_RATE_MAX) ? INT_RATE_MAX :
      (int_rate_sum < -INT_RATE_MAX) ? -INT_RATE_MAX : int_rate_sum;
  wire signed [26:0] rate_sat = (rate_sum > RATE_MAX) ? RATE_MAX : (rate_sum < -RATE_MAX) ? -RATE_MAX : rate_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] loop_freq_term = loop_step_q ? freq_prop_q : 32'd0;

  // FREQUENCY RAMP
  // The frequency integral is a drift per 8N cycles, about one symbol period,
  // and moves the word a little every cycle, so the word keeps following a
  // drift through the preamble and through symbols that give no pair.
  localparam integer RAMP_FRAC = 18;
  localparam integer RAMP_W = 32;

  reg  [           3:0] ramp_log2_q;
  reg  [RAMP_FRAC-1:0]  ramp_frac_q;
  reg signed [RAMP_W-RAMP_FRAC-1:0] ramp_whole_q;

  wire [3:0] ramp_shift = 4'd15 - ramp_log2_q;
  wire signed [RAMP_W-1:0] ramp_step = {{(RAMP_W - 25) {int_freq_q[24]}}, int_freq_q} <<< ramp_shift;
  wire signed [RAMP_W-1:0] ramp_sum = $signed({{(RAMP_W - RAMP_FRAC) {1'b0}}, ramp_frac_q}) + ramp_step;
  wire [31:0] ramp_term = {{(32 - RAMP_W + RAMP_FRAC) {ramp_whole_q[RAMP_W-RAMP_FRAC-1]}}, ramp_whole_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_log2_q  <= 4'd15;
      ramp_frac_q  <= {RAMP_FRAC{1'b0}};
      ramp_whole_q <= {(RAMP_W - RAMP_FRAC) {1'b0}};
    end else if (loop_clr) begin
      ramp_log2_q  <= 4'd15;
      ramp_frac_q  <= {RAMP_FRAC{1'b0}};
      ramp_whole_q <= {(RAMP_W - RAMP_FRAC) {1'b0}};
    end else begin
      if (loop_step_q) begin
        ramp_log2_q <= eval_log2;
      end
      if (loop_enable) begin
        ramp_frac_q  <= ramp_sum[RAMP_FRAC-1:0];
        ramp_whole_q <= ramp_sum[RAMP_W-1:RAMP_FRAC];
      end else begin
        ramp_whole_q <= {(RAMP_W - RAMP_FRAC) {1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_step_q <= 1'b0;
      loop_rate_q <= 1'b0;
    end else if (loop_clr) begin
      loop_step_q <= 1'b0;
      loop_rate_q <= 1'b0;
    end else begin
      loop_step_q <= mer_pair_done && mer_pair_good && loop_enable && loop_track;
      loop_rate_q <= mer_pair_done && (mer_pair_good || mer_pair_rate) && loop_enable && loop_track &&
          eval_slope_ok;
    end
  end

  always @(posedge clk) begin
    if (eval_valid) begin
      freq_prop_q     <= gain32(error_freq, gain_freq_p);
      freq_int_step_q <= gain32(error_freq, gain_freq_i);
      rate_prop_q     <= gain26(error_rate, gain_rate_p);
      rate_int_step_q <= gain26(error_rate, gain_rate_i);
      phase_step_q    <= gain16(eval_theta, gain_phase);
    end
  end

  // CLOCK TERM OF THE GUARD FRACTION
  // Before the rate word is loaded a sample meets its copy N(1 + d) samples
  // later, so the guard fraction also holds d N times the spectrum's mean
  // frequency. With the clock estimate e = -d 2^32 that error is
  // -e * centroid / 2^16 in word units at every size, and the term takes it
  // out once both are known, before the first window.
  localparam integer PRODUCT_W = 40;
  localparam integer CENTROID_W = 16;

  reg clock_cen_have_q;
  reg clock_est_have_q;
  reg [CENTROID_W-1:0] clock_centroid_q;
  reg signed [23:0] clock_est_q;

  wire clock_busy;
  wire clock_done;
  wire [PRODUCT_W-1:0] clock_product;
  wire clock_ready = clock_cen_have_q && clock_est_have_q && !clock_busy && !clock_done;
  wire clock_clr = sw_rst || !sync_tracking;
  wire [PRODUCT_W-1:0] clock_multiplicand = {{(PRODUCT_W - 24) {clock_est_q[23]}}, clock_est_q};

  // the top bit of the centroid weighs -2^15
  dln_serial_product #(
      .MULTIPLIER_W(CENTROID_W),
      .PRODUCT_W   (PRODUCT_W),
      .SIGNED      (1)
  ) u_clock_product (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (clock_clr),
      .start       (clock_ready),
      .multiplicand(clock_multiplicand),
      .multiplier  (clock_centroid_q),
      .busy        (clock_busy),
      .done        (clock_done),
      .product     (clock_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] clock_product_shift = $signed(clock_product) >>> 16;  // within 2^19 words
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] clock_term = clock_done ? clock_product_shift[31:0] : 32'd0;

  // An estimate that arrives while the product runs is dropped with it. One
  // that arrives in the cycle the product is done counts for the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_cen_have_q <= 1'b0;
      clock_est_have_q <= 1'b0;
    end else if (clock_clr) begin
      clock_cen_have_q <= 1'b0;
      clock_est_have_q <= 1'b0;
    end else begin
      if (clock_done) begin
        clock_cen_have_q <= 1'b0;
        clock_est_have_q <= 1'b0;
      end
      if (gi_frac_valid) begin
        clock_cen_have_q <= 1'b1;
      end
      if (sync_rate_valid) begin
        clock_est_have_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (gi_frac_valid) begin
      clock_centroid_q <= gi_centroid;
    end
    if (sync_rate_valid) begin
      clock_est_q <= sync_rate_est;
    end
  end

  // FREQUENCY, PHASE AND RATE WORDS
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
      trk_phase_word  <= 16'd0;
      trk_search_done <= 1'b0;
      int_freq_q      <= 25'sd0;
      int_rate_q      <= 21'sd0;
    end else if (sw_rst) begin
      trk_freq_word   <= 32'd0;
      trk_rate_word   <= 24'd0;
      trk_phase_word  <= 16'd0;
      trk_search_done <= 1'b0;
      int_freq_q      <= 25'sd0;
      int_rate_q      <= 21'sd0;
    end else begin
      trk_freq_word   <= trk_freq_word + sig_term + gi_term + search_term + loop_freq_term + ramp_term +
          clock_term;
      trk_search_done <= search_done || (offset_enter && !search_enable);
      if (sync_rate_valid) begin
        trk_rate_word <= trk_rate_word + sync_rate_est;
      end else if (loop_rate_q) begin
        trk_rate_word <= rate_sat[23:0];
      end
      if (loop_step_q) begin
        trk_phase_word <= trk_phase_word + phase_step_q;
      end

      // integrals clear when tracking ends
      if (!sync_tracking) begin
        int_freq_q <= 25'sd0;
        int_rate_q <= 21'sd0;
      end else begin
        if (loop_step_q) begin
          int_freq_q <= int_freq_sat[24:0];
        end
        if (loop_rate_q) begin
          int_rate_q <= int_rate_sat[20:0];
        end
      end
    end
  end

endmodule
