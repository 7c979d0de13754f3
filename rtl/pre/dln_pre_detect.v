// Preamble metric, adaptive threshold and gradient peak search.
module dln_pre_detect #(
    parameter integer ACC_W    = 24,
    parameter integer METRIC_W = 24,
    parameter integer ANGLE_W  = 16,
    parameter integer LEN_W    = 11
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    restart,
    input  wire        [      4:0] cfg_shift,
    input  wire        [      7:0] cfg_factor,
    input  wire        [     15:0] cfg_floor,
    input  wire        [      9:0] cfg_timeout,
    input  wire        [LEN_W-1:0] len_b,
    input  wire        [LEN_W-1:0] len_c,
    input  wire                    vector_b,
    input  wire                    vector_c,
    input  wire signed [ACC_W-1:0] sum_b_re,
    input  wire signed [ACC_W-1:0] sum_b_im,
    input  wire signed [ACC_W-1:0] sum_c_re,
    input  wire signed [ACC_W-1:0] sum_c_im,
    input  wire        [ACC_W-1:0] energy_b,
    input  wire        [ACC_W-1:0] energy_c,
    input  wire                    result_b,
    input  wire                    result_c,
    input  wire                    step,
    input  wire                    step_go,
    input  wire        [     31:0] step_index,
    output reg                     peak,
    output reg         [     31:0] peak_index,
    output reg         [     31:0] peak_frac
);

  // shared include files define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "dln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer METRIC_SHIFT = 4;
  localparam integer VEC_ITER = 16;
  localparam integer VEC_PER_STAGE = 3;
  localparam integer QUEUE_W = METRIC_W + 2 * ACC_W + ANGLE_W + 3;
  localparam integer QUEUE_DEPTH = 8;
  localparam integer AVG_FRAC = 24;
  localparam integer AVG_W = METRIC_W + AVG_FRAC;
  localparam integer THR_IN_W = 18;
  localparam integer THR_W = THR_IN_W + 8;
  localparam integer FRAC_SHIFT = 22 - ANGLE_W;  // one 1K carrier is 2^22
  localparam [31:0] PEAK_TO_START = DLN_PRE_LEN - 1;  // the metric peaks on the last sample of B
  localparam [31:0] BLOCK_LEN = DLN_PRE_LEN;
  localparam [THR_IN_W-1:0] AVG_CLAMP = {THR_IN_W{1'b1}};

  localparam ST_IDLE = 1'b0;
  localparam ST_SEARCH = 1'b1;

  // MAGNITUDE AND PHASE OF BOTH BRANCHES
  // One vectoring CORDIC takes S_B and S_C two cycles apart. The phase difference is the
  // angle of S_B * conj(S_C), which turns once per 1K carrier of offset.
  wire                      det_vec_valid;
  wire signed [  ACC_W-1:0] det_vec_mag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  ACC_W-1:0] det_vec_rest;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ANGLE_W-1:0] det_vec_angle;

  dln_cordic #(
      .WIDTH    (ACC_W),
      .ANGLE_W  (ANGLE_W),
      .ITER     (VEC_ITER),
      .PER_STAGE(VEC_PER_STAGE),
      .VECTORING(1),
      .GAIN_COMP(1)
  ) u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_b || vector_c),
      .in_x     (vector_c ? sum_c_re : sum_b_re),
      .in_y     (vector_c ? sum_c_im : sum_b_im),
      .in_angle ({ANGLE_W{1'b0}}),
      .out_valid(det_vec_valid),
      .out_x    (det_vec_mag),
      .out_y    (det_vec_rest),
      .out_angle(det_vec_angle)
  );

  // ALIGNED PRODUCTS
  // A branch is aligned when its running sum's magnitude exceeds half the sum of its
  // products' magnitudes. At a preamble's peak every product of both branches is
  // correlated and they add in phase. Unrelated products (data, noise or silence) reach
  // about 0.9 over the square root of their count, under 0.12 for the 64 products of the
  // shortest branch. C starts to fill 1,024 samples after B, so when data follows silence
  // B is already full of unrelated products whenever C holds any.
  // A quarter of the sum is reached once a quarter of the products are correlated, which
  // unrelated products of a branch of 512 or more never come near.
  reg                det_aligned_b_q;
  reg                det_quarter_b_q;
  reg  [  ACC_W-1:0] det_mag_b_q;
  reg  [ANGLE_W-1:0] det_angle_b_q;
  wire               det_aligned_b = ({det_vec_mag, 1'b0} > {1'b0, energy_b});
  wire               det_aligned_c = ({det_vec_mag, 1'b0} > {1'b0, energy_c});
  wire               det_quarter_b = ({det_vec_mag, 2'b00} > {2'b00, energy_b});
  wire               det_quarter_c = ({det_vec_mag, 2'b00} > {2'b00, energy_c});

  always @(posedge clk) begin
    if (result_b) begin
      det_aligned_b_q <= det_aligned_b;
      det_quarter_b_q <= det_quarter_b;
      det_mag_b_q     <= det_vec_mag;
      det_angle_b_q   <= det_vec_angle;
    end
  end

  // longer and shorter branch (C is the longer one when Lc equals Lb)
  wire det_long_is_b = (len_b > len_c);
  wire det_short_aligned_new = det_long_is_b ? det_aligned_c : det_aligned_b_q;
  wire det_long_quarter_new = det_long_is_b ? det_quarter_b_q : det_quarter_c;

  // magnitude sum, scaled so that the PRE_THR floor sits in its 16-bit range
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W:0] det_mag_sum = {1'b0, det_mag_b_q} + {1'b0, det_vec_mag};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [METRIC_W-1:0] det_metric_new = {
    {(METRIC_W - ACC_W - 1 + METRIC_SHIFT) {1'b0}}, det_mag_sum[ACC_W:METRIC_SHIFT]
  };
  wire [ANGLE_W-1:0] det_angle_new = det_angle_b_q - det_vec_angle;

  // METRIC QUEUE
  // The search step runs at a fixed place in a later sample slot, so that its inputs do
  // not depend on the spacing of the samples.
  wire det_queue_push = result_c && det_vec_valid && !restart;
  wire det_queue_pop = step && step_go && !restart;
  /* verilator lint_off UNUSEDSIGNAL */
  wire det_queue_in_ready;
  wire det_queue_valid;
  wire [$clog2(QUEUE_DEPTH):0] det_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUEUE_W-1:0] det_queue_data;

  wire [QUEUE_W-1:0] det_queue_word = {
    det_long_quarter_new,
    det_short_aligned_new,
    det_aligned_b_q && det_aligned_c,
    det_angle_new,
    det_vec_mag,
    det_mag_b_q,
    det_metric_new
  };

  dln_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (restart),
      .in_valid  (det_queue_push),
      .in_ready  (det_queue_in_ready),
      .in_data   (det_queue_word),
      .out_valid (det_queue_valid),
      .out_ready (det_queue_pop),
      .out_data  (det_queue_data),
      .next_valid(),
      .next_data (),
      .count     (det_queue_count)
  );

  wire [METRIC_W-1:0] det_m = det_queue_data[METRIC_W-1:0];
  wire [ACC_W-1:0] det_mag_b = det_queue_data[METRIC_W+:ACC_W];
  wire [ACC_W-1:0] det_mag_c = det_queue_data[METRIC_W+ACC_W+:ACC_W];
  wire [ANGLE_W-1:0] det_angle = det_queue_data[QUEUE_W-4:METRIC_W+2*ACC_W];
  wire det_aligned = det_queue_data[QUEUE_W-3];
  wire det_short_aligned = det_queue_data[QUEUE_W-2];
  wire det_long_quarter = det_queue_data[QUEUE_W-1];

  // THRESHOLD
  // average x factor / 16 on the unit's third multiplier, registered between steps
  reg [AVG_W-1:0] det_avg_q;
  wire [METRIC_W-1:0] det_avg_int = det_avg_q[AVG_W-1:AVG_FRAC];
  wire [THR_IN_W-1:0] det_avg_sat = (det_avg_int > {{(METRIC_W - THR_IN_W) {1'b0}}, AVG_CLAMP})
                                  ? AVG_CLAMP : det_avg_int[THR_IN_W-1:0];
  reg [THR_W-1:0] det_thr_prod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_thr_prod_q <= {THR_W{1'b0}};
    end else begin
      det_thr_prod_q <= det_avg_sat * cfg_factor;
    end
  end

  wire [THR_W-1:0] det_thr_scaled = det_thr_prod_q >> 4;
  wire [THR_W-1:0] det_thr = (det_thr_scaled > {{(THR_W - 16) {1'b0}}, cfg_floor})
                           ? det_thr_scaled : {{(THR_W - 16) {1'b0}}, cfg_floor};

  // BRANCH SHARES
  // Both branches must carry their share of the threshold. After silence or weak noise the
  // threshold is the floor, and for about 1,000 samples before the correlated parts line
  // up the B branch sums products of unrelated preamble samples, at a level that grows
  // with the preamble's power, while the C branch still sees the silence. A branch of L
  // products passes when 64 times its magnitude exceeds the threshold times L, which a
  // preamble's branch reaches together with the metric whatever the split.
  // Threshold times L takes three bits of L a cycle, from the threshold two cycles after a
  // step, and is ready four cycles later, in time for the next step.
  localparam integer SHARE_W = THR_W + LEN_W;
  localparam integer DIGIT_W = 3;
  localparam integer DIGITS = (LEN_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer SHARE_SHIFT = 6;  // 1024 products over a metric scale of 16
  localparam integer DIGITS_W = $clog2(DIGITS + 1);
  localparam integer DIGITS_AFTER_FIRST_I = DIGITS - 1;
  localparam [DIGITS_W-1:0] DIGITS_AFTER_FIRST = DIGITS_AFTER_FIRST_I[DIGITS_W-1:0];

  function [SHARE_W-1:0] digit_product;
    input [SHARE_W-1:0] value;
    input [DIGIT_W-1:0] digit;
    begin
      digit_product = (digit[0] ? value : {SHARE_W{1'b0}})
                    + (digit[1] ? (value << 1) : {SHARE_W{1'b0}})
                    + (digit[2] ? (value << 2) : {SHARE_W{1'b0}});
    end
  endfunction

  reg  [               1:0] det_pop_d;
  reg  [       SHARE_W-1:0] det_share_thr_q;
  reg  [       SHARE_W-1:0] det_share_b_q;
  reg  [       SHARE_W-1:0] det_share_c_q;
  reg  [DIGIT_W*DIGITS-1:0] det_len_b_q;
  reg  [DIGIT_W*DIGITS-1:0] det_len_c_q;
  reg  [      DIGITS_W-1:0] det_digits_q;  // digits still to add
  wire                      det_share_start = det_pop_d[1];
  wire                      det_share_busy = (det_digits_q != 0);
  wire [       SHARE_W-1:0] det_thr_wide = {{LEN_W{1'b0}}, det_thr};
  wire [DIGIT_W*DIGITS-1:0] det_len_b_wide = {{(DIGIT_W * DIGITS - LEN_W) {1'b0}}, len_b};
  wire [DIGIT_W*DIGITS-1:0] det_len_c_wide = {{(DIGIT_W * DIGITS - LEN_W) {1'b0}}, len_c};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_pop_d       <= 2'b00;
      det_share_thr_q <= {SHARE_W{1'b0}};
      det_share_b_q   <= {SHARE_W{1'b0}};
      det_share_c_q   <= {SHARE_W{1'b0}};
      det_len_b_q     <= {(DIGIT_W * DIGITS) {1'b0}};
      det_len_c_q     <= {(DIGIT_W * DIGITS) {1'b0}};
      det_digits_q    <= {DIGITS_W{1'b0}};
    end else if (restart) begin
      det_pop_d       <= 2'b00;
      det_share_thr_q <= {SHARE_W{1'b0}};
      det_share_b_q   <= {SHARE_W{1'b0}};
      det_share_c_q   <= {SHARE_W{1'b0}};
      det_len_b_q     <= {(DIGIT_W * DIGITS) {1'b0}};
      det_len_c_q     <= {(DIGIT_W * DIGITS) {1'b0}};
      det_digits_q    <= {DIGITS_W{1'b0}};
    end else begin
      det_pop_d <= {det_pop_d[0], det_queue_pop};
      if (det_share_start) begin
        det_share_thr_q <= det_thr_wide << DIGIT_W;
        det_share_b_q   <= digit_product(det_thr_wide, det_len_b_wide[DIGIT_W-1:0]);
        det_share_c_q   <= digit_product(det_thr_wide, det_len_c_wide[DIGIT_W-1:0]);
        det_len_b_q     <= det_len_b_wide >> DIGIT_W;
        det_len_c_q     <= det_len_c_wide >> DIGIT_W;
        det_digits_q    <= DIGITS_AFTER_FIRST;
      end else if (det_share_busy) begin
        det_share_thr_q <= det_share_thr_q << DIGIT_W;
        det_share_b_q   <= det_share_b_q + digit_product(det_share_thr_q, det_len_b_q[DIGIT_W-1:0]);
        det_share_c_q   <= det_share_c_q + digit_product(det_share_thr_q, det_len_c_q[DIGIT_W-1:0]);
        det_len_b_q     <= det_len_b_q >> DIGIT_W;
        det_len_c_q     <= det_len_c_q >> DIGIT_W;
        det_digits_q    <= det_digits_q - 1'b1;
      end
    end
  end

  wire [SHARE_W-1:0] det_scaled_b = {
    {(SHARE_W - ACC_W - SHARE_SHIFT) {1'b0}}, det_mag_b, {SHARE_SHIFT{1'b0}}
  };
  wire [SHARE_W-1:0] det_scaled_c = {
    {(SHARE_W - ACC_W - SHARE_SHIFT) {1'b0}}, det_mag_c, {SHARE_SHIFT{1'b0}}
  };
  // While the metric stays over the threshold, the branches need no more than twice their
  // share at the step where it crossed. The forgotten mean climbs with the longer branch's
  // ramp, even at the slow rate below, and the shorter branch, which only ramps in its last
  // samples, would then miss its share by the spread of its own segment's power. Data after
  // silence stays far below twice the floor's share.
  // The shorter branch also passes on half its share while its products are aligned. Its
  // 64 to 512 samples can carry well under the preamble's mean power, and when the metric
  // crosses late the held bar is no lower than the share. Unrelated products are never
  // aligned, so this admits only a branch that is correlated.
  reg det_over_q;
  reg [SHARE_W-1:0] det_held_b_q;
  reg [SHARE_W-1:0] det_held_c_q;
  wire det_metric_over = ({{(THR_W - METRIC_W) {1'b0}}, det_m} > det_thr);
  wire det_over_half_b = (det_scaled_b > (det_share_b_q >> 1));
  wire det_over_half_c = (det_scaled_c > (det_share_c_q >> 1));
  wire det_half_b = !det_long_is_b && det_short_aligned && det_over_half_b;
  wire det_half_c = det_long_is_b && det_short_aligned && det_over_half_c;
  wire det_pass_b = (det_scaled_b > det_share_b_q) || (det_over_q && (det_scaled_b > det_held_b_q))
                  || det_half_b;
  wire det_pass_c = (det_scaled_c > det_share_c_q) || (det_over_q && (det_scaled_c > det_held_c_q))
                  || det_half_c;
  wire det_above = det_metric_over && det_pass_b && det_pass_c;

  // The average starts once the correlator windows have filled. Its forgetting shift then
  // grows with the number of steps, so that it begins as a running mean instead of
  // climbing from zero, and the search is armed when the shift reaches PRE_THR's or 10.
  localparam integer COUNT_W = 13;
  localparam [4:0] ARM_LEVEL = 5'd10;  // a running mean over 1024 steps is close enough
  localparam [COUNT_W-1:0] FILL_STEPS = DLN_PRE_LEN[COUNT_W-1:0];
  reg     [COUNT_W-1:0] det_count_q;
  wire                  det_count_done = (det_count_q == {COUNT_W{1'b1}});
  wire                  det_filled = (det_count_q >= FILL_STEPS);
  wire    [COUNT_W-1:0] det_warm_next = det_count_q - FILL_STEPS + 1'b1;
  reg     [        4:0] det_level;
  integer               bit_pos;

  always @* begin
    det_level = 5'd0;
    for (bit_pos = 0; bit_pos < COUNT_W; bit_pos = bit_pos + 1) begin
      if (det_warm_next[bit_pos]) det_level = bit_pos[4:0];
    end
  end

  wire [4:0] det_shift_next = (det_count_done || (cfg_shift < det_level)) ? cfg_shift : det_level;
  wire det_armed_next = det_filled && (det_count_done || (det_level >= cfg_shift)
                                       || (det_level >= ARM_LEVEL));

  // SLOW FORGETTING
  // Once the metric has stayed at or below the threshold for 1,024 steps, the mean forgets
  // at half rate for max(Lc, Lb) steps from the first step with the longer branch over half
  // its share and a quarter of its products aligned. At the full rate the mean of a
  // 960-sample ramp passes a third of its peak, so the threshold would meet the metric before
  // the shorter branch has ramped. The start does not wait for the metric to cross, or for
  // the full share, because either test is against a threshold that the ramp itself raises,
  // and with an uneven split or a preamble close behind the last one the ramp can then run
  // out a few percent under it. The alignment keeps the start off the unrelated products
  // that the longer branch sums before the preamble's parts line up, which pass half the
  // floor's share after silence. The quiet count is held until the start. A slower mean
  // also lets data after silence cross on B's unrelated products, and the aligned-products
  // test at the maximum is what drops such a search. The counters take the previous step's
  // compares, to stay off the compare path.
  localparam integer QUIET_STEPS_I = 1024;
  localparam [LEN_W-1:0] QUIET_STEPS = QUIET_STEPS_I[LEN_W-1:0];
  reg det_step_over_q;  // metric over the threshold at the last step
  reg [LEN_W-1:0] det_quiet_q;  // steps at or below the threshold, held at 1,024
  reg [LEN_W-1:0] det_slow_q;  // slow steps left
  wire det_quiet_done = (det_quiet_q == QUIET_STEPS);
  wire [LEN_W-1:0] det_len_max = det_long_is_b ? len_b : len_c;
  reg det_long_over_q;  // longer branch ramping at the last step
  wire det_long_over = det_long_quarter && (det_long_is_b ? det_over_half_b : det_over_half_c);
  wire det_slow_start = det_long_over_q && det_quiet_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_step_over_q <= 1'b0;
      det_long_over_q <= 1'b0;
      det_quiet_q     <= {LEN_W{1'b0}};
      det_slow_q      <= {LEN_W{1'b0}};
    end else if (restart) begin
      det_step_over_q <= 1'b0;
      det_long_over_q <= 1'b0;
      det_quiet_q     <= {LEN_W{1'b0}};
      det_slow_q      <= {LEN_W{1'b0}};
    end else if (det_queue_pop) begin
      det_step_over_q <= det_metric_over;
      det_long_over_q <= det_long_over;
      if (det_slow_start || (det_step_over_q && !det_quiet_done)) begin
        det_quiet_q <= {LEN_W{1'b0}};
      end else if (!det_quiet_done) begin
        det_quiet_q <= det_quiet_q + 1'b1;
      end
      if (det_slow_start) begin
        det_slow_q <= det_len_max;
      end else if (det_slow_q != 0) begin
        det_slow_q <= det_slow_q - 1'b1;
      end
    end
  end

  // Shift and arming follow the count one cycle late, to keep the level search out of the
  // average's path. Steps are at least six cycles apart, so a step always sees them settled.
  wire [5:0] det_shift_half = {1'b0, det_shift_next} + 6'd1;
  reg  [4:0] det_shift;
  reg        det_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_shift <= 5'd0;
      det_armed <= 1'b0;
    end else begin
      if (det_slow_q == 0) begin
        det_shift <= det_shift_next;
      end else if (det_shift_half[5]) begin
        det_shift <= 5'd31;
      end else begin
        det_shift <= det_shift_half[4:0];
      end
      det_armed <= det_armed_next;
    end
  end

  wire signed [AVG_W:0] det_avg_diff = $signed(
      {1'b0, det_m, {AVG_FRAC{1'b0}}}
  ) - $signed(
      {1'b0, det_avg_q}
  );
  // the average stays in range, so the step's sign bit is not needed after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AVG_W:0] det_avg_step = det_avg_diff >>> det_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  // PEAK SEARCH
  // After the rising edge over the threshold the maximum is followed until the metric
  // has fallen by a quarter, or stayed below it for half of Lc samples. Later edges are
  // ignored for one preamble length from the maximum, which covers a plateau. A fall of
  // an eighth can end the search early in the ramp, where a branch's correlated part
  // starts against its uncorrelated sum and the magnitude dips.
  // A quarter still does now and then, and the metric then climbs to the real peak
  // inside the blocked length, often with no new edge. A metric over four times the
  // reported maximum therefore starts a new search while blocked; a later echo of a
  // preamble would need to be 6 dB stronger than the first path to do so.
  reg det_state_q;
  reg det_above_q;
  reg [METRIC_W-1:0] det_max_q;
  reg [31:0] det_max_index_q;
  reg [ANGLE_W-1:0] det_max_angle_q;
  reg det_block_q;
  reg [31:0] det_block_index_q;
  reg [METRIC_W-1:0] det_block_max_q;
  reg [31:0] det_edge_index_q;
  reg det_from_edge_q;  // started at an edge, not by a stronger metric in the hold-off
  reg det_max_aligned_q;  // both branches aligned at the maximum
  reg [31:0] det_cross_index_q;  // where the metric alone last crossed the threshold

  wire det_edge = det_above && !det_above_q;
  wire [31:0] det_since_block = step_index - det_block_index_q;
  wire det_blocked = det_block_q && (det_since_block < BLOCK_LEN);
  wire det_stronger = det_blocked && det_above && ({2'b00, det_m} > {det_block_max_q, 2'b00});
  wire [31:0] det_since_max = step_index - det_max_index_q;
  wire det_fall = det_m < (det_max_q - (det_max_q >> 2));
  wire det_timeout = det_since_max >= {22'd0, cfg_timeout};
  // A preamble's metric climbs over most of Lc after it crosses the threshold, while a noise
  // excursion on the symbols peaks a few samples after its edge. A search whose maximum
  // comes within Lc/8 of the metric's own crossing is dropped without a peak or a block,
  // and the metric may start a new one at once. Lc/8 keeps a preamble that crosses a
  // threshold raised by earlier preambles late in its ramp. The rise is counted from the
  // metric, not from the edge, because the shorter branch of an uneven split reaches its
  // share only in its last few samples. A search restarted in the hold-off is kept, so
  // that a preamble behind an early report still counts as busy.
  // A search whose maximum has either branch unaligned is dropped too, but keeps the
  // crossing, so that a preamble whose search ended early in its ramp starts a new one at
  // once. This is what keeps data after silence from being reported.
  wire [31:0] det_rise = det_max_index_q - det_edge_index_q;
  wire det_short = det_from_edge_q && (det_rise < {24'd0, cfg_timeout[9:2]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_state_q       <= ST_IDLE;
      det_above_q       <= 1'b0;
      det_max_q         <= {METRIC_W{1'b0}};
      det_max_index_q   <= 32'd0;
      det_max_angle_q   <= {ANGLE_W{1'b0}};
      det_block_q       <= 1'b0;
      det_block_index_q <= 32'd0;
      det_block_max_q   <= {METRIC_W{1'b0}};
      det_edge_index_q  <= 32'd0;
      det_from_edge_q   <= 1'b0;
      det_max_aligned_q <= 1'b0;
      det_over_q        <= 1'b0;
      det_cross_index_q <= 32'd0;
      det_held_b_q      <= {SHARE_W{1'b0}};
      det_held_c_q      <= {SHARE_W{1'b0}};
      det_avg_q         <= {AVG_W{1'b0}};
      det_count_q       <= {COUNT_W{1'b0}};
      peak              <= 1'b0;
      peak_index        <= 32'd0;
      peak_frac         <= 32'd0;
    end else if (restart) begin
      det_state_q       <= ST_IDLE;
      det_above_q       <= 1'b0;
      det_max_q         <= {METRIC_W{1'b0}};
      det_max_index_q   <= 32'd0;
      det_max_angle_q   <= {ANGLE_W{1'b0}};
      det_block_q       <= 1'b0;
      det_block_index_q <= 32'd0;
      det_block_max_q   <= {METRIC_W{1'b0}};
      det_edge_index_q  <= 32'd0;
      det_from_edge_q   <= 1'b0;
      det_max_aligned_q <= 1'b0;
      det_over_q        <= 1'b0;
      det_cross_index_q <= 32'd0;
      det_held_b_q      <= {SHARE_W{1'b0}};
      det_held_c_q      <= {SHARE_W{1'b0}};
      det_avg_q         <= {AVG_W{1'b0}};
      det_count_q       <= {COUNT_W{1'b0}};
      peak              <= 1'b0;
    end else begin
      peak <= 1'b0;
      if (det_queue_pop) begin
        det_above_q <= det_above;
        det_over_q  <= det_metric_over;
        if (det_metric_over && !det_over_q) begin
          det_cross_index_q <= step_index;
          det_held_b_q      <= det_share_b_q << 1;
          det_held_c_q      <= det_share_c_q << 1;
        end
        if (det_filled) begin
          det_avg_q <= det_avg_q + det_avg_step[AVG_W-1:0];
        end
        if (!det_count_done) begin
          det_count_q <= det_count_q + 1'b1;
        end
        if (det_block_q && !det_blocked) begin
          det_block_q <= 1'b0;
        end
        case (det_state_q)
          ST_IDLE: begin
            if (det_armed && ((det_edge && !det_blocked) || det_stronger)) begin
              det_state_q       <= ST_SEARCH;
              det_max_q         <= det_m;
              det_max_index_q   <= step_index;
              det_max_angle_q   <= det_angle;
              det_max_aligned_q <= det_aligned;
              det_edge_index_q  <= det_over_q ? det_cross_index_q : step_index;
              det_from_edge_q   <= !det_blocked;
            end
          end
          default: begin
            if (det_m > det_max_q) begin
              det_max_q         <= det_m;
              det_max_index_q   <= step_index;
              det_max_angle_q   <= det_angle;
              det_max_aligned_q <= det_aligned;
            end else if ((det_fall || det_timeout) && det_short) begin
              det_state_q <= ST_IDLE;
              det_above_q <= 1'b0;
              det_over_q  <= 1'b0;
            end else if ((det_fall || det_timeout) && !det_max_aligned_q) begin
              det_state_q <= ST_IDLE;
              det_above_q <= 1'b0;
            end else if (det_fall || det_timeout) begin
              det_state_q <= ST_IDLE;
              det_block_q <= 1'b1;
              det_block_index_q <= det_max_index_q;
              det_block_max_q <= det_max_q;
              peak <= 1'b1;
              peak_index <= det_max_index_q - PEAK_TO_START;
              peak_frac <= {
                {(32 - ANGLE_W - FRAC_SHIFT) {det_max_angle_q[ANGLE_W-1]}},
                det_max_angle_q,
                {FRAC_SHIFT{1'b0}}
              };
            end
          end
        endcase
      end
    end
  end

endmodule
