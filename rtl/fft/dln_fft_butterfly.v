// Butterfly datapath with CORDIC twiddles, three-multiplier products and rounding
module dln_fft_butterfly #(
    parameter integer TW_ITER      = 16,
    parameter integer TW_PER_STAGE = 2
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  2:0] pass_type,
    input  wire         pass_swap,
    input  wire [  4:0] pass_shift,
    input  wire         tw_start,
    input  wire [ 15:0] tw_unit,
    input  wire         rd_capture,
    input  wire [  1:0] rd_bank,
    input  wire [191:0] bank_rdata,
    input  wire         in_valid,
    input  wire         in_slot,
    input  wire         sum_valid,
    input  wire         mul_valid,
    input  wire         comb_valid,
    input  wire         comb_notw,
    input  wire         round_valid,
    input  wire         out_valid,
    input  wire         out_slot,
    input  wire         out_write,
    output reg  [ 12:0] out_metric,
    output reg  [ 12:0] scan_metric,
    output reg  [191:0] wr_data
);

  `include "dln_defs.vh"

  // WIDTHS
  localparam integer WORD_W = 2 * DLN_CPLX_W;
  localparam integer MANT_W = DLN_SAMPLE_W;
  localparam integer SUM1_W = MANT_W + 1;
  localparam integer SUM2_W = MANT_W + 2;
  localparam integer DSUM_W = MANT_W + 3;
  localparam integer METRIC_W = MANT_W + 1;
  localparam integer TW_W = 17;
  localparam integer TW_FRAC = 15;
  localparam integer TW_ANGLE_W = 16;
  localparam signed [15:0] TW_SEED = 16'sd19898;  // 2^15 over the CORDIC gain
  localparam integer PROD_W = 34;

  // PASS TYPES
  localparam [2:0] PASS_R4 = 3'd0;
  localparam [2:0] PASS_R4_LAST = 3'd1;
  localparam [2:0] PASS_R2 = 3'd2;

  // FUNCTIONS
  // butterfly input r of a slot comes from group word g, half h
  function [2:0] input_select;
    input [2:0] ptype;
    input swap;
    input slot;
    input [1:0] r;
    begin
      case (ptype)
        PASS_R4: input_select = {(swap ? {r[0], r[1]} : r), slot};
        PASS_R4_LAST: input_select = {slot, r[1], r[0]};
        PASS_R2: input_select = {slot, r[0], r[1]};
        default: input_select = {r, 1'b0};
      endcase
    end
  endfunction

  // group word g, half h is written from output r of a slot
  function [2:0] output_select;
    input [2:0] ptype;
    input swap;
    input [1:0] g;
    input h;
    begin
      case (ptype)
        PASS_R4: output_select = {h, (swap ? {g[0], g[1]} : g)};
        PASS_R4_LAST: output_select = {g[1], g[0], h};
        PASS_R2: output_select = {g[1], h, g[0]};
        default: output_select = {1'b0, g};
      endcase
    end
  endfunction

  // The pass shift keeps outputs inside 12 bits. Saturation covers rounding up
  // to 2048 and stale words that a short fill leaves outside the measured maximum.
  // Ties round to even: the untwiddled outputs tie often, and rounding them up
  // left a bias that piled up in the bins next to DC at 8K and above.
  function [MANT_W-1:0] round_shift;
    input signed [PROD_W-1:0] value;
    input [4:0] shift;
    reg signed [PROD_W-1:0] unit;
    reg signed [PROD_W-1:0] below_half;
    reg signed [PROD_W-1:0] biased;
    reg signed [PROD_W-1:0] scaled;
    begin
      unit = $signed({{(PROD_W - 1) {1'b0}}, 1'b1});
      below_half = (unit <<< (shift - 5'd1)) - unit;
      biased = value + below_half + {{(PROD_W - 1) {1'b0}}, value[{1'b0, shift}]};
      scaled = biased >>> shift;
      if (scaled > $signed(34'sd2047)) begin
        round_shift = {1'b0, {(MANT_W - 1) {1'b1}}};
      end else if (scaled < $signed(-34'sd2048)) begin
        round_shift = {1'b1, {(MANT_W - 1) {1'b0}}};
      end else begin
        round_shift = scaled[MANT_W-1:0];
      end
    end
  endfunction

  // butterfly value at the scale of the twiddle products
  function signed [PROD_W-1:0] widen;
    input signed [SUM2_W-1:0] value;
    begin
      widen = {{(PROD_W - SUM2_W - TW_FRAC) {value[SUM2_W-1]}}, value, {TW_FRAC{1'b0}}};
    end
  endfunction

  function [METRIC_W-1:0] metric;
    input [DLN_CPLX_W-1:0] sample;
    reg [MANT_W-1:0] mag_i;
    reg [MANT_W-1:0] mag_q;
    begin
      mag_i = sample[MANT_W-1] ? (~sample[MANT_W-1:0] + 1'b1) : sample[MANT_W-1:0];
      mag_q  = sample[DLN_CPLX_W-1] ? (~sample[DLN_CPLX_W-1:MANT_W] + 1'b1) : sample[DLN_CPLX_W-1:MANT_W];
      // larger plus half the smaller never falls below the magnitude
      metric = (mag_i > mag_q) ? {1'b0, mag_i} + {2'b0, mag_q[MANT_W-1:1]}
                               : {1'b0, mag_q} + {2'b0, mag_i[MANT_W-1:1]};
    end
  endfunction

  // TWIDDLE GENERATORS
  reg         [TW_ANGLE_W-1:0] tw_angle_q  [1:3];
  wire                         tw_valid    [1:3];
  wire signed [      TW_W-1:0] tw_cos      [1:3];
  wire signed [      TW_W-1:0] tw_sin      [1:3];
  reg signed  [      TW_W-1:0] tw_c_q      [1:3];
  reg signed  [      TW_W-1:0] tw_sc_diff_q[1:3];
  reg signed  [      TW_W-1:0] tw_cs_sum_q [1:3];

  // angle of output r is -r x j / L turns
  always @(posedge clk) begin
    tw_angle_q[1] <= -tw_unit;
    tw_angle_q[2] <= -(tw_unit << 1);
    tw_angle_q[3] <= -(tw_unit + (tw_unit << 1));
  end

  genvar tw;
  generate
    for (tw = 1; tw <= 3; tw = tw + 1) begin : g_twiddle
      // rotation mode, the residual angle is not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TW_ANGLE_W-1:0] tw_out_angle;
      /* verilator lint_on UNUSEDSIGNAL */

      dln_cordic #(
          .WIDTH    (16),
          .ANGLE_W  (TW_ANGLE_W),
          .ITER     (TW_ITER),
          .PER_STAGE(TW_PER_STAGE),
          .VECTORING(0),
          .GAIN_COMP(0)
      ) u_cordic (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (tw_start),
          .in_x     (TW_SEED),
          .in_y     (16'sd0),
          .in_angle (tw_angle_q[tw]),
          .out_valid(tw_valid[tw]),
          .out_x    (tw_cos[tw]),
          .out_y    (tw_sin[tw]),
          .out_angle(tw_out_angle)
      );

      // |cos| + |sin| stays below 2^16, so the sums keep TW_W bits
      always @(posedge clk) begin
        if (tw_valid[tw]) begin
          tw_c_q[tw]       <= tw_cos[tw];
          tw_sc_diff_q[tw] <= tw_sin[tw] - tw_cos[tw];
          tw_cs_sum_q[tw]  <= tw_cos[tw] + tw_sin[tw];
        end
      end
    end
  endgenerate

  // READ DATA
  reg [4*WORD_W-1:0] bf_word_q;
  integer g;

  always @(posedge clk) begin
    if (rd_capture) begin
      for (g = 0; g < 4; g = g + 1) begin
        bf_word_q[WORD_W*g+:WORD_W] <= bank_rdata[WORD_W*((g+{30'd0, rd_bank})&3)+:WORD_W];
      end
    end
  end

  // BUTTERFLY FIRST STAGE
  reg signed [MANT_W-1:0] bf_in_re[0:3];
  reg signed [MANT_W-1:0] bf_in_im[0:3];
  reg signed [SUM1_W-1:0] bf_a_re_q[0:3];
  reg signed [SUM1_W-1:0] bf_a_im_q[0:3];
  reg [2:0] bf_sel;
  integer r;

  always @* begin
    for (r = 0; r < 4; r = r + 1) begin
      bf_sel = input_select(pass_type, pass_swap, in_slot, r[1:0]);
      bf_in_re[r] = bf_word_q[WORD_W*bf_sel[2:1]+DLN_CPLX_W*bf_sel[0]+:MANT_W];
      bf_in_im[r] = bf_word_q[WORD_W*bf_sel[2:1]+DLN_CPLX_W*bf_sel[0]+MANT_W+:MANT_W];
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      bf_a_re_q[0] <= bf_in_re[0] + bf_in_re[2];
      bf_a_im_q[0] <= bf_in_im[0] + bf_in_im[2];
      bf_a_re_q[1] <= bf_in_re[0] - bf_in_re[2];
      bf_a_im_q[1] <= bf_in_im[0] - bf_in_im[2];
      bf_a_re_q[2] <= bf_in_re[1] + bf_in_re[3];
      bf_a_im_q[2] <= bf_in_im[1] + bf_in_im[3];
      bf_a_re_q[3] <= bf_in_re[1] - bf_in_re[3];
      bf_a_im_q[3] <= bf_in_im[1] - bf_in_im[3];
    end
  end

  // BUTTERFLY SECOND STAGE
  reg signed [SUM2_W-1:0] bf_y_re_q[0:3];
  reg signed [SUM2_W-1:0] bf_y_im_q[0:3];
  reg signed [DSUM_W-1:0] bf_y_sum_q[1:3];
  reg signed [SUM2_W-1:0] bf_y_re[0:3];
  reg signed [SUM2_W-1:0] bf_y_im[0:3];

  always @* begin
    if (pass_type == PASS_R2) begin
      bf_y_re[0] = {bf_a_re_q[0][SUM1_W-1], bf_a_re_q[0]};
      bf_y_im[0] = {bf_a_im_q[0][SUM1_W-1], bf_a_im_q[0]};
      bf_y_re[1] = {bf_a_re_q[2][SUM1_W-1], bf_a_re_q[2]};
      bf_y_im[1] = {bf_a_im_q[2][SUM1_W-1], bf_a_im_q[2]};
      bf_y_re[2] = {bf_a_re_q[1][SUM1_W-1], bf_a_re_q[1]};
      bf_y_im[2] = {bf_a_im_q[1][SUM1_W-1], bf_a_im_q[1]};
      bf_y_re[3] = {bf_a_re_q[3][SUM1_W-1], bf_a_re_q[3]};
      bf_y_im[3] = {bf_a_im_q[3][SUM1_W-1], bf_a_im_q[3]};
    end else begin
      bf_y_re[0] = bf_a_re_q[0] + bf_a_re_q[2];
      bf_y_im[0] = bf_a_im_q[0] + bf_a_im_q[2];
      bf_y_re[1] = bf_a_re_q[1] + bf_a_im_q[3];
      bf_y_im[1] = bf_a_im_q[1] - bf_a_re_q[3];
      bf_y_re[2] = bf_a_re_q[0] - bf_a_re_q[2];
      bf_y_im[2] = bf_a_im_q[0] - bf_a_im_q[2];
      bf_y_re[3] = bf_a_re_q[1] - bf_a_im_q[3];
      bf_y_im[3] = bf_a_im_q[1] + bf_a_re_q[3];
    end
  end

  always @(posedge clk) begin
    if (sum_valid) begin
      for (r = 0; r < 4; r = r + 1) begin
        bf_y_re_q[r] <= bf_y_re[r];
        bf_y_im_q[r] <= bf_y_im[r];
      end
      for (r = 1; r < 4; r = r + 1) begin
        bf_y_sum_q[r] <= bf_y_re[r] + bf_y_im[r];
      end
    end
  end

  // TWIDDLE PRODUCTS
  // three multipliers per output: k1 = c(a+b), k2 = a(s-c), k3 = b(c+s)
  reg signed [PROD_W-1:0] mul_k1_q  [1:3];
  reg signed [PROD_W-1:0] mul_k2_q  [1:3];
  reg signed [PROD_W-1:0] mul_k3_q  [1:3];
  reg signed [SUM2_W-1:0] mul_y_re_q[0:3];
  reg signed [SUM2_W-1:0] mul_y_im_q[0:3];

  genvar mu;
  generate
    for (mu = 1; mu <= 3; mu = mu + 1) begin : g_product
      wire signed [TW_W+DSUM_W-1:0] mul_k1 = tw_c_q[mu] * bf_y_sum_q[mu];
      wire signed [TW_W+SUM2_W-1:0] mul_k2 = bf_y_re_q[mu] * tw_sc_diff_q[mu];
      wire signed [TW_W+SUM2_W-1:0] mul_k3 = bf_y_im_q[mu] * tw_cs_sum_q[mu];

      always @(posedge clk) begin
        if (mul_valid) begin
          mul_k1_q[mu] <= {{(PROD_W - TW_W - DSUM_W) {mul_k1[TW_W+DSUM_W-1]}}, mul_k1};
          mul_k2_q[mu] <= {{(PROD_W - TW_W - SUM2_W) {mul_k2[TW_W+SUM2_W-1]}}, mul_k2};
          mul_k3_q[mu] <= {{(PROD_W - TW_W - SUM2_W) {mul_k3[TW_W+SUM2_W-1]}}, mul_k3};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (mul_valid) begin
      for (r = 0; r < 4; r = r + 1) begin
        mul_y_re_q[r] <= bf_y_re_q[r];
        mul_y_im_q[r] <= bf_y_im_q[r];
      end
    end
  end

  // PRODUCT COMBINE
  reg signed [PROD_W-1:0] comb_re_q[0:3];
  reg signed [PROD_W-1:0] comb_im_q[0:3];

  always @(posedge clk) begin
    if (comb_valid) begin
      comb_re_q[0] <= widen(mul_y_re_q[0]);
      comb_im_q[0] <= widen(mul_y_im_q[0]);
      for (r = 1; r < 4; r = r + 1) begin
        if (comb_notw) begin
          comb_re_q[r] <= widen(mul_y_re_q[r]);
          comb_im_q[r] <= widen(mul_y_im_q[r]);
        end else begin
          comb_re_q[r] <= mul_k1_q[r] - mul_k3_q[r];
          comb_im_q[r] <= mul_k1_q[r] + mul_k2_q[r];
        end
      end
    end
  end

  // ROUNDING
  reg [DLN_CPLX_W-1:0] out_q[0:3];

  always @(posedge clk) begin
    if (round_valid) begin
      for (r = 0; r < 4; r = r + 1) begin
        out_q[r] <= {round_shift(comb_im_q[r], pass_shift), round_shift(comb_re_q[r], pass_shift)};
      end
    end
  end

  // PASS MAXIMUM

  always @* begin
    out_metric  = {METRIC_W{1'b0}};
    scan_metric = {METRIC_W{1'b0}};
    for (r = 0; r < 4; r = r + 1) begin
      out_metric  = out_metric | metric(out_q[r]);
      scan_metric = scan_metric | metric(bf_word_q[WORD_W*r+:DLN_CPLX_W]);
    end
  end

  // WRITE ASSEMBLY
  reg     [DLN_CPLX_W-1:0] hold_q  [0:3];
  reg     [  4*WORD_W-1:0] wr_word;
  reg     [           2:0] wr_sel;
  integer                  h;

  always @* begin
    wr_word = {(4 * WORD_W) {1'b0}};
    wr_sel  = 3'd0;
    for (g = 0; g < 4; g = g + 1) begin
      for (h = 0; h < 2; h = h + 1) begin
        wr_sel = output_select(pass_type, pass_swap, g[1:0], h[0]);
        wr_word[WORD_W*g+DLN_CPLX_W*h+:DLN_CPLX_W] = wr_sel[2] ? out_q[wr_sel[1:0]]
                                                               : hold_q[wr_sel[1:0]];
      end
    end
  end

  always @(posedge clk) begin
    if (out_valid && !out_slot) begin
      for (r = 0; r < 4; r = r + 1) begin
        hold_q[r] <= out_q[r];
      end
    end
    if (out_write) begin
      wr_data <= wr_word;
    end
  end

endmodule
