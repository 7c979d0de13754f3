// Pair evaluation: angles of the correlation sums, slope and pilot error power
module dln_trk_eval #(
    parameter integer SUM_W   = 36,
    parameter integer POWER_W = 36
) (
    input wire clk,
    input wire rst_n,
    input wire clr,

    input wire                     pair_valid,
    input wire [4*2*SUM_W-1:0]     pair_z,
    input wire [            3:0]   pair_filled,
    input wire [    POWER_W-1:0]   pair_power_prev,
    input wire [    POWER_W-1:0]   pair_power_cur,
    input wire signed [       2:0] pair_exp_diff,
    input wire [            3:0]   pair_log2,

    output reg                      eval_valid,
    output reg signed [       15:0] eval_theta,  // turns x 2^16
    output reg signed [       17:0] eval_slope,  // turns x 2^16
    output reg                      eval_slope_ok,
    output reg [               3:0] eval_log2,
    output reg [       POWER_W+5:0] eval_error,
    output reg [       POWER_W+5:0] eval_quarter_error,  // with the quarter magnitudes, little of the slope
    output reg [       POWER_W+5:0] eval_reference
);

  localparam integer VEC_W = SUM_W + 2;
  localparam integer CORDIC_W = 20;
  localparam integer CORDIC_ITER = 18;
  localparam integer NORM_W = CORDIC_W - 2;  // normalized components stay below 2^18
  localparam integer SHIFT_W = 5;
  localparam integer WIDE_W = POWER_W + 6;
  localparam [2:0] VECTORS = 3'd5;  // Z, then the four quarters

  // VECTORS OF THE PAIR
  reg signed [VEC_W-1:0] vec_re_q[0:4];
  reg signed [VEC_W-1:0] vec_im_q[0:4];
  reg [3:0] ev_filled_q;
  reg [POWER_W-1:0] ev_power_prev_q;
  reg [POWER_W-1:0] ev_power_cur_q;
  reg signed [2:0] ev_exp_diff_q;
  reg [3:0] ev_log2_q;

  function automatic signed [VEC_W-1:0] widen;
    input [SUM_W-1:0] value;
    begin
      widen = {{(VEC_W - SUM_W) {value[SUM_W-1]}}, value};
    end
  endfunction

  wire signed [VEC_W-1:0] total_re = widen(pair_z[0*SUM_W+:SUM_W]) + widen(pair_z[2*SUM_W+:SUM_W]) +
      widen(pair_z[4*SUM_W+:SUM_W]) + widen(pair_z[6*SUM_W+:SUM_W]);
  wire signed [VEC_W-1:0] total_im = widen(pair_z[1*SUM_W+:SUM_W]) + widen(pair_z[3*SUM_W+:SUM_W]) +
      widen(pair_z[5*SUM_W+:SUM_W]) + widen(pair_z[7*SUM_W+:SUM_W]);

  // FEED CONTROL
  reg       feed_run_q;
  reg [2:0] feed_index_q;
  reg [2:0] take_index_q;
  wire      feed_last = feed_run_q && (feed_index_q == VECTORS - 3'd1);

  // N1 SELECT, N2 SHIFT COUNT, N3 NORMALIZE
  reg n1_valid_q;
  reg signed [VEC_W-1:0] n1_re_q;
  reg signed [VEC_W-1:0] n1_im_q;
  reg [VEC_W-1:0] n1_bound_q;
  reg n2_valid_q;
  reg signed [VEC_W-1:0] n2_re_q;
  reg signed [VEC_W-1:0] n2_im_q;
  reg [SHIFT_W-1:0] n2_shift_q;
  reg n3_valid_q;
  reg signed [CORDIC_W-1:0] n3_re_q;
  reg signed [CORDIC_W-1:0] n3_im_q;
  reg [2:0] n1_index_q;
  reg [2:0] n2_index_q;
  reg [SHIFT_W-1:0] shift_q[0:7];  // five used

  reg signed [VEC_W-1:0] feed_re;
  reg signed [VEC_W-1:0] feed_im;

  always @(*) begin
    case (feed_index_q)
      3'd0: begin
        feed_re = vec_re_q[0];
        feed_im = vec_im_q[0];
      end
      3'd1: begin
        feed_re = vec_re_q[1];
        feed_im = vec_im_q[1];
      end
      3'd2: begin
        feed_re = vec_re_q[2];
        feed_im = vec_im_q[2];
      end
      3'd3: begin
        feed_re = vec_re_q[3];
        feed_im = vec_im_q[3];
      end
      default: begin
        feed_re = vec_re_q[4];
        feed_im = vec_im_q[4];
      end
    endcase
  end
  wire [VEC_W-1:0] feed_abs_re = feed_re[VEC_W-1] ? -feed_re : feed_re;
  wire [VEC_W-1:0] feed_abs_im = feed_im[VEC_W-1] ? -feed_im : feed_im;

  // right shift that brings the bound below 2^NORM_W
  function automatic [SHIFT_W-1:0] norm_shift;
    input [VEC_W-1:0] bound;
    integer bit_i;
    begin
      norm_shift = {SHIFT_W{1'b0}};
      for (bit_i = NORM_W; bit_i < VEC_W; bit_i = bit_i + 1) begin
        if (bound[bit_i]) norm_shift = bit_i[SHIFT_W-1:0] - NORM_W[SHIFT_W-1:0] + 1'b1;
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [VEC_W-1:0] norm_re = n2_re_q >>> n2_shift_q;  // bounded by the shift
  wire signed [VEC_W-1:0] norm_im = n2_im_q >>> n2_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // CORDIC
  wire                       cordic_valid;
  wire signed [CORDIC_W-1:0] cordic_mag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CORDIC_W-1:0] cordic_rest;  // vectoring leaves y near zero
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [        15:0] cordic_angle;

  dln_cordic #(
      .WIDTH    (CORDIC_W),
      .ANGLE_W  (16),
      .ITER     (CORDIC_ITER),
      .PER_STAGE(2),
      .VECTORING(1),
      .GAIN_COMP(1)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (n3_valid_q),
      .in_x     (n3_re_q),
      .in_y     (n3_im_q),
      .in_angle (16'd0),
      .out_valid(cordic_valid),
      .out_x    (cordic_mag),
      .out_y    (cordic_rest),
      .out_angle(cordic_angle)
  );

  // RESULTS
  reg signed [15:0] angle_q[0:4];
  reg [CORDIC_W-1:0] mag_z_q;
  reg [SHIFT_W-1:0] mag_shift_q;
  reg [WIDE_W-1:0] mag_quarters_q;

  wire [WIDE_W-1:0] mag_scaled = {{(WIDE_W - CORDIC_W) {1'b0}}, cordic_mag} << shift_q[take_index_q];
  reg finish_q;

  wire signed [15:0] diff_01 = angle_q[2] - angle_q[1];
  wire signed [15:0] diff_12 = angle_q[3] - angle_q[2];
  wire signed [15:0] diff_23 = angle_q[4] - angle_q[3];
  wire signed [17:0] slope_sum = {{2{diff_01[15]}}, diff_01} + {{2{diff_12[15]}}, diff_12} +
      {{2{diff_23[15]}}, diff_23};

  // The quarter phases unwrapped along the slope and averaged give the phase
  // at the middle of the band. arg(Z) alone fails once the slope turns the
  // band by about a turn (50 ppm at 32K), because Z then nearly cancels.
  wire signed [18:0] centre_sum = ({{3{diff_01[15]}}, diff_01} <<< 1) + {{3{diff_01[15]}}, diff_01} +
      ({{3{diff_12[15]}}, diff_12} <<< 1) + {{3{diff_23[15]}}, diff_23};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [18:0] centre_step = centre_sum >>> 2;  // within 1.5 turns, wrapped below
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [15:0] centre_theta = angle_q[1] + centre_step[15:0];

  // powers and magnitude on the exponent of the earlier symbol
  wire [1:0] exp_up = ev_exp_diff_q[2] ? 2'd0 : ev_exp_diff_q[1:0];
  wire [1:0] exp_down = ev_exp_diff_q[2] ? (~ev_exp_diff_q[1:0] + 2'd1) : 2'd0;
  wire [WIDE_W-1:0] wide_prev = {6'd0, ev_power_prev_q} << {exp_down, 1'b0};
  wire [WIDE_W-1:0] wide_cur = {6'd0, ev_power_cur_q} << {exp_up, 1'b0};
  wire [WIDE_W-1:0] wide_mag = (({{(WIDE_W - CORDIC_W) {1'b0}}, mag_z_q} << mag_shift_q) <<
                                (exp_up | exp_down)) << 1;
  wire [WIDE_W-1:0] wide_ref = wide_prev + wide_cur;
  wire [WIDE_W-1:0] wide_err = (wide_ref > wide_mag) ? (wide_ref - wide_mag) : {WIDE_W{1'b0}};
  wire [WIDE_W-1:0] wide_quarters = (mag_quarters_q << (exp_up | exp_down)) << 1;
  wire [WIDE_W-1:0] wide_quarter_err = (wide_ref > wide_quarters) ? (wide_ref - wide_quarters) :
      {WIDE_W{1'b0}};

  integer vec_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_run_q   <= 1'b0;
      feed_index_q <= 3'd0;
      take_index_q <= 3'd0;
      n1_valid_q   <= 1'b0;
      n2_valid_q   <= 1'b0;
      n3_valid_q   <= 1'b0;
      finish_q     <= 1'b0;
      eval_valid   <= 1'b0;
    end else if (clr) begin
      feed_run_q   <= 1'b0;
      feed_index_q <= 3'd0;
      take_index_q <= 3'd0;
      n1_valid_q   <= 1'b0;
      n2_valid_q   <= 1'b0;
      n3_valid_q   <= 1'b0;
      finish_q     <= 1'b0;
      eval_valid   <= 1'b0;
    end else begin
      if (pair_valid) begin
        feed_run_q   <= 1'b1;
        feed_index_q <= 3'd0;
        take_index_q <= 3'd0;
      end else if (feed_last) begin
        feed_run_q <= 1'b0;
      end else if (feed_run_q) begin
        feed_index_q <= feed_index_q + 3'd1;
      end
      n1_valid_q <= feed_run_q;
      n2_valid_q <= n1_valid_q;
      n3_valid_q <= n2_valid_q;
      if (cordic_valid) begin
        take_index_q <= take_index_q + 3'd1;
      end
      finish_q   <= cordic_valid && (take_index_q == VECTORS - 3'd1);
      eval_valid <= finish_q;
    end
  end

  always @(posedge clk) begin
    if (pair_valid) begin
      vec_re_q[0] <= total_re;
      vec_im_q[0] <= total_im;
      for (vec_e = 0; vec_e < 4; vec_e = vec_e + 1) begin
        vec_re_q[vec_e+1] <= widen(pair_z[(2*vec_e)*SUM_W+:SUM_W]);
        vec_im_q[vec_e+1] <= widen(pair_z[(2*vec_e+1)*SUM_W+:SUM_W]);
      end
      ev_filled_q     <= pair_filled;
      ev_power_prev_q <= pair_power_prev;
      ev_power_cur_q  <= pair_power_cur;
      ev_exp_diff_q   <= pair_exp_diff;
      ev_log2_q       <= pair_log2;
    end
    n1_re_q    <= feed_re;
    n1_im_q    <= feed_im;
    n1_bound_q <= feed_abs_re | feed_abs_im;
    n1_index_q <= feed_index_q;
    n2_index_q <= n1_index_q;
    n2_re_q    <= n1_re_q;
    n2_im_q    <= n1_im_q;
    n2_shift_q <= norm_shift(n1_bound_q);
    n3_re_q    <= norm_re[CORDIC_W-1:0];
    n3_im_q    <= norm_im[CORDIC_W-1:0];
    if (n2_valid_q) begin
      shift_q[n2_index_q] <= n2_shift_q;
    end
    if (pair_valid) begin
      mag_quarters_q <= {WIDE_W{1'b0}};
    end else if (cordic_valid && (take_index_q != 3'd0)) begin
      mag_quarters_q <= mag_quarters_q + mag_scaled;
    end
    if (cordic_valid) begin
      angle_q[take_index_q] <= cordic_angle;
      if (take_index_q == 3'd0) begin
        mag_z_q     <= cordic_mag;
        mag_shift_q <= shift_q[0];
      end
    end
    if (finish_q) begin
      eval_theta     <= (&ev_filled_q) ? centre_theta : angle_q[0];
      eval_slope     <= slope_sum;
      eval_slope_ok  <= &ev_filled_q;
      eval_log2      <= ev_log2_q;
      eval_error     <= wide_err;
      eval_quarter_error <= wide_quarter_err;
      eval_reference <= wide_ref;
    end
  end

endmodule
