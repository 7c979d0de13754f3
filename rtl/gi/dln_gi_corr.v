// Cyclic-prefix correlator on the borrowed delay line, with peak detection
module dln_gi_corr #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire corr_clear,  // restart, drops every sample in flight but the new one
    input wire corr_run,

    input wire [ 3:0] corr_log2,
    input wire [14:0] corr_window,

    // SAMPLE STREAM
    input wire        fe_valid,
    input wire [11:0] fe_i,
    input wire [11:0] fe_q,
    input wire [31:0] fe_index,

    // DELAY LINE
    output wire        gi_dl_en,
    output wire        gi_dl_we,
    output wire [15:0] gi_dl_addr,
    output wire [23:0] gi_dl_wdata,
    input  wire [23:0] fft_dl_rdata,

    // PEAKS
    output wire        corr_peak,
    output wire [31:0] corr_peak_index,  // middle of the samples at the maximum
    output wire [31:0] corr_mid_index,   // middle of the region above threshold
    output wire [17:0] corr_peak_level,  // largest magnitude of the region

    // FRACTION VECTOR
    output wire        corr_frac,     // after a reported region, once its window has passed
    output wire [17:0] corr_frac_re,  // last half of the window that best matches its copy
    output wire [17:0] corr_frac_im,

    // SPECTRAL CENTROID
    input  wire        centroid_clear,
    input  wire        centroid_run,
    output wire [47:0] centroid_re,     // sum of r[n] * conj(r[n-1])
    output wire [47:0] centroid_im,

    // ANGLE OF A VECTOR ON THE SHARED CORDIC
    input  wire        angle_start,
    input  wire [17:0] angle_re,
    input  wire [17:0] angle_im,
    output wire        angle_done,
    output wire [15:0] angle_value
);

  // shared include files define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "dln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam integer DL_AW = FFT_MAX_LOG2 + 1;  // two symbol buffers
  localparam integer SLOTS = 16;
  localparam integer PROD_W = 25;
  localparam integer DIFF_W = 13;
  localparam integer ENERGY_W = 26;
  localparam integer SUM_W = 40;
  localparam integer CORDIC_W = 18;
  localparam integer ANGLE_W = 16;
  localparam integer CORDIC_ITER = 16;
  localparam integer CORDIC_PER_STAGE = 2;
  localparam integer CORDIC_LAT = (CORDIC_ITER + CORDIC_PER_STAGE - 1) / CORDIC_PER_STAGE + 2;
  localparam integer MAG_W = CORDIC_W;
  // |S| never exceeds half the window energy. A constant full-scale input after
  // the gain of 5/16 has |r|^2 below 2^19.7, so this shift keeps |S| below 2^17.
  localparam integer SCALE_EXTRA = 3;
  localparam integer HALF_W = MAG_W + 1;
  localparam integer LEVEL_W = HALF_W + 2;
  localparam [LEVEL_W-1:0] LEVEL_FLOOR = 21'd25;
  localparam integer BELOW_W = 9;
  localparam [BELOW_W-1:0] BELOW_LAST = 9'd3;  // four samples below close a short region
  localparam [14:0] LONG_WINDOW = 15'd32;
  localparam [14:0] BROAD_WINDOW = 15'd2048;
  localparam integer CNT_W = 18;
  localparam integer RING = 8;
  localparam integer RING_AW = 3;
  localparam integer FLUSH_W = 5;
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = CORDIC_LAT[FLUSH_W-1:0] + 5'd2;
  localparam [3:0] SMOOTH_LOG2 = 4'd14;  // smallest N whose samples are smoothed
  localparam [3:0] SMOOTH_WIDE_LOG2 = 4'd15;  // smallest N with the longer filter
  localparam integer SMOOTH_W = 17;
  localparam integer TAPS = 6;  // samples held besides the new one
  localparam signed [SMOOTH_W-1:0] SMOOTH_HALF = 17'sd8;

  // slot positions within a sample
  localparam integer SL_RD_NEW = 1;  // read r[n-N]
  localparam integer SL_RD_OLD = 2;  // read r[n-W]
  localparam integer SL_RD_OLDN = 3;  // read r[n-W-N]
  localparam integer SL_CAP_A = 5;
  localparam integer SL_CAP_B = 6;
  localparam integer SL_CAP_C = 7;
  localparam integer SL_DIFF_NEW = 7;
  localparam integer SL_DIFF_OLD = 8;
  localparam integer SL_OK = 11;
  localparam integer SL_SUM = 13;
  localparam integer SL_SCALE = 14;
  localparam integer SL_CORDIC = 15;
  localparam integer SL_CENTROID = 12;  // free of products unless the next sample is close

  // DERIVED LENGTHS
  function [3:0] ceil_log2;
    input [14:0] value;
    integer bit_index;
    begin
      ceil_log2 = 4'd0;
      for (bit_index = 0; bit_index < 15; bit_index = bit_index + 1) begin
        if ((15'd1 << bit_index) < value) begin
          ceil_log2 = bit_index[3:0] + 4'd1;
        end
      end
    end
  endfunction

  wire [DL_AW-1:0] len_n = {{(DL_AW - 1) {1'b0}}, 1'b1} << corr_log2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] window_wide = {1'b0, corr_window};  // a guard is below half the largest symbol
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DL_AW-1:0] len_w = window_wide[DL_AW-1:0];
  wire [CNT_W-1:0] cnt_new_ok = {{(CNT_W - DL_AW) {1'b0}}, len_n};
  wire [CNT_W-1:0] cnt_old_ok = cnt_new_ok + {{(CNT_W - 15) {1'b0}}, corr_window};
  wire [CNT_W-1:0] cnt_warm = cnt_old_ok + cnt_new_ok;  // regions open a symbol after the sums fill
  wire [4:0] scale_shift = {1'b0, ceil_log2(corr_window)} + SCALE_EXTRA[4:0];

  // SMOOTHING FROM 16K
  // Before the rate word is loaded the clock offset shifts a sample against
  // its copy N samples later (1.64 samples at 32K and 50 ppm), so the band is
  // narrowed to keep the correlation near 0.8: [1 2 1] / 4 from 16K and
  // [1 2 3 4 3 2 1] / 16 at 32K. Windows of 2,048 samples or more keep the
  // short filter, because the long one lets the data move the top of their
  // broad peak by tens of samples. The filter delay is taken off the index.
  // a build that stops below 16K carries no filter
  wire smooth_on = (FFT_MAX_LOG2 >= SMOOTH_LOG2) && (corr_log2 >= SMOOTH_LOG2);
  wire smooth_wide = (FFT_MAX_LOG2 >= SMOOTH_WIDE_LOG2) && (corr_log2 >= SMOOTH_WIDE_LOG2) &&
      (corr_window < BROAD_WINDOW);
  reg signed [11:0] smooth_i_q[0:TAPS-1];
  reg signed [11:0] smooth_q_q[0:TAPS-1];

  function signed [SMOOTH_W-1:0] widen;
    input signed [11:0] value;
    begin
      widen = {{(SMOOTH_W - 12) {value[11]}}, value};
    end
  endfunction

  // [1 2 1] scaled to the same sum of 16
  function signed [SMOOTH_W-1:0] smooth_narrow;
    input signed [11:0] x0;
    input signed [11:0] x1;
    input signed [11:0] x2;
    begin
      smooth_narrow = ((widen(x0) + widen(x2)) <<< 2) + (widen(x1) <<< 3);
    end
  endfunction

  function signed [SMOOTH_W-1:0] smooth_broad;
    input signed [11:0] x0;
    input signed [11:0] x1;
    input signed [11:0] x2;
    input signed [11:0] x3;
    input signed [11:0] x4;
    input signed [11:0] x5;
    input signed [11:0] x6;
    reg signed [SMOOTH_W-1:0] pair_three;
    begin
      pair_three = widen(x2) + widen(x4);
      smooth_broad = widen(x0) + widen(x6) + ((widen(x1) + widen(x5)) <<< 1) + pair_three +
          (pair_three <<< 1) + (widen(x3) <<< 2);
    end
  endfunction

  wire signed [SMOOTH_W-1:0] smooth_i_sum = smooth_wide ?
      smooth_broad(fe_i, smooth_i_q[0], smooth_i_q[1], smooth_i_q[2], smooth_i_q[3], smooth_i_q[4], smooth_i_q[5]) :
      smooth_narrow(fe_i, smooth_i_q[0], smooth_i_q[1]);
  wire signed [SMOOTH_W-1:0] smooth_q_sum = smooth_wide ?
      smooth_broad(fe_q, smooth_q_q[0], smooth_q_q[1], smooth_q_q[2], smooth_q_q[3], smooth_q_q[4], smooth_q_q[5]) :
      smooth_narrow(fe_q, smooth_q_q[0], smooth_q_q[1]);
  // the four low bits are rounded off, and the sum of 16 keeps the result in 12 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SMOOTH_W-1:0] smooth_i_round = smooth_i_sum + SMOOTH_HALF;
  wire signed [SMOOTH_W-1:0] smooth_q_round = smooth_q_sum + SMOOTH_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] in_i = smooth_on ? smooth_i_round[15:4] : fe_i;
  wire [11:0] in_q = smooth_on ? smooth_q_round[15:4] : fe_q;
  wire [31:0] smooth_delay = smooth_wide ? 32'd3 : smooth_on ? 32'd1 : 32'd0;
  wire [31:0] in_index = fe_index - smooth_delay;

  integer tap_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap_index = 0; tap_index < TAPS; tap_index = tap_index + 1) begin
        smooth_i_q[tap_index] <= 12'sd0;
        smooth_q_q[tap_index] <= 12'sd0;
      end
    end else if (fe_valid && corr_run) begin
      smooth_i_q[0] <= fe_i;
      smooth_q_q[0] <= fe_q;
      for (tap_index = 1; tap_index < TAPS; tap_index = tap_index + 1) begin
        smooth_i_q[tap_index] <= smooth_i_q[tap_index-1];
        smooth_q_q[tap_index] <= smooth_q_q[tap_index-1];
      end
    end
  end

  // SLOT SEQUENCE
  wire slot_start = fe_valid && corr_run;
  reg [SLOTS-1:1] slot_q;
  reg [DL_AW-1:0] wr_ptr_q;
  reg [CNT_W-1:0] fill_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q       <= {(SLOTS - 1) {1'b0}};
      wr_ptr_q     <= {DL_AW{1'b0}};
      fill_count_q <= {CNT_W{1'b0}};
    end else if (corr_clear) begin
      slot_q       <= {{(SLOTS - 2) {1'b0}}, slot_start};
      fill_count_q <= {{(CNT_W - 1) {1'b0}}, slot_start};
    end else begin
      slot_q <= {slot_q[SLOTS-2:1], slot_start};
      if (slot_q[SL_RD_OLDN]) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (slot_start && (fill_count_q != {CNT_W{1'b1}})) begin
        fill_count_q <= fill_count_q + 1'b1;
      end
    end
  end

  // DELAY-LINE PORT
  // A restart also cancels the read already registered for the port, so that
  // a sample arriving right after it stays within four accesses per slot.
  reg dl_en_q;
  reg dl_we_q;
  reg [DL_AW-1:0] dl_addr_q;
  reg [23:0] dl_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_en_q <= 1'b0;
      dl_we_q <= 1'b0;
    end else begin
      dl_en_q <= slot_start || (!corr_clear && (slot_q[SL_RD_NEW] || slot_q[SL_RD_OLD] || slot_q[SL_RD_OLDN]));
      dl_we_q <= slot_start;
    end
  end

  always @(posedge clk) begin
    if (slot_start) begin
      dl_addr_q  <= wr_ptr_q;
      dl_wdata_q <= {in_q, in_i};
    end else if (slot_q[SL_RD_NEW]) begin
      dl_addr_q <= wr_ptr_q - len_n;
    end else if (slot_q[SL_RD_OLD]) begin
      dl_addr_q <= wr_ptr_q - len_w;
    end else if (slot_q[SL_RD_OLDN]) begin
      dl_addr_q <= wr_ptr_q - len_w - len_n;
    end
  end

  // SAMPLE HOLD
  reg signed [11:0] sample_i_s0;
  reg signed [11:0] sample_q_s0;
  reg signed [11:0] sample_i_s1;
  reg signed [11:0] sample_q_s1;
  reg new_ok_s0;
  reg old_ok_s0;
  reg new_ok_s5;
  reg old_ok_s5;
  reg new_ok_s11;
  reg old_ok_s11;
  reg [31:0] index_s0;
  reg [31:0] index_s5;
  reg [31:0] index_s11;

  always @(posedge clk) begin
    if (slot_start) begin
      sample_i_s0 <= in_i;
      sample_q_s0 <= in_q;
      new_ok_s0   <= !corr_clear && (fill_count_q >= cnt_new_ok);
      old_ok_s0   <= !corr_clear && (fill_count_q >= cnt_old_ok);
      index_s0    <= in_index;
    end
    if (slot_q[1]) begin
      sample_i_s1 <= sample_i_s0;
      sample_q_s1 <= sample_q_s0;
    end
    if (slot_q[SL_CAP_A]) begin
      new_ok_s5 <= new_ok_s0;
      old_ok_s5 <= old_ok_s0;
      index_s5  <= index_s0;
    end
    if (slot_q[SL_OK]) begin
      new_ok_s11 <= new_ok_s5;
      old_ok_s11 <= old_ok_s5;
      index_s11  <= index_s5;
    end
  end

  // DELAY-LINE DATA
  reg signed [11:0] dl_new_i;
  reg signed [11:0] dl_new_q;
  reg signed [11:0] dl_old_i;
  reg signed [11:0] dl_old_q;
  reg signed [11:0] dl_oldn_i;
  reg signed [11:0] dl_oldn_q;

  always @(posedge clk) begin
    if (slot_q[SL_CAP_A]) begin
      dl_new_i <= fft_dl_rdata[11:0];
      dl_new_q <= fft_dl_rdata[23:12];
    end
    if (slot_q[SL_CAP_B]) begin
      dl_old_i <= fft_dl_rdata[11:0];
      dl_old_q <= fft_dl_rdata[23:12];
    end
    if (slot_q[SL_CAP_C]) begin
      dl_oldn_i <= fft_dl_rdata[11:0];
      dl_oldn_q <= fft_dl_rdata[23:12];
    end
  end

  // DIFFERENCES FOR THE ENERGY
  // |a|^2 + |b|^2 = |a - b|^2 + 2 Re(a conj(b)), so the window energy of both
  // correlated samples costs one squared magnitude per sample and its pair.
  reg signed [DIFF_W-1:0] diff_new_i;
  reg signed [DIFF_W-1:0] diff_new_q;
  reg signed [DIFF_W-1:0] diff_old_i;
  reg signed [DIFF_W-1:0] diff_old_q;

  always @(posedge clk) begin
    if (slot_q[SL_DIFF_NEW]) begin
      diff_new_i <= {sample_i_s1[11], sample_i_s1} - {dl_new_i[11], dl_new_i};
      diff_new_q <= {sample_q_s1[11], sample_q_s1} - {dl_new_q[11], dl_new_q};
    end
    if (slot_q[SL_DIFF_OLD]) begin
      diff_old_i <= {dl_old_i[11], dl_old_i} - {dl_oldn_i[11], dl_oldn_i};
      diff_old_q <= {dl_old_q[11], dl_old_q} - {dl_oldn_q[11], dl_oldn_q};
    end
  end

  // PRODUCTS, TWO MULTIPLIERS OVER SIX SLOTS
  reg signed [DIFF_W-1:0] mul_a_left;
  reg signed [DIFF_W-1:0] mul_a_right;
  reg signed [DIFF_W-1:0] mul_b_left;
  reg signed [DIFF_W-1:0] mul_b_right;
  reg signed [2*DIFF_W-1:0] mul_a_q;
  reg signed [2*DIFF_W-1:0] mul_b_q;
  reg signed [PROD_W-1:0] product_new_re;
  reg signed [PROD_W-1:0] product_new_im;
  reg signed [PROD_W-1:0] product_old_re;
  reg signed [PROD_W-1:0] product_old_im;
  reg [ENERGY_W-1:0] energy_new;
  reg [ENERGY_W-1:0] energy_old;

  // a sum of two squares stays below 2^26 and a correlation term below 2^24
  wire signed [ENERGY_W-1:0] mul_sum = mul_a_q + mul_b_q;
  wire signed [PROD_W-1:0] mul_diff = mul_a_q[PROD_W-1:0] - mul_b_q[PROD_W-1:0];
  wire mul_slot = slot_q[6] || slot_q[7] || slot_q[8] || slot_q[9] || slot_q[10] || slot_q[11];

  // SPECTRAL CENTROID OPERANDS
  localparam integer CENTROID_W = 48;
  localparam integer CENTROID_COUNT_W = 22;  // products summed, at most
  reg signed [11:0] cen_cur_i_q;
  reg signed [11:0] cen_cur_q_q;
  reg signed [11:0] cen_prev_i_q;
  reg signed [11:0] cen_prev_q_q;
  reg cen_part_q;  // 0 real part, 1 imaginary part
  reg cen_take_q;
  reg cen_take_im_q;
  reg [CENTROID_COUNT_W-1:0] cen_count_q;
  wire cen_slot = slot_q[SL_CENTROID] && !mul_slot && centroid_run &&
      (cen_count_q != {CENTROID_COUNT_W{1'b1}});

  // r[n] * conj(r[n-N]), r[n-W] * conj(r[n-W-N]), then both squared differences
  always @* begin
    mul_a_left  = {sample_i_s1[11], sample_i_s1};
    mul_a_right = {dl_new_i[11], dl_new_i};
    mul_b_left  = {sample_q_s1[11], sample_q_s1};
    mul_b_right = {dl_new_q[11], dl_new_q};
    if (slot_q[7]) begin
      mul_a_left  = {sample_q_s1[11], sample_q_s1};
      mul_a_right = {dl_new_i[11], dl_new_i};
      mul_b_left  = {sample_i_s1[11], sample_i_s1};
      mul_b_right = {dl_new_q[11], dl_new_q};
    end else if (slot_q[8]) begin
      mul_a_left  = {dl_old_i[11], dl_old_i};
      mul_a_right = {dl_oldn_i[11], dl_oldn_i};
      mul_b_left  = {dl_old_q[11], dl_old_q};
      mul_b_right = {dl_oldn_q[11], dl_oldn_q};
    end else if (slot_q[9]) begin
      mul_a_left  = {dl_old_q[11], dl_old_q};
      mul_a_right = {dl_oldn_i[11], dl_oldn_i};
      mul_b_left  = {dl_old_i[11], dl_old_i};
      mul_b_right = {dl_oldn_q[11], dl_oldn_q};
    end else if (slot_q[10]) begin
      mul_a_left  = diff_new_i;
      mul_a_right = diff_new_i;
      mul_b_left  = diff_new_q;
      mul_b_right = diff_new_q;
    end else if (slot_q[11]) begin
      mul_a_left  = diff_old_i;
      mul_a_right = diff_old_i;
      mul_b_left  = diff_old_q;
      mul_b_right = diff_old_q;
    end else if (cen_slot && !cen_part_q) begin
      mul_a_left  = {cen_cur_i_q[11], cen_cur_i_q};
      mul_a_right = {cen_prev_i_q[11], cen_prev_i_q};
      mul_b_left  = {cen_cur_q_q[11], cen_cur_q_q};
      mul_b_right = {cen_prev_q_q[11], cen_prev_q_q};
    end else if (cen_slot) begin
      mul_a_left  = {cen_cur_q_q[11], cen_cur_q_q};
      mul_a_right = {cen_prev_i_q[11], cen_prev_i_q};
      mul_b_left  = {cen_cur_i_q[11], cen_cur_i_q};
      mul_b_right = {cen_prev_q_q[11], cen_prev_q_q};
    end
  end

  always @(posedge clk) begin
    if (mul_slot || cen_slot) begin
      mul_a_q <= mul_a_left * mul_a_right;
      mul_b_q <= mul_b_left * mul_b_right;
    end
    if (slot_q[7]) begin
      product_new_re <= mul_sum[PROD_W-1:0];
    end
    if (slot_q[8]) begin
      product_new_im <= mul_diff;
    end
    if (slot_q[9]) begin
      product_old_re <= mul_sum[PROD_W-1:0];
    end
    if (slot_q[10]) begin
      product_old_im <= mul_diff;
    end
    if (slot_q[11]) begin
      energy_new <= mul_sum;
    end
    if (slot_q[12]) begin
      energy_old <= mul_sum;
    end
  end

  // SPECTRAL CENTROID
  // r[n] * conj(r[n-1]) summed over the acquisition has the angle of the
  // power-weighted mean frequency, which the clock offset turns into a phase
  // of the guard correlation. The products take only cycles that no sample
  // needs, and alternate pairs give the real and the imaginary part.
  reg signed [CENTROID_W-1:0] cen_re_q;
  reg signed [CENTROID_W-1:0] cen_im_q;

  always @(posedge clk) begin
    if (slot_q[2]) begin
      cen_cur_i_q  <= sample_i_s1;
      cen_cur_q_q  <= sample_q_s1;
      cen_prev_i_q <= cen_cur_i_q;
      cen_prev_q_q <= cen_cur_q_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_part_q  <= 1'b0;
      cen_take_q  <= 1'b0;
      cen_take_im_q <= 1'b0;
      cen_count_q <= {CENTROID_COUNT_W{1'b0}};
      cen_re_q    <= {CENTROID_W{1'b0}};
      cen_im_q    <= {CENTROID_W{1'b0}};
    end else if (centroid_clear) begin
      cen_part_q  <= 1'b0;
      cen_take_q  <= 1'b0;
      cen_take_im_q <= 1'b0;
      cen_count_q <= {CENTROID_COUNT_W{1'b0}};
      cen_re_q    <= {CENTROID_W{1'b0}};
      cen_im_q    <= {CENTROID_W{1'b0}};
    end else begin
      cen_take_q    <= cen_slot;
      cen_take_im_q <= cen_part_q;
      if (cen_slot) begin
        cen_part_q  <= !cen_part_q;
        cen_count_q <= cen_count_q + 1'b1;
      end
      if (cen_take_q && cen_take_im_q) begin
        cen_im_q <= cen_im_q + {{(CENTROID_W - PROD_W) {mul_diff[PROD_W-1]}}, mul_diff};
      end
      if (cen_take_q && !cen_take_im_q) begin
        cen_re_q <= cen_re_q + {{(CENTROID_W - ENERGY_W) {mul_sum[ENERGY_W-1]}}, mul_sum};
      end
    end
  end

  // RUNNING SUMS
  reg signed [SUM_W-1:0] sum_re_q;
  reg signed [SUM_W-1:0] sum_im_q;
  reg signed [SUM_W-1:0] sum_diff_q;
  wire signed [SUM_W-1:0] add_diff = new_ok_s11 ? {{(SUM_W - ENERGY_W) {1'b0}}, energy_new} : {SUM_W{1'b0}};
  wire signed [SUM_W-1:0] sub_diff = old_ok_s11 ? {{(SUM_W - ENERGY_W) {1'b0}}, energy_old} : {SUM_W{1'b0}};
  wire signed [SUM_W-1:0] add_re = new_ok_s11 ? {{(SUM_W - PROD_W) {product_new_re[PROD_W-1]}}, product_new_re} : {SUM_W{1'b0}};
  wire signed [SUM_W-1:0] add_im = new_ok_s11 ? {{(SUM_W - PROD_W) {product_new_im[PROD_W-1]}}, product_new_im} : {SUM_W{1'b0}};
  wire signed [SUM_W-1:0] sub_re = old_ok_s11 ? {{(SUM_W - PROD_W) {product_old_re[PROD_W-1]}}, product_old_re} : {SUM_W{1'b0}};
  wire signed [SUM_W-1:0] sub_im = old_ok_s11 ? {{(SUM_W - PROD_W) {product_old_im[PROD_W-1]}}, product_old_im} : {SUM_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q   <= {SUM_W{1'b0}};
      sum_im_q   <= {SUM_W{1'b0}};
      sum_diff_q <= {SUM_W{1'b0}};
    end else if (corr_clear) begin
      sum_re_q   <= {SUM_W{1'b0}};
      sum_im_q   <= {SUM_W{1'b0}};
      sum_diff_q <= {SUM_W{1'b0}};
    end else if (slot_q[SL_SUM]) begin
      sum_re_q   <= sum_re_q + add_re - sub_re;
      sum_im_q   <= sum_im_q + add_im - sub_im;
      sum_diff_q <= sum_diff_q + add_diff - sub_diff;
    end
  end

  // SATURATING SCALING
  localparam signed [SUM_W-1:0] SAT_HI = (40'sd1 <<< (CORDIC_W - 1)) - 40'sd1;
  localparam signed [SUM_W-1:0] SAT_LO = -(40'sd1 <<< (CORDIC_W - 1));

  localparam signed [SUM_W-1:0] HALF_HI = (40'sd1 <<< CORDIC_W) - 40'sd2;
  localparam signed [SUM_W-1:0] HALF_LO = -(40'sd1 <<< CORDIC_W) - 40'sd1;

  // The sum is rounded to nearest, because the half-unit bias of a floor turns
  // the phase of small peaks. The increment is on the bits that are kept.
  function signed [CORDIC_W-1:0] scale_sat;
    input signed [SUM_W-1:0] value;
    input [4:0] shift;
    reg signed [SUM_W-1:0] halves;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [CORDIC_W:0] rounded;  // the half is dropped
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      halves  = value >>> (shift - 5'd1);
      rounded = halves[CORDIC_W:0] + 1'b1;
      if (halves > HALF_HI) begin
        scale_sat = SAT_HI[CORDIC_W-1:0];
      end else if (halves < HALF_LO) begin
        scale_sat = SAT_LO[CORDIC_W-1:0];
      end else begin
        scale_sat = rounded[CORDIC_W:1];
      end
    end
  endfunction

  reg signed [CORDIC_W-1:0] scaled_re_q;
  reg signed [CORDIC_W-1:0] scaled_im_q;
  reg [HALF_W-1:0] scaled_half_q;

  // half the energy of both windows, on the scale of the correlation
  wire signed [SUM_W-1:0] energy_sum = sum_diff_q + {sum_re_q[SUM_W-2:0], 1'b0};
  wire signed [SUM_W-1:0] energy_half = energy_sum >>> (scale_shift + 5'd1);  // below 2^17
  // a 12-bit corner past the front end's range would wrap the word
  wire energy_over = |energy_half[SUM_W-2:HALF_W];

  always @(posedge clk) begin
    if (slot_q[SL_SCALE]) begin
      scaled_re_q   <= scale_sat(sum_re_q, scale_shift);
      scaled_im_q   <= scale_sat(sum_im_q, scale_shift);
      if (energy_half[SUM_W-1]) begin
        scaled_half_q <= {HALF_W{1'b0}};
      end else if (energy_over) begin
        scaled_half_q <= {HALF_W{1'b1}};
      end else begin
        scaled_half_q <= energy_half[HALF_W-1:0];
      end
    end
  end

  // MAGNITUDE AND PHASE
  // A vector from the controller takes the first cycle that no sample needs.
  // The CORDIC is fully pipelined, so its result comes out between samples.
  reg angle_pending_q;
  reg signed [CORDIC_W-1:0] angle_re_q;
  reg signed [CORDIC_W-1:0] angle_im_q;
  wire angle_issue = angle_pending_q && !slot_q[SL_CORDIC];
  wire cordic_in_valid = slot_q[SL_CORDIC] || angle_issue;
  wire signed [CORDIC_W-1:0] cordic_in_x = slot_q[SL_CORDIC] ? scaled_re_q : angle_re_q;
  wire signed [CORDIC_W-1:0] cordic_in_y = slot_q[SL_CORDIC] ? scaled_im_q : angle_im_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_pending_q <= 1'b0;
    end else if (angle_start) begin
      angle_pending_q <= 1'b1;
    end else if (angle_issue) begin
      angle_pending_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (angle_start) begin
      angle_re_q <= angle_re;
      angle_im_q <= angle_im;
    end
  end

  wire cordic_out_valid;
  wire signed [CORDIC_W:0] cordic_mag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CORDIC_W:0] cordic_rest;  // vectoring leaves y near zero
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ANGLE_W-1:0] cordic_angle;

  dln_cordic #(
      .WIDTH    (CORDIC_W),
      .ANGLE_W  (ANGLE_W),
      .ITER     (CORDIC_ITER),
      .PER_STAGE(CORDIC_PER_STAGE),
      .VECTORING(1),
      .GAIN_COMP(0)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_in_valid),
      .in_x     (cordic_in_x),
      .in_y     (cordic_in_y),
      .in_angle ({ANGLE_W{1'b0}}),
      .out_valid(cordic_out_valid),
      .out_x    (cordic_mag),
      .out_y    (cordic_rest),
      .out_angle(cordic_angle)
  );

  // ENERGY AND CORRELATION ALONGSIDE THE CORDIC
  reg [HALF_W-1:0] half_pipe_q[0:CORDIC_LAT-1];
  reg signed [CORDIC_W-1:0] re_pipe_q[0:CORDIC_LAT-1];
  reg signed [CORDIC_W-1:0] im_pipe_q[0:CORDIC_LAT-1];
  reg [CORDIC_LAT-1:0] tag_pipe_q;  // the controller's vector
  integer pipe_index;

  always @(posedge clk) begin
    half_pipe_q[0] <= scaled_half_q;
    re_pipe_q[0]   <= scaled_re_q;
    im_pipe_q[0]   <= scaled_im_q;
    for (pipe_index = 1; pipe_index < CORDIC_LAT; pipe_index = pipe_index + 1) begin
      half_pipe_q[pipe_index] <= half_pipe_q[pipe_index-1];
      re_pipe_q[pipe_index]   <= re_pipe_q[pipe_index-1];
      im_pipe_q[pipe_index]   <= im_pipe_q[pipe_index-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pipe_q <= {CORDIC_LAT{1'b0}};
    end else begin
      tag_pipe_q <= {tag_pipe_q[CORDIC_LAT-2:0], angle_issue};
    end
  end

  wire tag_out = tag_pipe_q[CORDIC_LAT-1];
  wire sample_out = cordic_out_valid && !tag_out;

  // SAMPLE INDEX RING
  // Samples stay in flight for longer than one sample slot, so their indices
  // wait in a ring that the CORDIC outputs read in order.
  reg [31:0] ring_index_q[0:RING-1];
  reg [RING-1:0] ring_warm_q;
  reg [RING_AW-1:0] ring_wr_q;
  reg [RING_AW-1:0] ring_rd_q;
  reg [FLUSH_W-1:0] flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q <= {RING_AW{1'b0}};
      ring_rd_q <= {RING_AW{1'b0}};
      flush_q   <= {FLUSH_W{1'b0}};
    end else if (corr_clear) begin
      ring_wr_q <= {{(RING_AW - 1) {1'b0}}, slot_start};
      ring_rd_q <= {RING_AW{1'b0}};
      flush_q   <= FLUSH_CYCLES;
    end else begin
      if (slot_start) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      if (flush_q != 0) begin
        flush_q <= flush_q - 1'b1;
      end else if (sample_out) begin
        ring_rd_q <= ring_rd_q + 1'b1;
      end
    end
  end

  // a restart keeps its sample, which goes to the first entry
  wire [RING_AW-1:0] ring_wr_addr = corr_clear ? {RING_AW{1'b0}} : ring_wr_q;

  always @(posedge clk) begin
    if (slot_start) begin
      ring_index_q[ring_wr_addr] <= in_index;
      ring_warm_q[ring_wr_addr]  <= !corr_clear && (fill_count_q >= cnt_warm);
    end
  end

  wire out_valid = sample_out && (flush_q == 0);
  wire [31:0] out_index = ring_index_q[ring_rd_q];
  wire out_warm = ring_warm_q[ring_rd_q];
  wire [MAG_W-1:0] out_mag = cordic_mag[CORDIC_W] ? {MAG_W{1'b0}} : cordic_mag[MAG_W-1:0];

  wire [HALF_W-1:0] out_half = half_pipe_q[CORDIC_LAT-1];
  wire signed [CORDIC_W-1:0] out_re = re_pipe_q[CORDIC_LAT-1];
  wire signed [CORDIC_W-1:0] out_im = im_pipe_q[CORDIC_LAT-1];

  // ENERGY-NORMALISED PLATEAU TEST
  // The magnitude carries the vectoring gain of 1.647, so comparing it with
  // half the energy marks the samples whose normalised correlation is above
  // 0.61. Edges found this way do not move with the signal level. A short
  // window crosses 0.61 on random data every few tens of samples, so a region
  // also needs one sample above 0.9 (1.484 times half the energy).
  wire [HALF_W+1:0] coherent_level = {2'b00, out_half} + {3'b000, out_half[HALF_W-1:1]} -
      {8'd0, out_half[HALF_W-1:6]};
  // A window of 2,048 samples or more is a single triangle whose top is lower
  // than the plateau of a short window, because before the rate word is
  // loaded the clock offset moves the copy by up to a sample and a long echo
  // takes more. Its regions start at 0.46, which random data does not reach
  // over such a window.
  wire window_broad = (corr_window >= BROAD_WINDOW);
  wire [HALF_W-1:0] above_level = window_broad ? (out_half - {2'b00, out_half[HALF_W-1:2]}) : out_half;
  wire norm_above = ({1'b0, out_mag} > above_level);
  wire norm_coherent = ({3'b000, out_mag} > coherent_level);

  // PRECISE MAXIMUM OVER EACH PLATEAU REGION
  // A region opens only after a warm sample below the threshold. The sums
  // warm up after every restart, and a plateau already under way would give
  // a region cut short at its start, whose middle is hundreds of samples late.
  reg peak_above_q;
  reg [31:0] peak_rise_q;
  reg [31:0] peak_last_q;
  reg [31:0] peak_max_index_q;
  reg [31:0] peak_max_last_q;  // last sample at the largest magnitude
  reg [MAG_W-1:0] peak_max_q;
  reg [BELOW_W-1:0] peak_below_q;
  reg peak_coherent_q;
  reg peak_level_q;  // a sample above the threshold has cleared the level
  reg peak_armed_q;  // a warm sample below the threshold has been seen
  reg peak_out_q;
  reg [31:0] peak_out_index_q;
  reg [31:0] peak_out_mid_q;
  reg [MAG_W-1:0] peak_out_level_q;

  // A symbol peak also needs a sample above the threshold whose magnitude
  // clears 0.81 times its own half energy plus a floor, so near-silent input
  // gives none. The level is taken from that sample and not from an average
  // over time, because a symbol after a stronger one has both windows in it
  // only at its plateau, and any average there still holds the stronger
  // energy. Samples below the threshold are left out, since the next symbol's
  // energy entering the window can lift the magnitude without correlation.
  // From a window of 32 samples random data rarely crosses 0.61, and a
  // channel whose echoes fill the guard keeps its peaks below 0.9, so only a
  // shorter window needs the coherent sample.
  wire [LEVEL_W-1:0] accept_level = {2'b00, out_half} - {5'b00000, out_half[HALF_W-1:3]} -
      {6'b000000, out_half[HALF_W-1:4]} + LEVEL_FLOOR;
  wire norm_level = norm_above && ({3'b000, out_mag} > accept_level);
  wire window_long = (corr_window >= LONG_WINDOW);
  // The data can pull the top of a long window's peak below the threshold for
  // a few samples, which would split it into an early region reported as the
  // symbol and the real top, so a region closes only after W / 32 samples
  // below the threshold, and at least four.
  wire [14:0] window_gap = corr_window >> 5;
  wire [BELOW_W-1:0] below_last = (window_gap > {6'd0, BELOW_LAST}) ?
      window_gap[BELOW_W-1:0] - 9'd1 : BELOW_LAST;
  wire peak_strong = (peak_coherent_q || window_long) && peak_level_q;
  // the sample index wraps, so the middle is taken from the region length
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] peak_span = peak_last_q - peak_rise_q;  // halved
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] peak_mid = peak_rise_q + {1'b0, peak_span[31:1]};
  // The top of a correlation over hundreds of samples is nearly flat for tens
  // of samples, so the first sample at the maximum would follow the data. The
  // peak is placed half way between the first and the last sample that reach it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] peak_max_spread = peak_max_last_q - peak_max_index_q;  // halved
  /* verilator lint_on UNUSEDSIGNAL */
  wire peak_open = out_valid && out_warm && !peak_above_q && norm_above && peak_armed_q;
  wire peak_close = out_valid && out_warm && peak_above_q && !norm_above && (peak_below_q >= below_last);

  // BEST MATCH FOR THE FRACTION
  // The window whose samples best match their copies has the largest |S| - E/2,
  // which is at most 0. With the CORDIC gain that is the magnitude less 1.64
  // times half the energy. Unlike the largest magnitude, it does not follow
  // the energy of the data moving through the window, and a noise crossing of
  // more energy than the plateau scores low.
  wire [HALF_W+1:0] match_level = {2'b00, out_half} + {3'b000, out_half[HALF_W-1:1]} +
      {5'b00000, out_half[HALF_W-1:3]} + {8'd0, out_half[HALF_W-1:6]};
  wire signed [HALF_W+2:0] match_score = $signed({4'b0000, out_mag}) - $signed({1'b0, match_level});
  reg signed [HALF_W+2:0] match_score_q;
  reg [31:0] match_index_q;
  reg signed [CORDIC_W-1:0] match_re_q;
  reg signed [CORDIC_W-1:0] match_im_q;
  reg match_tight_q;  // normalised correlation above 0.85
  wire [HALF_W+1:0] tight_level = {2'b00, out_half} + {4'b0000, out_half[HALF_W-1:2]} +
      {5'b00000, out_half[HALF_W-1:3]} + {7'd0, out_half[HALF_W-1:5]};
  wire match_take = peak_open ||
      (out_valid && out_warm && peak_above_q && norm_above && (match_score > match_score_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_above_q     <= 1'b0;
      peak_rise_q      <= 32'd0;
      peak_last_q      <= 32'd0;
      peak_max_index_q <= 32'd0;
      peak_max_last_q  <= 32'd0;
      peak_max_q       <= {MAG_W{1'b0}};
      peak_below_q     <= {BELOW_W{1'b0}};
      peak_coherent_q  <= 1'b0;
      peak_level_q     <= 1'b0;
      peak_armed_q     <= 1'b0;
      peak_out_q       <= 1'b0;
      peak_out_index_q <= 32'd0;
      peak_out_mid_q   <= 32'd0;
      peak_out_level_q <= {MAG_W{1'b0}};
      match_score_q    <= {(HALF_W + 3) {1'b0}};
      match_index_q    <= 32'd0;
      match_re_q       <= {CORDIC_W{1'b0}};
      match_im_q       <= {CORDIC_W{1'b0}};
      match_tight_q    <= 1'b0;
    end else if (corr_clear) begin
      peak_above_q <= 1'b0;
      peak_armed_q <= 1'b0;
      peak_out_q   <= 1'b0;
    end else begin
      peak_out_q <= 1'b0;
      if (out_valid && out_warm && !norm_above) begin
        peak_armed_q <= 1'b1;
      end
      if (match_take) begin
        match_score_q <= match_score;
        match_index_q <= out_index;
        match_re_q    <= out_re;
        match_im_q    <= out_im;
        match_tight_q <= ({3'b000, out_mag} > tight_level);
      end
      if (out_valid && out_warm) begin
        if (!peak_above_q) begin
          if (peak_open) begin
            peak_above_q     <= 1'b1;
            peak_rise_q      <= out_index;
            peak_last_q      <= out_index;
            peak_max_index_q <= out_index;
            peak_max_last_q  <= out_index;
            peak_max_q       <= out_mag;
            peak_below_q     <= {BELOW_W{1'b0}};
            peak_coherent_q  <= norm_coherent;
            peak_level_q     <= norm_level;
          end
        end else begin
          if (out_mag == peak_max_q) begin
            peak_max_last_q <= out_index;
          end
          if (out_mag > peak_max_q) begin
            peak_max_q       <= out_mag;
            peak_max_index_q <= out_index;
            peak_max_last_q  <= out_index;
          end
          if (norm_coherent) begin
            peak_coherent_q <= 1'b1;
          end
          if (norm_level) begin
            peak_level_q <= 1'b1;
          end
          if (norm_above) begin
            peak_below_q <= {BELOW_W{1'b0}};
            peak_last_q  <= out_index;
          end else begin
            peak_below_q <= peak_below_q + 1'b1;
          end
          if (peak_close) begin
            peak_above_q     <= 1'b0;
            peak_out_q       <= peak_strong;
            peak_out_index_q <= peak_max_index_q + {1'b0, peak_max_spread[31:1]};
            peak_out_mid_q   <= peak_mid;
            peak_out_level_q <= peak_max_q;
          end
        end
      end
    end
  end

  // LAST HALF OF THE BEST WINDOW
  // The echoes of the previous symbol reach into the first part of the guard,
  // and there the pilots, which repeat from symbol to symbol, give products of
  // a fixed phase that do not average out. A best match whose normalised
  // correlation is above 0.85 therefore gives the fraction from the newest
  // half of its window. Below that the copy is decorrelated, mostly by the
  // clock offset before the rate word is loaded, and the whole window averages
  // more of that noise. The newest half are the products that leave the
  // window between W/2 and W samples after the match, so they are summed from
  // the outgoing ones and need no store. A better match restarts the sum. The
  // CORDIC gives a match at most two samples after its own, and the first
  // product taken leaves the window at least five samples after it.
  wire [DL_AW-1:0] tail_skip = len_w - (len_w >> 1);
  wire [31:0] tail_distance = index_s11 - match_index_q;
  wire tail_in = (tail_distance[31:DL_AW] == 0) && (tail_distance[DL_AW-1:0] > tail_skip) &&
      (tail_distance[DL_AW-1:0] <= len_w);
  wire tail_end = (tail_distance[31:DL_AW] == 0) && (tail_distance[DL_AW-1:0] == len_w);
  wire [4:0] tail_shift = scale_shift - 5'd1;  // half the products
  reg signed [SUM_W-1:0] tail_re_q;
  reg signed [SUM_W-1:0] tail_im_q;
  reg tail_run_q;
  reg tail_full_q;
  reg tail_report_q;  // its region was reported as a symbol peak
  reg frac_out_q;
  reg signed [CORDIC_W-1:0] frac_re_q;
  reg signed [CORDIC_W-1:0] frac_im_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_run_q    <= 1'b0;
      tail_full_q   <= 1'b0;
      tail_report_q <= 1'b0;
      frac_out_q    <= 1'b0;
      tail_re_q     <= {SUM_W{1'b0}};
      tail_im_q     <= {SUM_W{1'b0}};
    end else if (corr_clear) begin
      tail_run_q    <= 1'b0;
      tail_full_q   <= 1'b0;
      tail_report_q <= 1'b0;
      frac_out_q    <= 1'b0;
    end else begin
      frac_out_q <= 1'b0;
      if (match_take) begin
        tail_run_q    <= 1'b1;
        tail_full_q   <= 1'b0;
        tail_report_q <= 1'b0;
        tail_re_q     <= {SUM_W{1'b0}};
        tail_im_q     <= {SUM_W{1'b0}};
      end else begin
        if (slot_q[SL_SUM] && tail_run_q && !tail_full_q && tail_in) begin
          tail_re_q   <= tail_re_q + sub_re;
          tail_im_q   <= tail_im_q + sub_im;
          tail_full_q <= tail_end;
        end
        if (peak_close && peak_strong) begin
          tail_report_q <= 1'b1;
        end else if (peak_close) begin
          tail_run_q <= 1'b0;
        end
        if (tail_report_q && tail_full_q) begin
          frac_out_q    <= 1'b1;
          tail_report_q <= 1'b0;
          tail_run_q    <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tail_report_q && tail_full_q) begin
      frac_re_q <= match_tight_q ? scale_sat(tail_re_q, tail_shift) : match_re_q;
      frac_im_q <= match_tight_q ? scale_sat(tail_im_q, tail_shift) : match_im_q;
    end
  end

  // OUTPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] dl_addr_wide = {{(32 - DL_AW) {1'b0}}, dl_addr_q};
  /* verilator lint_on UNUSEDSIGNAL */

  assign gi_dl_en        = dl_en_q && (dl_we_q || !corr_clear);
  assign gi_dl_we        = dl_we_q;
  assign gi_dl_addr      = dl_addr_wide[15:0];
  assign gi_dl_wdata     = dl_wdata_q;
  assign corr_peak       = peak_out_q;
  assign corr_peak_index = peak_out_index_q;
  assign corr_mid_index  = peak_out_mid_q;
  assign corr_peak_level = peak_out_level_q;
  assign corr_frac       = frac_out_q;
  assign corr_frac_re    = frac_re_q;
  assign corr_frac_im    = frac_im_q;
  assign centroid_re     = cen_re_q;
  assign centroid_im     = cen_im_q;
  assign angle_done      = tag_out;
  assign angle_value     = cordic_angle;

endmodule
