// Farrow branch filters of the front end, one component per cycle.
module dln_fe_farrow #(
    parameter integer SAMPLE_W    = 16,
    parameter integer SAMPLE_FRAC = 5,
    parameter integer C_W         = 18,
    parameter integer C_FRAC      = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clr,
    input  wire                       shift_valid,
    input  wire signed [SAMPLE_W-1:0] shift_i,
    input  wire signed [SAMPLE_W-1:0] shift_q,
    input  wire                       start,
    output reg signed  [     C_W-1:0] c0_i,
    output reg signed  [     C_W-1:0] c1_i,
    output reg signed  [     C_W-1:0] c2_i,
    output reg signed  [     C_W-1:0] c3_i,
    output reg signed  [     C_W-1:0] c0_q,
    output reg signed  [     C_W-1:0] c1_q,
    output reg signed  [     C_W-1:0] c2_q,
    output reg signed  [     C_W-1:0] c3_q
);

  `include "dln_fe_farrow_coef.vh"

  localparam integer TAPS = 16;
  localparam integer PAIRS = TAPS / 2;
  localparam integer PAIR_W = SAMPLE_W + 1;
  localparam integer PROD_W = PAIR_W + 18;
  localparam integer SUM_W = PROD_W + 3;
  localparam integer C_SHIFT = FE_COEF_FRAC + SAMPLE_FRAC - C_FRAC;

  // SAMPLE WINDOW
  // Entry 0 is the newest sample x[k0+8], entry 15 the oldest x[k0-7].
  reg signed [SAMPLE_W-1:0] fe_win_i_q[0:TAPS-1];
  reg signed [SAMPLE_W-1:0] fe_win_q_q[0:TAPS-1];
  integer tap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        fe_win_i_q[tap] <= {SAMPLE_W{1'b0}};
        fe_win_q_q[tap] <= {SAMPLE_W{1'b0}};
      end
    end else if (clr) begin
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        fe_win_i_q[tap] <= {SAMPLE_W{1'b0}};
        fe_win_q_q[tap] <= {SAMPLE_W{1'b0}};
      end
    end else if (shift_valid) begin
      fe_win_i_q[0] <= shift_i;
      fe_win_q_q[0] <= shift_q;
      for (tap = 1; tap < TAPS; tap = tap + 1) begin
        fe_win_i_q[tap] <= fe_win_i_q[tap-1];
        fe_win_q_q[tap] <= fe_win_q_q[tap-1];
      end
    end
  end

  // PAIR SUMS AND DIFFERENCES
  // I is formed in the start cycle and Q in the next. A shift in the second cycle lands
  // after the Q read, so the input may move on at once.
  reg                     fe_pair_valid_s1;
  reg                     fe_pair_is_q_s1;
  reg signed [PAIR_W-1:0] fe_sum_s1        [0:PAIRS-1];
  reg signed [PAIR_W-1:0] fe_diff_s1       [0:PAIRS-1];
  reg                     fe_start_d1;
  integer                 pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_start_d1      <= 1'b0;
      fe_pair_valid_s1 <= 1'b0;
      fe_pair_is_q_s1  <= 1'b0;
    end else if (clr) begin
      fe_start_d1      <= 1'b0;
      fe_pair_valid_s1 <= 1'b0;
      fe_pair_is_q_s1  <= 1'b0;
    end else begin
      fe_start_d1      <= start;
      fe_pair_valid_s1 <= start || fe_start_d1;
      fe_pair_is_q_s1  <= fe_start_d1;
    end
  end

  always @(posedge clk) begin
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (start) begin
        fe_sum_s1[pair] <= $signed(
            {fe_win_i_q[7-pair][SAMPLE_W-1], fe_win_i_q[7-pair]}
        ) + $signed(
            {fe_win_i_q[8+pair][SAMPLE_W-1], fe_win_i_q[8+pair]}
        );
        fe_diff_s1[pair] <= $signed(
            {fe_win_i_q[7-pair][SAMPLE_W-1], fe_win_i_q[7-pair]}
        ) - $signed(
            {fe_win_i_q[8+pair][SAMPLE_W-1], fe_win_i_q[8+pair]}
        );
      end else if (fe_start_d1) begin
        fe_sum_s1[pair] <= $signed(
            {fe_win_q_q[7-pair][SAMPLE_W-1], fe_win_q_q[7-pair]}
        ) + $signed(
            {fe_win_q_q[8+pair][SAMPLE_W-1], fe_win_q_q[8+pair]}
        );
        fe_diff_s1[pair] <= $signed(
            {fe_win_q_q[7-pair][SAMPLE_W-1], fe_win_q_q[7-pair]}
        ) - $signed(
            {fe_win_q_q[8+pair][SAMPLE_W-1], fe_win_q_q[8+pair]}
        );
      end
    end
  end

  // BRANCH FILTERS
  // Products by the constant coefficients, which synthesis builds from shifts and adds
  function signed [SUM_W-1:0] branch;
    input signed [PAIR_W-1:0] v0, v1, v2, v3, v4, v5, v6, v7;
    input signed [17:0] h0, h1, h2, h3, h4, h5, h6, h7;
    begin
      branch = $signed(v0) * h0 + $signed(v1) * h1 + $signed(v2) * h2 + $signed(v3) * h3 +
          $signed(v4) * h4 + $signed(v5) * h5 + $signed(v6) * h6 + $signed(v7) * h7;
    end
  endfunction

  // The coefficient script checks that no input can take a branch past C_W bits, so the
  // rounded sum is only cut to width.
  function signed [C_W-1:0] scale;
    input signed [SUM_W-1:0] value;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = (value + $signed({{(SUM_W - 1) {1'b0}}, 1'b1} << (C_SHIFT - 1))) >>> C_SHIFT;
      scale   = rounded[C_W-1:0];
    end
  endfunction

  wire signed [SUM_W-1:0] fe_b0_s1 = branch(
      fe_sum_s1[0],
      fe_sum_s1[1],
      fe_sum_s1[2],
      fe_sum_s1[3],
      fe_sum_s1[4],
      fe_sum_s1[5],
      fe_sum_s1[6],
      fe_sum_s1[7],
      FE_H0_0,
      FE_H0_1,
      FE_H0_2,
      FE_H0_3,
      FE_H0_4,
      FE_H0_5,
      FE_H0_6,
      FE_H0_7
  );
  wire signed [SUM_W-1:0] fe_b1_s1 = branch(
      fe_diff_s1[0],
      fe_diff_s1[1],
      fe_diff_s1[2],
      fe_diff_s1[3],
      fe_diff_s1[4],
      fe_diff_s1[5],
      fe_diff_s1[6],
      fe_diff_s1[7],
      FE_H1_0,
      FE_H1_1,
      FE_H1_2,
      FE_H1_3,
      FE_H1_4,
      FE_H1_5,
      FE_H1_6,
      FE_H1_7
  );
  wire signed [SUM_W-1:0] fe_b2_s1 = branch(
      fe_sum_s1[0],
      fe_sum_s1[1],
      fe_sum_s1[2],
      fe_sum_s1[3],
      fe_sum_s1[4],
      fe_sum_s1[5],
      fe_sum_s1[6],
      fe_sum_s1[7],
      FE_H2_0,
      FE_H2_1,
      FE_H2_2,
      FE_H2_3,
      FE_H2_4,
      FE_H2_5,
      FE_H2_6,
      FE_H2_7
  );
  wire signed [SUM_W-1:0] fe_b3_s1 = branch(
      fe_diff_s1[0],
      fe_diff_s1[1],
      fe_diff_s1[2],
      fe_diff_s1[3],
      fe_diff_s1[4],
      fe_diff_s1[5],
      fe_diff_s1[6],
      fe_diff_s1[7],
      FE_H3_0,
      FE_H3_1,
      FE_H3_2,
      FE_H3_3,
      FE_H3_4,
      FE_H3_5,
      FE_H3_6,
      FE_H3_7
  );

  // BRANCH OUTPUTS
  always @(posedge clk) begin
    if (fe_pair_valid_s1 && !fe_pair_is_q_s1) begin
      c0_i <= scale(fe_b0_s1);
      c1_i <= scale(fe_b1_s1);
      c2_i <= scale(fe_b2_s1);
      c3_i <= scale(fe_b3_s1);
    end
    if (fe_pair_valid_s1 && fe_pair_is_q_s1) begin
      c0_q <= scale(fe_b0_s1);
      c1_q <= scale(fe_b1_s1);
      c2_q <= scale(fe_b2_s1);
      c3_q <= scale(fe_b3_s1);
    end
  end

endmodule
