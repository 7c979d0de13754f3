// Pilot estimate: least squares, the stored estimate at the symbol's exponent, and the time filter
module dln_chest_pilot (
    input  wire signed [28:0] ls_i,
    input  wire signed [28:0] ls_q,
    input  wire               ref_bit,
    input  wire        [31:0] stored,
    input  wire signed [ 5:0] exp_diff,
    input  wire               filter,
    input  wire        [ 2:0] shift,
    output wire signed [15:0] ls_h_i,
    output wire signed [15:0] ls_h_q,
    output wire signed [15:0] held_h_i,
    output wire signed [15:0] held_h_q,
    output wire signed [15:0] pilot_h_i,
    output wire signed [15:0] pilot_h_q
);

  localparam integer H_W = 16;  // estimate, two fraction bits
  localparam integer H_MAX = 32767;
  localparam signed [47:0] ALIGN_MAX = 48'sd32767;

  // LEAST SQUARES
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [28:0] ls_round_i = ls_i + 29'sd8192;  // fraction dropped
  wire signed [28:0] ls_round_q = ls_q + 29'sd8192;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [H_W-1:0] ls_abs_i = {ls_round_i[28], ls_round_i[28:14]};
  wire signed [H_W-1:0] ls_abs_q = {ls_round_q[28], ls_round_q[28:14]};

  assign ls_h_i   = ref_bit ? -ls_abs_i : ls_abs_i;
  assign ls_h_q   = ref_bit ? -ls_abs_q : ls_abs_q;
  assign held_h_i = align(stored[15:0], exp_diff);
  assign held_h_q = align(stored[31:16], exp_diff);

  // TIME FILTER
  // G + (LS - G) 2^-s
  wire signed [H_W:0] ls_wide_i = {ls_h_i[H_W-1], ls_h_i};
  wire signed [H_W:0] ls_wide_q = {ls_h_q[H_W-1], ls_h_q};
  wire signed [H_W:0] held_wide_i = {held_h_i[H_W-1], held_h_i};
  wire signed [H_W:0] held_wide_q = {held_h_q[H_W-1], held_h_q};
  wire signed [H_W:0] step_i = filter_step(ls_wide_i - held_wide_i, shift);
  wire signed [H_W:0] step_q = filter_step(ls_wide_q - held_wide_q, shift);
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [H_W:0] filtered_i = held_wide_i + step_i;  // stays in 16 bits
  wire signed [H_W:0] filtered_q = held_wide_q + step_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pilot_h_i = filter ? filtered_i[H_W-1:0] : ls_h_i;
  assign pilot_h_q = filter ? filtered_q[H_W-1:0] : ls_h_q;

  // difference times 2^-s, rounded to nearest with ties to even; the sum
  // stays between G and LS
  function automatic signed [H_W:0] filter_step;
    input signed [H_W:0] diff;
    input [2:0] shift_by;
    reg signed [H_W+1:0] wide;
    begin
      wide = {diff[H_W], diff};
      if (shift_by != 3'd0) begin
        wide = wide + ($signed({{(H_W + 1) {1'b0}}, 1'b1}) <<< (shift_by - 3'd1)) - 18'sd1 +
            $signed({{(H_W + 1) {1'b0}}, wide[{2'b00, shift_by}]});
      end
      wide = wide >>> shift_by;
      filter_step = wide[H_W:0];
    end
  endfunction

  // stored estimate moved by the exponent difference, saturated, rounded to
  // nearest with ties to even
  function automatic [H_W-1:0] align;
    input [H_W-1:0] value;
    input signed [5:0] move;
    reg signed [47:0] wide;
    reg signed [47:0] moved;
    reg [31:0] low;
    reg [4:0] right_by;
    begin
      wide = {{32{value[H_W-1]}}, value};
      low = wide[31:0];
      right_by = 5'd0 - move[4:0];
      if (move >= 0) begin
        moved = (move > 6'sd16) ? (wide <<< 16) : (wide <<< move);
      end else begin
        moved = (move < -6'sd16) ? 48'sd0 :
            ((wide + (48'sd1 <<< (right_by - 5'd1)) - 48'sd1 + $signed({47'd0, low[right_by]})) >>> right_by);
      end
      if (moved > ALIGN_MAX) align = H_MAX[H_W-1:0];
      else if (moved < -ALIGN_MAX) align = -H_MAX[H_W-1:0];
      else align = moved[H_W-1:0];
    end
  endfunction

endmodule
