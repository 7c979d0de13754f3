// Loop-pilot pairs: previous-symbol store and the per-quarter correlation sums
module dln_trk_pair #(
    parameter integer FFT_MAX_LOG2 = 15,
    parameter integer SUM_W        = 36,
    parameter integer POWER_W      = 36
) (
    input wire clk,
    input wire rst_n,
    input wire clr,
    input wire track,

    input wire [32*18-1:0] cfg_sym0,
    input wire [32*18-1:0] cfg_sym1,

    // PILOT TAPS
    input wire        tap_valid,
    input wire [14:0] tap_carrier,
    input wire [23:0] tap_est,
    input wire        tap_first,
    input wire        tap_last,
    input wire        tap_loop,
    input wire [31:0] tap_desc,

    // SUMS OF A PAIR
    output reg                 pair_valid,
    output reg  [4*2*SUM_W-1:0] pair_z,  // {im, re} per quarter, quarter 0 lowest
    output reg  [         3:0] pair_filled,  // quarters holding a loop pilot
    output reg  [ POWER_W-1:0] pair_power_prev,
    output reg  [ POWER_W-1:0] pair_power_cur,
    output reg signed [   2:0] pair_exp_diff,  // current minus previous exponent
    output reg  [         3:0] pair_log2,
    output reg                 pair_warm  // both symbols are warm
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer PRODUCT_W = 24;
  localparam integer INDEX_W = DLN_CP_ADDR_W + 1;
  localparam [INDEX_W-1:0] INDEX_LIMIT = DLN_CP_MAX[INDEX_W-1:0];
  localparam integer END_DELAY = 5;  // last loop pilot through the accumulators

  // SYMBOL STATE
  reg                  sym_open_q;  // taps of a symbol under way
  reg                  sym_pair_q;  // this symbol closes a pair
  reg  [  INDEX_W-1:0] sym_index_q;
  reg  [         14:0] sym_q1_q;
  reg  [         14:0] sym_q2_q;
  reg  [         14:0] sym_q3_q;
  reg  [          3:0] sym_filled_q;
  reg  [         11:0] sym_number_q;
  reg                  sym_bank_q;
  reg  [          4:0] sym_exp_q;
  reg  [          3:0] sym_log2_q;
  reg                  sym_warm_q;
  reg                  prev_valid_q;  // the store holds a whole data symbol
  reg  [         11:0] prev_number_q;
  reg                  prev_bank_q;
  reg  [          4:0] prev_exp_q;
  reg  [  INDEX_W-1:0] prev_count_q;
  reg  [  POWER_W-1:0] prev_power_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DLN_SYM_W-1:0] tap_cfg = tap_desc[DLN_DESC_BANK] ? cfg_sym1 : cfg_sym0;  // C only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [14:0] tap_carriers = tap_cfg[32*DLN_S_CARRIERS+16+:15];  // bit 0 is not used
  wire [11:0] tap_number = tap_desc[DLN_DESC_SYM_LSB+:12];
  wire [4:0] tap_exp = tap_desc[DLN_DESC_EXP_LSB+:5];
  wire signed [5:0] tap_exp_diff = $signed({1'b0, tap_exp}) - $signed({1'b0, prev_exp_q});
  wire tap_exp_close = (tap_exp_diff >= -6'sd2) && (tap_exp_diff <= 6'sd2);

  // A symbol that starts while the last one is open was cut short, so the
  // store no longer holds a whole symbol.
  wire start_prev_ok = prev_valid_q && !sym_open_q;
  wire start_pair = track && start_prev_ok && tap_desc[DLN_DESC_CPPAIR] && !tap_desc[DLN_DESC_P2] &&
      (tap_number == prev_number_q + 12'd1) && (tap_desc[DLN_DESC_BANK] == prev_bank_q) &&
      tap_exp_close;
  wire tap_start = tap_valid && tap_first;
  wire [INDEX_W-1:0] tap_index = tap_start ? {INDEX_W{1'b0}} : sym_index_q;
  wire tap_store = tap_valid && tap_loop && (tap_index < INDEX_LIMIT);
  wire tap_end = tap_valid && tap_last && (sym_open_q || tap_first);

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [5:0] sym_exp_diff = $signed({1'b0, sym_exp_q}) - $signed({1'b0, prev_exp_q});  // within 2
  /* verilator lint_on UNUSEDSIGNAL */

  // QUARTER OF THE TAP
  wire [14:0] quarter_q1 = tap_start ? {2'b00, tap_carriers[14:2]} : sym_q1_q;
  wire [14:0] quarter_q2 = tap_start ? {1'b0, tap_carriers[14:1]} : sym_q2_q;
  wire [14:0] quarter_q3 = tap_start ? ({2'b00, tap_carriers[14:2]} + {1'b0, tap_carriers[14:1]}) :
      sym_q3_q;
  wire [1:0] tap_quarter = (tap_carrier < quarter_q1) ? 2'd0 :
                           (tap_carrier < quarter_q2) ? 2'd1 :
                           (tap_carrier < quarter_q3) ? 2'd2 : 2'd3;

  // PREVIOUS-SYMBOL STORE
  // Each loop pilot reads its predecessor and writes itself in the next
  // cycle; taps come at most every other cycle, so the two never meet.
  reg                 st_write_q;
  reg [INDEX_W-1:0]   st_index_q;
  reg [23:0]          st_est_q;
  wire [23:0]         store_rdata;
  wire                unused_pair = &{1'b0, tap_carriers[0], st_index_q[INDEX_W-1]};

  dln_ram_sp #(
      .WIDTH(24),
      .DEPTH(DLN_CP_MAX)
  ) u_store (
      .clk  (clk),
      .en   (tap_store || st_write_q),
      .we   (st_write_q),
      .addr (st_write_q ? st_index_q[DLN_CP_ADDR_W-1:0] : tap_index[DLN_CP_ADDR_W-1:0]),
      .wmask({24{1'b1}}),
      .wdata(st_est_q),
      .rdata(store_rdata)
  );

  // PIPELINE
  // s1 store read, s2 first products, s3 second products, s4 sums
  reg        s1_valid_q;
  reg [1:0]  s1_quarter_q;
  reg        s2_valid_q;
  reg [1:0]  s2_quarter_q;
  reg [23:0] s2_prev_q;
  reg [23:0] s2_cur_q;
  reg        s3_valid_q;
  reg [1:0]  s3_quarter_q;
  reg        s4_valid_q;
  reg [1:0]  s4_quarter_q;

  wire signed [11:0] prev_i = s2_prev_q[11:0];
  wire signed [11:0] prev_q = s2_prev_q[23:12];
  wire signed [11:0] cur_i = s2_cur_q[11:0];
  wire signed [11:0] cur_q = s2_cur_q[23:12];

  // three multipliers serve the six products of a pilot over two cycles
  wire signed [11:0] mul_a0 = prev_i;
  wire signed [11:0] mul_b0 = s3_valid_q ? cur_q : cur_i;
  wire signed [11:0] mul_a1 = prev_q;
  wire signed [11:0] mul_b1 = s3_valid_q ? cur_i : cur_q;
  wire signed [11:0] mul_a2 = s3_valid_q ? cur_q : cur_i;
  wire signed [PRODUCT_W-1:0] mul_p0 = mul_a0 * mul_b0;
  wire signed [PRODUCT_W-1:0] mul_p1 = mul_a1 * mul_b1;
  wire signed [PRODUCT_W-1:0] mul_p2 = mul_a2 * mul_a2;

  reg signed [PRODUCT_W-1:0] prod0_q;
  reg signed [PRODUCT_W-1:0] prod1_q;
  reg signed [PRODUCT_W-1:0] prod2_q;

  reg signed [SUM_W-1:0] sum_re_q[0:3];
  reg signed [SUM_W-1:0] sum_im_q[0:3];
  reg [POWER_W-1:0] sum_power_q;

  wire signed [PRODUCT_W:0] real_term = $signed({prod0_q[PRODUCT_W-1], prod0_q}) +
      $signed({prod1_q[PRODUCT_W-1], prod1_q});
  wire signed [PRODUCT_W:0] imag_term = $signed({prod0_q[PRODUCT_W-1], prod0_q}) -
      $signed({prod1_q[PRODUCT_W-1], prod1_q});
  wire [POWER_W-1:0] power_term = {{(POWER_W - PRODUCT_W) {1'b0}}, prod2_q};

  // END OF SYMBOL
  reg [END_DELAY-1:0] end_q;
  reg                 end_pair_q;
  reg                 end_count_ok_q;

  integer quarter_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_open_q    <= 1'b0;
      sym_pair_q    <= 1'b0;
      sym_index_q   <= {INDEX_W{1'b0}};
      sym_filled_q  <= 4'd0;
      prev_valid_q  <= 1'b0;
      st_write_q    <= 1'b0;
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s4_valid_q    <= 1'b0;
      end_q         <= {END_DELAY{1'b0}};
      end_pair_q    <= 1'b0;
      end_count_ok_q <= 1'b0;
      pair_valid    <= 1'b0;
    end else if (clr) begin
      sym_open_q    <= 1'b0;
      sym_pair_q    <= 1'b0;
      sym_index_q   <= {INDEX_W{1'b0}};
      sym_filled_q  <= 4'd0;
      prev_valid_q  <= 1'b0;
      st_write_q    <= 1'b0;
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s4_valid_q    <= 1'b0;
      end_q         <= {END_DELAY{1'b0}};
      end_pair_q    <= 1'b0;
      end_count_ok_q <= 1'b0;
      pair_valid    <= 1'b0;
    end else begin
      // SYMBOL FRAMING
      if (tap_start) begin
        sym_pair_q   <= start_pair;
        sym_filled_q <= 4'd0;
        if (sym_open_q) begin
          prev_valid_q <= 1'b0;
        end
      end
      if (tap_store) begin
        sym_index_q <= tap_index + 1'b1;
        sym_filled_q[tap_quarter] <= 1'b1;
      end else if (tap_start) begin
        sym_index_q <= {INDEX_W{1'b0}};
      end
      if (tap_valid) begin
        sym_open_q <= !tap_last;
      end
      if (tap_end) begin
        end_pair_q     <= tap_start ? 1'b0 : sym_pair_q;
        end_count_ok_q <= (tap_index == prev_count_q) && (tap_index != {INDEX_W{1'b0}});
      end

      // PIPELINE VALIDS
      st_write_q <= tap_store;
      s1_valid_q <= tap_store;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      end_q      <= {end_q[END_DELAY-2:0], tap_end};

      // the store now holds this symbol, whole
      if (end_q[END_DELAY-1]) begin
        prev_valid_q <= 1'b1;
      end
      pair_valid <= end_q[END_DELAY-1] && end_pair_q && end_count_ok_q;
    end
  end

  // DATA PATH
  always @(posedge clk) begin
    if (tap_start) begin
      sym_q1_q     <= quarter_q1;
      sym_q2_q     <= quarter_q2;
      sym_q3_q     <= quarter_q3;
      sym_number_q <= tap_number;
      sym_bank_q   <= tap_desc[DLN_DESC_BANK];
      sym_exp_q    <= tap_exp;
      sym_log2_q   <= tap_desc[DLN_DESC_LOG2_LSB+:4];
      sym_warm_q   <= tap_desc[DLN_DESC_DISCARD] && tap_desc[DLN_DESC_WARM];
      for (quarter_e = 0; quarter_e < 4; quarter_e = quarter_e + 1) begin
        sum_re_q[quarter_e] <= {SUM_W{1'b0}};
        sum_im_q[quarter_e] <= {SUM_W{1'b0}};
      end
      sum_power_q <= {POWER_W{1'b0}};
    end
    if (tap_store) begin
      st_index_q   <= tap_index;
      st_est_q     <= tap_est;
      s1_quarter_q <= tap_quarter;
    end
    if (s1_valid_q) begin
      s2_prev_q    <= store_rdata;
      s2_cur_q     <= st_est_q;
      s2_quarter_q <= s1_quarter_q;
    end
    s3_quarter_q <= s2_quarter_q;
    s4_quarter_q <= s3_quarter_q;
    prod0_q <= mul_p0;
    prod1_q <= mul_p1;
    prod2_q <= mul_p2;

    // first products are re terms, second ones im terms; the symbol's first
    // tap clears the sums only before any of its loop pilots reach them
    if (s3_valid_q) begin
      sum_re_q[s3_quarter_q] <= sum_re_q[s3_quarter_q] +
          {{(SUM_W - PRODUCT_W - 1) {real_term[PRODUCT_W]}}, real_term};
      sum_power_q <= sum_power_q + power_term;
    end
    if (s4_valid_q) begin
      sum_im_q[s4_quarter_q] <= sum_im_q[s4_quarter_q] +
          {{(SUM_W - PRODUCT_W - 1) {imag_term[PRODUCT_W]}}, imag_term};
      sum_power_q <= sum_power_q + power_term;
    end

    // SYMBOL CLOSE
    if (end_q[END_DELAY-1]) begin
      prev_number_q   <= sym_number_q;
      prev_bank_q     <= sym_bank_q;
      prev_exp_q      <= sym_exp_q;
      prev_count_q    <= sym_index_q;
      prev_power_q    <= sum_power_q;
      pair_z          <= {sum_im_q[3], sum_re_q[3], sum_im_q[2], sum_re_q[2],
                          sum_im_q[1], sum_re_q[1], sum_im_q[0], sum_re_q[0]};
      pair_filled     <= sym_filled_q;
      pair_power_prev <= prev_power_q;
      pair_power_cur  <= sum_power_q;
      pair_exp_diff   <= sym_exp_diff[2:0];
      pair_log2       <= sym_log2_q;
      pair_warm       <= sym_warm_q;
    end
  end

endmodule
