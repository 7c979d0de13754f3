// Integer carrier-offset search with one McNair metric evaluator
module dln_trk_search #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    input wire       start,
    input wire       cancel,
    input wire [5:0] range,

    input wire [32*18-1:0] cfg_sym0,
    input wire [32*18-1:0] cfg_sym1,

    // WORK BUFFER
    input  wire        fft_work_valid,
    input  wire [47:0] fft_work_desc,
    input  wire [23:0] fft_rd_data,
    output reg         active,
    output wire        rd_en,
    output reg  [14:0] rd_addr,
    output reg         cp_en,
    output reg  [10:0] cp_addr,
    input  wire [15:0] cp_data,
    output reg         work_done,

    // RESULT
    output reg        done,
    output reg        no_pair,     // no two listed pilots close enough
    output reg [ 6:0] offset,
    output reg [31:0] offset_word
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_WAIT = 4'd1;
  localparam [3:0] ST_PASS = 4'd2;
  localparam [3:0] ST_ISSUE = 4'd3;
  localparam [3:0] ST_DRAIN = 4'd4;
  localparam [3:0] ST_MAG = 4'd5;
  localparam [3:0] ST_COMPARE = 4'd6;
  localparam [3:0] ST_FINISH = 4'd7;
  localparam [3:0] ST_RELEASE = 4'd8;
  localparam [3:0] ST_END = 4'd9;

  localparam integer ACC_W = 37;
  localparam integer MAG_W = 38;
  localparam integer CELL_W = 13;  // a turned 12-bit cell needs one more bit
  localparam integer PROD_W = 2 * CELL_W;
  localparam integer SPAN_LOG2 = 5;  // pairs more than N / 32 apart are left out
  localparam integer ELAPSED_W = 20;
  localparam [5:0] RANGE_MAX = 6'd32;
  localparam [ELAPSED_W-1:0] PASS_OVERHEAD = 20'd24;  // pipeline fill and evaluation
  localparam [6:0] ALIGN_LIMIT = 7'd40;  // exponent shift beyond which a metric is zero
  localparam integer PIPE_LEN = 16;
  localparam integer TURN_LEN = 12;  // stage of the turned cell

  localparam integer W_CARRIERS = 32 * DLN_S_CARRIERS;
  localparam integer W_TABLES = 32 * DLN_S_TABLES;
  localparam [11:0] CP_MAX = DLN_CP_MAX[11:0];

  reg [3:0] srch_state_q;
  reg srch_wait_low_q;
  reg [6:0] srch_step_q;  // candidate index j
  reg [6:0] srch_last_q;  // 2 * range
  reg [6:0] srch_offset_q;  // signed candidate
  reg [3:0] srch_log2_q;
  reg [4:0] srch_exp_q;
  reg [14:0] srch_k0_q;
  reg [11:0] srch_cp_len_q;
  reg [ELAPSED_W-1:0] srch_elapsed_q;
  reg [ELAPSED_W-1:0] srch_budget_q;
  reg [11:0] srch_pilot_q;
  reg srch_phase_q;
  reg srch_near_q;  // a pair within the span was summed

  // BEST CANDIDATE
  reg [MAG_W-1:0] best_mag_q;
  reg [4:0] best_exp_q;
  reg [6:0] best_offset_q;
  reg best_valid_q;
  reg [MAG_W-1:0] pass_mag_q;
  reg [ACC_W-1:0] abs_re_q;
  reg [ACC_W-1:0] abs_im_q;

  // METRIC PIPE
  reg rd_en_q;
  reg [PIPE_LEN-1:0] pipe_valid_q;
  reg [PIPE_LEN-1:0] pipe_first_q;
  reg [PIPE_LEN-1:0] pipe_ok_q;
  reg [PIPE_LEN-1:0] pipe_ref_q;
  reg [PIPE_LEN-1:0] pipe_sign_q;
  reg [PIPE_LEN-1:0] pipe_near_q;
  reg ref_prev_q;
  reg signed [CELL_W-1:0] cur_i_q;
  reg signed [CELL_W-1:0] cur_q_q;
  reg signed [CELL_W-1:0] prev_i_q;
  reg signed [CELL_W-1:0] prev_q_q;
  reg signed [PROD_W-1:0] prod_a0_q;
  reg signed [PROD_W-1:0] prod_a1_q;
  reg signed [PROD_W-1:0] prod_b0_q;
  reg signed [PROD_W-1:0] prod_b1_q;

  // WINDOW ADVANCE
  reg [3:0] adv_mant_q;
  reg [3:0] adv_exp_q;
  reg [3:0] srch_mantissa_q;
  reg [4:0] srch_scale_q;
  reg [14:0] carrier_prev_q;
  reg signed [ACC_W-1:0] acc_re_q;
  reg signed [ACC_W-1:0] acc_im_q;

  // BANK FIELDS
  wire load_bank = fft_work_desc[DLN_DESC_BANK];
  wire [DLN_SYM_W-1:0] load_cfg = load_bank ? cfg_sym1 : cfg_sym0;
  wire [11:0] load_cp_len = (load_cfg[W_TABLES+0+:12] > CP_MAX) ? CP_MAX : load_cfg[W_TABLES+0+:12];
  wire [3:0] load_log2 = fft_work_desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W];

  // candidate order 0, +1, -1, +2, -2, ...
  wire [6:0] step_half = (srch_step_q + 7'd1) >> 1;
  wire [6:0] step_offset = srch_step_q[0] ? step_half : (7'd0 - step_half);

  wire [ELAPSED_W-1:0] pass_length = {7'd0, srch_cp_len_q, 1'b0} + PASS_OVERHEAD;
  wire pass_fits = (srch_elapsed_q + pass_length) <= srch_budget_q;
  wire pipe_busy = (pipe_valid_q != {PIPE_LEN{1'b0}}) || cp_en || rd_en_q;

  // ADDRESS OF THE SHIFTED PILOT
  wire signed [17:0] addr_k0 = {3'd0, srch_k0_q};
  wire signed [17:0] addr_carrier = {3'd0, cp_data[14:0]};
  wire signed [17:0] addr_offset = {{11{srch_offset_q[6]}}, srch_offset_q};
  wire signed [17:0] addr_full = addr_k0 + addr_carrier + addr_offset;
  wire [17:0] addr_limit = 18'd1 << srch_log2_q;
  wire addr_ok = !addr_full[17] && (addr_full < $signed(addr_limit));

  // A read in the cycle the buffer is taken back is not sent.
  assign rd_en = rd_en_q && fft_work_valid;

  // PAIR SPACING
  wire [14:0] cp_carrier = cp_data[14:0];
  wire [14:0] pair_gap = cp_carrier - carrier_prev_q;
  wire [14:0] span_limit = 15'd1 << (srch_log2_q - SPAN_LOG2[3:0]);
  wire pair_near = (pair_gap <= span_limit);

  // WINDOW ADVANCE
  // as mantissa and exponent, rounded to nearest
  localparam integer LEADING_IN_W = 15;
  localparam integer LEADING_PLACE_W = 4;
  `include "dln_leading_one.vh"

  function automatic [7:0] advance_float;
    input [14:0] value;
    reg [ 3:0] top;
    reg [ 3:0] scale;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [14:0] shifted;  // the leading one and the four bits below it
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ 4:0] rounded;
    begin
      top = leading_one(value);
      if (top < 4'd4) begin
        advance_float = {4'd0, value[3:0]};
      end else begin
        scale = top - 4'd3;
        shifted = value >> (scale - 4'd1);
        rounded = {1'b0, shifted[4:1]} + {4'd0, shifted[0]};
        advance_float = rounded[4] ? {scale + 4'd1, 4'd8} : {scale, rounded[3:0]};
      end
    end
  endfunction

  // taken from the searched symbol, which was placed with it
  wire [7:0] adv_float = advance_float(fft_work_desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]);

  // TURN
  // Each cell is turned forward by 2 pi k a / N, with a the window advance held to four
  // significant bits, so that the product of neighbours loses the slope of the advance.
  wire signed [11:0] cell_i = pipe_ok_q[5] ? fft_rd_data[11:0] : 12'sd0;
  wire signed [11:0] cell_q = pipe_ok_q[5] ? fft_rd_data[23:12] : 12'sd0;
  wire signed [CELL_W-1:0] turn_i;
  wire signed [CELL_W-1:0] turn_q;

  dln_trk_turn u_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .mantissa  (srch_mantissa_q),
      .scale     (srch_scale_q),
      .carrier   (cp_carrier),
      .cell_valid(pipe_valid_q[5]),
      .cell_i    (cell_i),
      .cell_q    (cell_q),
      .turned_i  (turn_i),
      .turned_q  (turn_q)
  );

  // MULTIPLIERS
  // Two multipliers serve both halves of the conjugate product, one pilot per two cycles.
  wire mul_phase_b = pipe_valid_q[TURN_LEN+2];
  wire signed [CELL_W-1:0] mul0_a = mul_phase_b ? cur_q_q : cur_i_q;
  wire signed [CELL_W-1:0] mul0_b = prev_i_q;
  wire signed [CELL_W-1:0] mul1_a = mul_phase_b ? cur_i_q : cur_q_q;
  wire signed [CELL_W-1:0] mul1_b = prev_q_q;
  wire signed [PROD_W-1:0] mul0_p = mul0_a * mul0_b;
  wire signed [PROD_W-1:0] mul1_p = mul1_a * mul1_b;

  // SIGN EXTENSION
  wire signed [ACC_W-1:0] wide_a0 = {{(ACC_W - PROD_W) {prod_a0_q[PROD_W-1]}}, prod_a0_q};
  wire signed [ACC_W-1:0] wide_a1 = {{(ACC_W - PROD_W) {prod_a1_q[PROD_W-1]}}, prod_a1_q};
  wire signed [ACC_W-1:0] wide_b0 = {{(ACC_W - PROD_W) {prod_b0_q[PROD_W-1]}}, prod_b0_q};
  wire signed [ACC_W-1:0] wide_b1 = {{(ACC_W - PROD_W) {prod_b1_q[PROD_W-1]}}, prod_b1_q};
  wire signed [ACC_W-1:0] term_re = wide_a0 + wide_a1;
  wire signed [ACC_W-1:0] term_im = wide_b0 - wide_b1;

  // MAGNITUDE
  // max + min / 2 stands in for the modulus, within 12 percent
  wire [ACC_W-1:0] abs_re = acc_re_q[ACC_W-1] ? (~acc_re_q + 1'b1) : acc_re_q;
  wire [ACC_W-1:0] abs_im = acc_im_q[ACC_W-1] ? (~acc_im_q + 1'b1) : acc_im_q;
  wire [MAG_W-1:0] mag_max = (abs_re_q > abs_im_q) ? {1'b0, abs_re_q} : {1'b0, abs_im_q};
  wire [MAG_W-1:0] mag_min = (abs_re_q > abs_im_q) ? {1'b0, abs_im_q} : {1'b0, abs_re_q};
  wire [MAG_W-1:0] mag_est = mag_max + (mag_min >> 1);

  // EXPONENT ALIGNMENT
  wire [5:0] exp_diff_up = {1'b0, srch_exp_q} - {1'b0, best_exp_q};
  wire [5:0] exp_diff_down = {1'b0, best_exp_q} - {1'b0, srch_exp_q};
  wire exp_newer_up = (srch_exp_q >= best_exp_q);
  wire [6:0] align_shift = exp_newer_up ? {exp_diff_up, 1'b0} : {exp_diff_down, 1'b0};
  wire [MAG_W-1:0] best_aligned = !exp_newer_up ? best_mag_q :
                                  (align_shift >= ALIGN_LIMIT) ? {MAG_W{1'b0}} :
                                  best_mag_q >> align_shift;
  wire [MAG_W-1:0] pass_aligned = exp_newer_up ? pass_mag_q :
                                  (align_shift >= ALIGN_LIMIT) ? {MAG_W{1'b0}} :
                                  pass_mag_q >> align_shift;
  wire pass_better = !best_valid_q || (pass_aligned > best_aligned);

  // RESULT WORD
  wire [5:0] word_shift = 6'd32 - {2'b0, srch_log2_q};
  wire [31:0] result_word = {{25{best_offset_q[6]}}, best_offset_q} << word_shift;

  wire holding = fft_work_valid && !srch_wait_low_q && (srch_state_q != ST_IDLE) &&
                 (srch_state_q != ST_WAIT) && (srch_state_q != ST_RELEASE) &&
                 (srch_state_q != ST_END);

  wire pair_summed = pipe_valid_q[TURN_LEN+3] && !pipe_first_q[TURN_LEN+3] && pipe_near_q[TURN_LEN+3];

  wire unused_search = &{1'b0, load_cfg, pipe_ok_q[PIPE_LEN-1], pipe_ref_q[PIPE_LEN-1]};

  // CONTROL
  // Reset at a clock edge: active, cp_en and cp_addr reach pmap's CP table RAM,
  // whose inputs must not move between the fall of rst_n and the next edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      srch_state_q    <= ST_IDLE;
      srch_wait_low_q <= 1'b0;
      srch_step_q     <= 7'd0;
      srch_last_q     <= 7'd0;
      srch_offset_q   <= 7'd0;
      srch_log2_q     <= 4'd10;
      srch_exp_q      <= 5'd0;
      srch_k0_q       <= 15'd0;
      srch_cp_len_q   <= 12'd0;
      srch_elapsed_q  <= {ELAPSED_W{1'b0}};
      srch_budget_q   <= {ELAPSED_W{1'b0}};
      srch_pilot_q    <= 12'd0;
      srch_phase_q    <= 1'b0;
      srch_near_q     <= 1'b0;
      adv_mant_q      <= 4'd0;
      adv_exp_q       <= 4'd0;
      srch_mantissa_q <= 4'd0;
      srch_scale_q    <= 5'd0;
      best_mag_q      <= {MAG_W{1'b0}};
      best_exp_q      <= 5'd0;
      best_offset_q   <= 7'd0;
      best_valid_q    <= 1'b0;
      pass_mag_q      <= {MAG_W{1'b0}};
      abs_re_q        <= {ACC_W{1'b0}};
      abs_im_q        <= {ACC_W{1'b0}};
      active          <= 1'b0;
      cp_en           <= 1'b0;
      cp_addr         <= 11'd0;
      work_done       <= 1'b0;
      done            <= 1'b0;
      no_pair         <= 1'b0;
      offset          <= 7'd0;
      offset_word     <= 32'd0;
    end else if (sw_rst) begin
      srch_state_q    <= ST_IDLE;
      srch_wait_low_q <= 1'b0;
      active          <= 1'b0;
      cp_en           <= 1'b0;
      work_done       <= 1'b0;
      done            <= 1'b0;
      no_pair         <= 1'b0;
      offset          <= 7'd0;
      offset_word     <= 32'd0;
    end else begin
      work_done  <= 1'b0;
      done       <= 1'b0;
      no_pair    <= 1'b0;
      cp_en      <= 1'b0;
      adv_mant_q <= adv_float[3:0];
      adv_exp_q  <= adv_float[7:4];
      if (!fft_work_valid) begin
        srch_wait_low_q <= 1'b0;
      end
      if (pair_summed) begin
        srch_near_q <= 1'b1;
      end
      if (srch_elapsed_q != {ELAPSED_W{1'b1}}) begin
        srch_elapsed_q <= srch_elapsed_q + 1'b1;
      end

      case (srch_state_q)
        ST_IDLE: begin
          if (start) begin
            active        <= 1'b1;
            srch_step_q   <= 7'd0;
            srch_last_q   <= {((range > RANGE_MAX) ? RANGE_MAX : range), 1'b0};
            best_valid_q  <= 1'b0;
            best_offset_q <= 7'd0;
            srch_near_q   <= 1'b0;
            srch_state_q  <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (fft_work_valid && !srch_wait_low_q && !work_done) begin
            srch_log2_q <= load_log2;
            srch_exp_q <= fft_work_desc[DLN_DESC_EXP_LSB+:DLN_EXP_W];
            srch_k0_q <= load_cfg[W_CARRIERS+0+:15];
            srch_cp_len_q <= load_cp_len;
            srch_elapsed_q <= {ELAPSED_W{1'b0}};
            // four and a half symbol lengths after the transform
            srch_budget_q  <= ({{(ELAPSED_W - 1) {1'b0}}, 1'b1} << ({1'b0, load_log2} + 5'd2)) +
                              ({{(ELAPSED_W - 1) {1'b0}}, 1'b1} << ({1'b0, load_log2} - 5'd1));
            srch_state_q <= ST_PASS;
          end
        end

        // The offset is registered a cycle after the descriptor, which can
        // change in the cycle the buffer becomes valid, so it is taken here.
        ST_PASS: begin
          srch_mantissa_q <= adv_mant_q;
          srch_scale_q <= {1'b0, adv_exp_q} + 5'd16 - {1'b0, srch_log2_q};
          srch_offset_q <= step_offset;
          srch_pilot_q <= 12'd0;
          srch_phase_q <= 1'b0;
          // The first pass on a buffer always fits, because the longest list takes 4,120
          // cycles and the smallest budget is 4,608.
          if (!pass_fits) begin
            work_done       <= 1'b1;
            srch_wait_low_q <= 1'b1;
            srch_state_q    <= ST_WAIT;
          end else begin
            srch_state_q <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          srch_phase_q <= !srch_phase_q;
          if (srch_pilot_q == srch_cp_len_q) begin
            srch_state_q <= ST_DRAIN;
          end else if (!srch_phase_q) begin
            cp_en        <= 1'b1;
            cp_addr      <= {{(11 - DLN_CP_ADDR_W) {1'b0}}, srch_pilot_q[DLN_CP_ADDR_W-1:0]};
            srch_pilot_q <= srch_pilot_q + 12'd1;
          end
        end

        ST_DRAIN: begin
          if (!pipe_busy) begin
            abs_re_q     <= abs_re;
            abs_im_q     <= abs_im;
            srch_state_q <= ST_MAG;
          end
        end

        ST_MAG: begin
          pass_mag_q   <= mag_est;
          srch_state_q <= ST_COMPARE;
        end

        ST_COMPARE: begin
          if (pass_better) begin
            best_mag_q    <= pass_mag_q;
            best_exp_q    <= srch_exp_q;
            best_offset_q <= srch_offset_q;
            best_valid_q  <= 1'b1;
          end
          // every candidate sums the same pairs, so one empty pass ends the search
          if ((srch_step_q == srch_last_q) || !srch_near_q) begin
            srch_state_q <= ST_FINISH;
          end else begin
            srch_step_q  <= srch_step_q + 7'd1;
            srch_state_q <= ST_PASS;
          end
        end

        ST_FINISH: begin
          if (srch_near_q) begin
            offset      <= best_offset_q;
            offset_word <= result_word;
          end
          work_done       <= fft_work_valid;
          srch_wait_low_q <= fft_work_valid;
          srch_state_q    <= ST_END;
        end

        ST_RELEASE: begin
          if (!srch_wait_low_q) begin
            active       <= 1'b0;
            srch_state_q <= ST_IDLE;
          end
        end

        ST_END: begin
          if (!srch_wait_low_q) begin
            active       <= 1'b0;
            done         <= srch_near_q;
            no_pair      <= !srch_near_q;
            srch_state_q <= ST_IDLE;
          end
        end

        default: begin
          srch_state_q <= ST_IDLE;
        end
      endcase

      // a buffer that leaves in mid-pass takes the pass with it
      if (!fft_work_valid && ((srch_state_q == ST_PASS) || (srch_state_q == ST_ISSUE) ||
                              (srch_state_q == ST_DRAIN) || (srch_state_q == ST_MAG))) begin
        cp_en        <= 1'b0;
        srch_state_q <= ST_WAIT;
      end

      if (cancel && (srch_state_q != ST_IDLE) && (srch_state_q != ST_RELEASE)) begin
        cp_en <= 1'b0;
        if (holding) begin
          work_done <= 1'b1;
        end
        srch_wait_low_q <= holding || srch_wait_low_q;
        srch_state_q    <= ST_RELEASE;
      end
    end
  end

  // METRIC PIPE
  // Counted from the table read: cycle 2 has the entry, 3 reads the cell, 6 has it and starts
  // its turn, 13 has the turned cell, 14 and 15 multiply, 16 accumulates.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q   <= {PIPE_LEN{1'b0}};
      pipe_first_q   <= {PIPE_LEN{1'b0}};
      pipe_ok_q      <= {PIPE_LEN{1'b0}};
      pipe_ref_q     <= {PIPE_LEN{1'b0}};
      pipe_near_q    <= {PIPE_LEN{1'b0}};
      rd_en_q        <= 1'b0;
      rd_addr        <= 15'd0;
      pipe_sign_q    <= {PIPE_LEN{1'b0}};
      ref_prev_q     <= 1'b0;
      carrier_prev_q <= 15'd0;
      cur_i_q        <= {CELL_W{1'b0}};
      cur_q_q        <= {CELL_W{1'b0}};
      prev_i_q       <= {CELL_W{1'b0}};
      prev_q_q       <= {CELL_W{1'b0}};
      prod_a0_q      <= {PROD_W{1'b0}};
      prod_a1_q      <= {PROD_W{1'b0}};
      prod_b0_q      <= {PROD_W{1'b0}};
      prod_b1_q      <= {PROD_W{1'b0}};
      acc_re_q       <= {ACC_W{1'b0}};
      acc_im_q       <= {ACC_W{1'b0}};
    end else if (sw_rst || !fft_work_valid) begin
      pipe_valid_q <= {PIPE_LEN{1'b0}};
      rd_en_q      <= 1'b0;
    end else begin
      pipe_valid_q   <= {pipe_valid_q[PIPE_LEN-2:0], cp_en};
      pipe_first_q   <= {pipe_first_q[PIPE_LEN-2:0], (cp_addr == 11'd0)};
      pipe_ok_q      <= {pipe_ok_q[PIPE_LEN-2:0], 1'b0};
      pipe_ref_q     <= {pipe_ref_q[PIPE_LEN-2:0], 1'b0};
      pipe_near_q    <= {pipe_near_q[PIPE_LEN-2:0], 1'b0};
      pipe_sign_q    <= {pipe_sign_q[PIPE_LEN-2:0], 1'b0};

      // table entry
      rd_en_q        <= pipe_valid_q[1] && addr_ok;
      rd_addr        <= addr_full[14:0];
      pipe_ok_q[2]   <= addr_ok;
      pipe_ref_q[2]  <= cp_data[15];
      pipe_near_q[2] <= pair_near;
      if (pipe_valid_q[1]) begin
        carrier_prev_q <= cp_carrier;
      end

      // turned cell
      if (pipe_valid_q[TURN_LEN]) begin
        cur_i_q                 <= turn_i;
        cur_q_q                 <= turn_q;
        prev_i_q                <= cur_i_q;
        prev_q_q                <= cur_q_q;
        pipe_sign_q[TURN_LEN+1] <= pipe_ref_q[TURN_LEN] ^ ref_prev_q;
        ref_prev_q              <= pipe_ref_q[TURN_LEN];
      end

      // products
      if (pipe_valid_q[TURN_LEN+1]) begin
        prod_a0_q <= mul0_p;
        prod_a1_q <= mul1_p;
      end
      if (pipe_valid_q[TURN_LEN+2]) begin
        prod_b0_q <= mul0_p;
        prod_b1_q <= mul1_p;
      end

      // accumulate the pairs that are close enough
      if (srch_state_q == ST_PASS) begin
        acc_re_q <= {ACC_W{1'b0}};
        acc_im_q <= {ACC_W{1'b0}};
      end else if (pipe_valid_q[TURN_LEN+3] && !pipe_first_q[TURN_LEN+3] &&
                   pipe_near_q[TURN_LEN+3]) begin
        acc_re_q <= pipe_sign_q[TURN_LEN+3] ? acc_re_q - term_re : acc_re_q + term_re;
        acc_im_q <= pipe_sign_q[TURN_LEN+3] ? acc_im_q - term_im : acc_im_q + term_im;
      end
    end
  end

endmodule
