// Equalizer: shared reciprocal of |H|^2, cell scaling and CSI
module dln_chest_eq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sw_rst,
    input  wire        phase,
    // item from the interpolator, taken when adv is high
    input  wire        item_valid,
    input  wire [23:0] item_cell,
    input  wire [15:0] item_h_i,
    input  wire [15:0] item_h_q,
    input  wire        item_data,
    input  wire        item_first,
    input  wire        item_end,
    input  wire        item_abort,
    output wire        adv,
    // symbol of the oldest item
    input  wire [32:0] sym_desc,
    input  wire [ 5:0] sym_csi_shift,
    output wire        sym_pop,
    // cell stream
    output reg         ch_valid,
    input  wire        ch_ready,
    output reg  [11:0] ch_i,
    output reg  [11:0] ch_q,
    output reg  [ 7:0] ch_csi,
    output reg         ch_first,
    output reg         ch_last,
    output reg         ch_abort,
    output reg         ch_empty,
    output reg  [32:0] ch_desc
);

  localparam integer H_W = 16;
  localparam integer G_W = 18;
  localparam integer Y_W = 31;
  localparam integer M_W = 17;  // |H|^2 mantissa in [2^16, 2^17)
  localparam integer X_W = 16;  // reciprocal, 2^32 / m
  localparam integer EXP_LSB = 20;
  localparam integer OUT_MAX = 2047;
  localparam signed [Y_W-1:0] OUT_HIGH = 2047;
  localparam signed [Y_W-1:0] OUT_LOW = -2048;
  localparam integer CSI_MAX = 255;

  // SEED TABLE
  // 2^32 / m at the middle of each of 64 intervals of m
  wire [X_W-1:0] eq_seed[0:63];
  genvar seed_g;
  generate
    for (seed_g = 0; seed_g < 64; seed_g = seed_g + 1) begin : g_seed
      localparam [63:0] SEED_DEN = 64'd65536 + 64'd1024 * seed_g + 64'd512;
      localparam [63:0] SEED_VAL = ((64'd1 << 33) / SEED_DEN + 64'd1) >> 1;
      assign eq_seed[seed_g] = SEED_VAL[X_W-1:0];
    end
  endgenerate

  // STAGE REGISTERS
  // s0 item, s1 normalized H, s2 |H|^2, s3 mantissa and seed, s4 reciprocal,
  // s5 conj(H)/|H|^2, s6 equalized product
  reg                  eq_valid_s0;
  reg        [   23:0] eq_cell_s0;
  reg signed [H_W-1:0] eq_h_i_s0;
  reg signed [H_W-1:0] eq_h_q_s0;
  reg        [    3:0] eq_flags_s0;  // {abort, end, first, data}

  reg                  eq_valid_s1;
  reg        [   23:0] eq_cell_s1;
  reg signed [H_W-1:0] eq_hn_i_s1;
  reg signed [H_W-1:0] eq_hn_q_s1;
  reg        [    3:0] eq_t_s1;
  reg                  eq_zero_s1;
  reg        [    3:0] eq_flags_s1;

  reg                  eq_valid_s2;
  reg        [   23:0] eq_cell_s2;
  reg signed [H_W-1:0] eq_hn_i_s2;
  reg signed [H_W-1:0] eq_hn_q_s2;
  reg        [    3:0] eq_t_s2;
  reg                  eq_zero_s2;
  reg        [    3:0] eq_flags_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [   31:0] eq_d_s2;  // below the mantissa, and a bit never set
  /* verilator lint_on UNUSEDSIGNAL */

  reg                  eq_valid_s3;
  reg        [   23:0] eq_cell_s3;
  reg signed [H_W-1:0] eq_hn_i_s3;
  reg signed [H_W-1:0] eq_hn_q_s3;
  reg        [    3:0] eq_t_s3;
  reg                  eq_zero_s3;
  reg        [    3:0] eq_flags_s3;
  reg        [M_W-1:0] eq_m_s3;
  reg        [    3:0] eq_s_s3;
  reg        [X_W-1:0] eq_x0_s3;

  reg                  eq_valid_s4;
  reg        [   23:0] eq_cell_s4;
  reg signed [H_W-1:0] eq_hn_i_s4;
  reg signed [H_W-1:0] eq_hn_q_s4;
  reg        [    3:0] eq_t_s4;
  reg                  eq_zero_s4;
  reg        [    3:0] eq_flags_s4;
  reg        [M_W-1:0] eq_m_s4;
  reg        [    3:0] eq_s_s4;
  reg        [X_W-1:0] eq_x1_s4;

  reg                  eq_valid_s5;
  reg        [   23:0] eq_cell_s5;
  reg        [    3:0] eq_t_s5;
  reg                  eq_zero_s5;
  reg        [    3:0] eq_flags_s5;
  reg        [M_W-1:0] eq_m_s5;
  reg        [    3:0] eq_s_s5;
  reg signed [G_W-1:0] eq_g_i_s5;
  reg signed [G_W-1:0] eq_g_q_s5;

  reg                  eq_valid_s6;
  reg        [    3:0] eq_t_s6;
  reg                  eq_zero_s6;
  reg        [    3:0] eq_flags_s6;
  reg        [M_W-1:0] eq_m_s6;
  reg        [    3:0] eq_s_s6;
  reg signed [Y_W-1:0] eq_y_i_s6;
  reg signed [Y_W-1:0] eq_y_q_s6;

  // first products of each slot, taken in the even cycle
  reg        [   31:0] eq_sq_i_p;
  reg        [   32:0] eq_e_p;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [   32:0] eq_g_i_p;  // fraction and sign copy dropped
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [   29:0] eq_ya_p;
  reg signed [   29:0] eq_yb_p;

  // OUTPUT STAGE
  reg                  out_pend_valid_q;
  reg                  out_pend_final_q;
  reg                  out_pend_first_q;
  reg        [   11:0] out_pend_i_q;
  reg        [   11:0] out_pend_q_q;
  reg        [    7:0] out_pend_csi_q;

  // S1 NORMALIZE H
  wire       [H_W-1:0] norm_abs_i = eq_h_i_s0[H_W-1] ? -eq_h_i_s0 : eq_h_i_s0;
  wire       [H_W-1:0] norm_abs_q = eq_h_q_s0[H_W-1] ? -eq_h_q_s0 : eq_h_q_s0;
  wire       [H_W-1:0] norm_or = norm_abs_i | norm_abs_q;
  reg        [    3:0] norm_shift;
  integer              norm_b;

  always @(*) begin
    norm_shift = 4'd15;
    for (norm_b = 0; norm_b < H_W - 1; norm_b = norm_b + 1) begin
      if (norm_or[norm_b]) begin
        norm_shift = 4'd14 - norm_b[3:0];
      end
    end
  end

  // S2 SQUARED MAGNITUDE
  wire signed [H_W-1:0] sq_operand = phase ? eq_hn_q_s1 : eq_hn_i_s1;
  wire        [   31:0] sq_product = sq_operand * sq_operand;

  // S3 MANTISSA AND SEED
  reg         [M_W-1:0] mant_m;
  reg         [    3:0] mant_s;

  always @(*) begin
    if (eq_d_s2[30]) begin
      mant_m = eq_d_s2[30:14];
      mant_s = 4'd14;
    end else if (eq_d_s2[29]) begin
      mant_m = eq_d_s2[29:13];
      mant_s = 4'd13;
    end else begin
      mant_m = eq_d_s2[28:12];
      mant_s = 4'd12;
    end
  end

  // S4 NEWTON-RAPHSON STEP
  // x1 = x0 (2 - m x0 / 2^32), with one multiplier over the two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] nr_corr = (34'd1 << 33) - {1'b0, eq_e_p};  // low half dropped
  /* verilator lint_on UNUSEDSIGNAL */
  wire [17:0] nr_corr_top = nr_corr[33:16];
  wire [16:0] nr_a = phase ? {1'b0, eq_x0_s3} : eq_m_s3;
  wire [17:0] nr_b = phase ? nr_corr_top : {2'b0, eq_x0_s3};
  wire [34:0] nr_product = nr_a * nr_b;
  wire [18:0] nr_x1_full = nr_product[34:16];
  wire [X_W-1:0] nr_x1 = (nr_x1_full > 19'h0FFFF) ? {X_W{1'b1}} : nr_x1_full[X_W-1:0];

  // S5 CONJ(H) TIMES RECIPROCAL
  wire signed [H_W-1:0] g_operand = phase ? eq_hn_q_s4 : eq_hn_i_s4;
  wire signed [32:0] g_product = g_operand * $signed({1'b0, eq_x1_s4});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0] g_shifted = g_product >>> 14;  // top bits are sign copies
  /* verilator lint_on UNUSEDSIGNAL */

  // S6 COMPLEX PRODUCT
  wire signed [11:0] y_cell_i = eq_cell_s5[11:0];
  wire signed [11:0] y_cell_q = eq_cell_s5[23:12];
  wire signed [G_W-1:0] ya_operand = phase ? eq_g_q_s5 : eq_g_i_s5;
  wire signed [G_W-1:0] yb_operand = phase ? eq_g_i_s5 : eq_g_q_s5;
  wire signed [29:0] ya_product = y_cell_i * ya_operand;
  wire signed [29:0] yb_product = y_cell_q * yb_operand;

  // SCALING AND CSI
  wire [5:0] scale_shift = {2'b0, eq_s_s6} + 6'd7 - {2'b0, eq_t_s6};
  wire signed [Y_W-1:0] scale_round = $signed({{(Y_W - 1) {1'b0}}, 1'b1} << (scale_shift - 1'b1));
  wire signed [Y_W-1:0] scale_i = (eq_y_i_s6 + scale_round) >>> scale_shift;
  wire signed [Y_W-1:0] scale_q = (eq_y_q_s6 + scale_round) >>> scale_shift;
  wire [11:0] out_i = eq_zero_s6 ? 12'd0 : saturate(scale_i);
  wire [11:0] out_q = eq_zero_s6 ? 12'd0 : saturate(scale_q);
  wire [4:0] csi_exp = sym_desc[EXP_LSB+:5];
  wire signed [9:0] csi_pow = $signed(
      {6'd0, eq_s_s6}
  ) - $signed(
      {5'd0, eq_t_s6, 1'b0}
  ) - 10'sd4 + $signed(
      {4'd0, csi_exp, 1'b0}
  ) - $signed(
      {4'd0, sym_csi_shift}
  );
  wire [9:0] csi_right = -csi_pow;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [M_W-1:0] csi_shifted = (csi_right > 10'd16) ? {M_W{1'b0}} : (eq_m_s6 >> csi_right);  // at most 8 bits after the shift
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] out_csi = eq_zero_s6 ? 8'd0 : (csi_pow >= -10'sd8) ? CSI_MAX[7:0] : csi_shifted[7:0];

  function automatic [11:0] saturate;
    input signed [Y_W-1:0] value;
    begin
      if (value > OUT_HIGH) saturate = OUT_MAX[11:0];
      else if (value < OUT_LOW) saturate = 12'h800;
      else saturate = value[11:0];
    end
  endfunction

  // OUTPUT DECISION
  // The last data cell is known only at the symbol's end marker, so the
  // newest cell waits in a pending register until the next item arrives.
  wire out_data = eq_flags_s6[0];
  wire out_first = eq_flags_s6[1];
  wire out_end = eq_flags_s6[2];
  wire out_abort = eq_flags_s6[3];
  wire out_free = !ch_valid || ch_ready;
  reg  out_accept;
  reg  out_emit_pend;
  reg  out_emit_last;
  reg  out_emit_abort;
  reg  out_emit_empty;
  reg  out_take_pend;

  always @(*) begin
    out_accept     = 1'b1;
    out_emit_pend  = 1'b0;
    out_emit_last  = 1'b0;
    out_emit_abort = 1'b0;
    out_emit_empty = 1'b0;
    out_take_pend  = 1'b0;
    if (out_pend_final_q) begin
      out_accept    = 1'b0;
      out_emit_pend = out_free;
      out_emit_last = 1'b1;
    end else if (eq_valid_s6) begin
      if (out_abort) begin
        out_accept     = out_free;
        out_emit_abort = out_free;
      end else if (out_data) begin
        out_accept    = !out_pend_valid_q || out_free;
        out_emit_pend = out_pend_valid_q && out_free;
        out_take_pend = out_accept;
      end else if (out_end) begin
        out_accept     = out_free;
        out_emit_pend  = out_pend_valid_q && out_free;
        out_emit_last  = 1'b1;
        out_emit_empty = !out_pend_valid_q && out_free;
      end
    end
  end

  assign adv = phase && out_accept;
  // A symbol with no data cell closes with an abort beat marked empty, so
  // that fdi sees it end.
  wire out_load = phase && (out_emit_pend || out_emit_abort || out_emit_empty);
  wire out_closes = out_load && (out_emit_abort || out_emit_last || out_emit_empty);
  assign sym_pop = out_closes;

  // PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_s0      <= 1'b0;
      eq_valid_s1      <= 1'b0;
      eq_valid_s2      <= 1'b0;
      eq_valid_s3      <= 1'b0;
      eq_valid_s4      <= 1'b0;
      eq_valid_s5      <= 1'b0;
      eq_valid_s6      <= 1'b0;
      out_pend_valid_q <= 1'b0;
      out_pend_final_q <= 1'b0;
      ch_valid         <= 1'b0;
    end else if (sw_rst) begin
      eq_valid_s0      <= 1'b0;
      eq_valid_s1      <= 1'b0;
      eq_valid_s2      <= 1'b0;
      eq_valid_s3      <= 1'b0;
      eq_valid_s4      <= 1'b0;
      eq_valid_s5      <= 1'b0;
      eq_valid_s6      <= 1'b0;
      out_pend_valid_q <= 1'b0;
      out_pend_final_q <= 1'b0;
      ch_valid         <= 1'b0;
    end else begin
      if (adv) begin
        eq_valid_s0 <= item_valid;
        eq_valid_s1 <= eq_valid_s0;
        eq_valid_s2 <= eq_valid_s1;
        eq_valid_s3 <= eq_valid_s2;
        eq_valid_s4 <= eq_valid_s3;
        eq_valid_s5 <= eq_valid_s4;
        eq_valid_s6 <= eq_valid_s5;
      end

      // pending cell
      if (phase) begin
        if (out_pend_final_q) begin
          if (out_emit_pend) begin
            out_pend_valid_q <= 1'b0;
            out_pend_final_q <= 1'b0;
          end
        end else if (adv && eq_valid_s6) begin
          if (out_abort) begin
            out_pend_valid_q <= 1'b0;
          end else if (out_take_pend) begin
            out_pend_valid_q <= 1'b1;
            out_pend_final_q <= out_end;
          end else if (out_end) begin
            out_pend_valid_q <= 1'b0;
          end
        end
      end

      // cell stream register
      if (out_load) begin
        ch_valid <= 1'b1;
      end else if (ch_ready) begin
        ch_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    // even cycle products
    if (!phase) begin
      eq_sq_i_p <= sq_product;
      eq_e_p    <= nr_product[32:0];
      eq_g_i_p  <= g_product;
      eq_ya_p   <= ya_product;
      eq_yb_p   <= yb_product;
    end

    if (adv) begin
      eq_cell_s0  <= item_cell;
      eq_h_i_s0   <= item_h_i;
      eq_h_q_s0   <= item_h_q;
      eq_flags_s0 <= {item_abort, item_end, item_first, item_data};

      eq_cell_s1  <= eq_cell_s0;
      eq_hn_i_s1  <= eq_h_i_s0 <<< norm_shift;
      eq_hn_q_s1  <= eq_h_q_s0 <<< norm_shift;
      eq_t_s1     <= norm_shift;
      eq_zero_s1  <= (norm_or == {H_W{1'b0}});
      eq_flags_s1 <= eq_flags_s0;

      eq_cell_s2  <= eq_cell_s1;
      eq_hn_i_s2  <= eq_hn_i_s1;
      eq_hn_q_s2  <= eq_hn_q_s1;
      eq_t_s2     <= eq_t_s1;
      eq_zero_s2  <= eq_zero_s1;
      eq_flags_s2 <= eq_flags_s1;
      eq_d_s2     <= eq_sq_i_p + sq_product;

      eq_cell_s3  <= eq_cell_s2;
      eq_hn_i_s3  <= eq_hn_i_s2;
      eq_hn_q_s3  <= eq_hn_q_s2;
      eq_t_s3     <= eq_t_s2;
      eq_zero_s3  <= eq_zero_s2 || (eq_d_s2[30:28] == 3'd0);
      eq_flags_s3 <= eq_flags_s2;
      eq_m_s3     <= mant_m;
      eq_s_s3     <= mant_s;
      eq_x0_s3    <= eq_seed[mant_m[15:10]];

      eq_cell_s4  <= eq_cell_s3;
      eq_hn_i_s4  <= eq_hn_i_s3;
      eq_hn_q_s4  <= eq_hn_q_s3;
      eq_t_s4     <= eq_t_s3;
      eq_zero_s4  <= eq_zero_s3;
      eq_flags_s4 <= eq_flags_s3;
      eq_m_s4     <= eq_m_s3;
      eq_s_s4     <= eq_s_s3;
      eq_x1_s4    <= nr_x1;

      eq_cell_s5  <= eq_cell_s4;
      eq_t_s5     <= eq_t_s4;
      eq_zero_s5  <= eq_zero_s4;
      eq_flags_s5 <= eq_flags_s4;
      eq_m_s5     <= eq_m_s4;
      eq_s_s5     <= eq_s_s4;
      eq_g_i_s5   <= eq_g_i_p[G_W+13:14];
      eq_g_q_s5   <= -g_shifted[G_W-1:0];

      eq_t_s6     <= eq_t_s5;
      eq_zero_s6  <= eq_zero_s5;
      eq_flags_s6 <= eq_flags_s5;
      eq_m_s6     <= eq_m_s5;
      eq_s_s6     <= eq_s_s5;
      eq_y_i_s6   <= $signed({eq_ya_p[29], eq_ya_p}) - $signed({eq_yb_p[29], eq_yb_p});
      eq_y_q_s6   <= $signed({ya_product[29], ya_product}) + $signed({yb_product[29], yb_product});
    end

    // pending cell and stream register contents
    if (phase && adv && eq_valid_s6 && out_take_pend) begin
      out_pend_i_q     <= out_i;
      out_pend_q_q     <= out_q;
      out_pend_csi_q   <= out_csi;
      out_pend_first_q <= out_first;
    end
    if (out_load) begin
      ch_i     <= (out_emit_abort || out_emit_empty) ? 12'd0 : out_pend_i_q;
      ch_q     <= (out_emit_abort || out_emit_empty) ? 12'd0 : out_pend_q_q;
      ch_csi   <= (out_emit_abort || out_emit_empty) ? 8'd0 : out_pend_csi_q;
      ch_first <= (out_emit_abort || out_emit_empty) ? 1'b0 : out_pend_first_q;
      ch_last  <= out_emit_abort || out_emit_last || out_emit_empty;
      ch_abort <= out_emit_abort || out_emit_empty;
      ch_empty <= out_emit_empty;
      ch_desc  <= sym_desc;
    end
  end

endmodule
