// Preamble signature decoder with integer offset search and minimum-distance choice
module dln_sig #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    // only the decoder's words of the acquisition bus are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [511:0] cfg_acq,
    /* verilator lint_on UNUSEDSIGNAL */

    // ACQUISITION STATE
    input wire sync_tracking,
    input wire sync_stop,

    // TABLE PORT
    input  wire        tbl_req,
    input  wire        tbl_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] tbl_addr,   // decoded by csr, word index used here
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] tbl_wdata,
    output wire        tbl_ack,
    output wire [31:0] tbl_rdata,

    // CAPTURE BANKS AND TRANSFORM
    input  wire        pre_cap_ready,
    input  wire [31:0] pre_cap_index,
    input  wire [31:0] pre_cap_frac,
    output wire        sig_fft_req,
    input  wire        fft_pre_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // the decision uses signs and relative powers only, so the exponent is not needed
    input  wire [ 4:0] fft_pre_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 3:0] sig_cap_en,
    output wire [31:0] sig_cap_addr,
    input  wire [95:0] cap_rdata,
    output wire        sig_cap_release,

    // RESULT
    output wire        sig_done,
    output wire [ 2:0] sig_s1,
    output wire [ 3:0] sig_s2,
    output wire [ 6:0] sig_dist1,
    output wire [ 8:0] sig_dist2,
    output wire [ 6:0] sig_int_offset,
    output wire [ 3:0] sig_size_log2,
    output wire        sig_strong,
    output wire        sig_size_ok,
    output wire [31:0] sig_index,
    output wire [31:0] sig_frac_word
);

  // shared include files define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "dln_defs.vh"
  `include "dln_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam integer BINS = 1024;
  localparam integer POS_W = 12;  // signed bin position with pre-roll
  localparam integer OFFSETS = 22;  // offsets evaluated per pass
  localparam integer RANGE_MAX = 32;
  localparam integer NARROW_MAX = 10;  // one pass of the evaluator
  localparam integer OFF_W = 7;
  localparam integer ACC_W = 28;
  localparam integer POWER_DROP = 6;  // power LSBs dropped before accumulation
  localparam integer ACTIVE = 384;
  localparam integer K_W = 9;
  localparam integer S1_COUNT = 8;
  localparam integer S2_COUNT = 16;
  localparam integer S1_LEN = 64;
  localparam integer S2_END = 320;
  localparam integer D1_W = 8;
  localparam integer D2_W = 9;
  localparam integer SIG_W = 24;
  localparam integer SIG_DEPTH = 256;
  localparam integer SIG_ADDR_W = 8;
  localparam integer TBL_AGE_LIMIT = 7;  // data-path cycles a waiting table access tolerates
  localparam integer SCR_W = 16;
  localparam integer REF_W = 22;  // 384 real parts of 12 bits
  localparam signed [POS_W-1:0] PREROLL_START = 12'sd1 - OFFSETS[POS_W-1:0];
  localparam [SIG_ADDR_W-1:0] S2_BASE = S1_LEN[SIG_ADDR_W-1:0];  // word of the first S2 bit
  localparam [SIG_ADDR_W-1:0] S1_WRAP = S2_END[SIG_ADDR_W-1:0];  // second S1 copy restarts at word 0
  localparam [K_W:0] K_ACTIVE = ACTIVE[K_W:0];
  localparam [K_W:0] K_S1_LEN = S1_LEN[K_W:0];
  localparam [K_W:0] K_S2_END = S2_END[K_W:0];
  localparam [3:0] AGE_LIMIT = TBL_AGE_LIMIT[3:0];
  localparam [3:0] SIZE_MIN = DLN_FFT_MIN_LOG2[3:0];
  localparam [3:0] SIZE_MAX = FFT_MAX_LOG2[3:0];
  localparam [4:0] PICK_LAST = OFFSETS[4:0] - 5'd1;
  localparam [4:0] SELECT_LAST = S2_COUNT[4:0] - 5'd1;
  localparam [4:0] S1_COUNT_IDX = S1_COUNT[4:0];
  localparam signed [OFF_W:0] OFFSETS_STEP = OFFSETS[OFF_W:0];
  localparam signed [POS_W-1:0] POS_BINS = BINS[POS_W-1:0];
  localparam signed [POS_W-1:0] POS_LAST = POS_BINS - 12'sd1;

  // states
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_FFT = 4'd1;
  localparam [ST_W-1:0] ST_CORR = 4'd2;
  localparam [ST_W-1:0] ST_PICK = 4'd3;
  localparam [ST_W-1:0] ST_DECODE = 4'd4;
  localparam [ST_W-1:0] ST_DIST = 4'd5;
  localparam [ST_W-1:0] ST_SELECT = 4'd6;
  localparam [ST_W-1:0] ST_DONE = 4'd7;
  localparam [ST_W-1:0] ST_RELEASE = 4'd8;

  // CONFIGURATION
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cfg_sig_word = cfg_acq[32*DLN_A_SIG+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] cfg_scr_word = cfg_acq[32*DLN_A_SIG_SCR+:32];
  wire [63:0] cfg_size_map = {cfg_acq[32*DLN_A_SIZE_MAP1+:32], cfg_acq[32*DLN_A_SIZE_MAP0+:32]};
  wire [5:0] cfg_range_raw = cfg_sig_word[5:0];
  wire [6:0] cfg_thr1 = cfg_sig_word[14:8];
  wire [8:0] cfg_thr2 = cfg_sig_word[24:16];
  wire [SCR_W-1:0] cfg_scr_taps = cfg_scr_word[15:0];
  wire [SCR_W-1:0] cfg_scr_init = cfg_scr_word[31:16];

  wire [4:0] cfg_narrow_raw = cfg_sig_word[30:26];

  // SEARCH RANGE
  // Once an accepted decode's integer offset is in the frequency word, later
  // preambles sit near zero and one pass of the evaluator covers them. The
  // range is taken at the capture so that a change mid-search has no effect.
  reg narrow_q;  // narrow range for the next capture
  reg [5:0] range_q;  // range of the running search

  wire [5:0] full_range = (cfg_range_raw > RANGE_MAX[5:0]) ? RANGE_MAX[5:0] : cfg_range_raw;
  wire [5:0] narrow_range = (cfg_narrow_raw > NARROW_MAX[4:0]) ? NARROW_MAX[5:0] :
      {1'b0, cfg_narrow_raw};
  wire signed [OFF_W-1:0] range_lo = -$signed({1'b0, range_q});
  wire signed [OFF_W-1:0] range_hi = $signed({1'b0, range_q});

  // CONTROL STATE
  reg [ST_W-1:0] sig_state_q;
  reg cap_seen_q;
  reg sig_fft_req_q;
  reg sig_release_q;
  reg sig_done_q;

  wire cap_rise = pre_cap_ready && !cap_seen_q;

  // BIN STREAM
  reg stream_run_q;
  reg signed [POS_W-1:0] stream_position_q;
  reg signed [OFF_W-1:0] pass_base_q;
  reg signed [OFF_W-1:0] best_off_q;
  reg [ACC_W-1:0] best_metric_q;
  reg best_found_q;
  reg [4:0] pick_index_q;

  wire decode_mode = (sig_state_q == ST_DECODE);
  wire signed [OFF_W-1:0] stream_shift = decode_mode ? best_off_q : pass_base_q;
  wire signed [POS_W-1:0] map_index_s0 = stream_position_q - {{(POS_W - OFF_W) {stream_shift[OFF_W-1]}}, stream_shift};
  wire map_in_range_s0 = (map_index_s0 >= 0) && (map_index_s0 < POS_BINS);
  wire stream_inside_s0 = (stream_position_q >= 0);

  // preamble carrier map, one flop per bin
  reg [BINS-1:0] pmap_bits_q;
  wire map_bit_s0 = map_in_range_s0 && pmap_bits_q[map_index_s0[9:0]];

  // capture-bank position of the shifted bin
  wire [9:0] bin_unshifted_s0 = stream_position_q[9:0] ^ 10'h200;
  wire [1:0] bin_bank_s0 = bin_unshifted_s0[1:0] + bin_unshifted_s0[3:2] + bin_unshifted_s0[5:4] +
      bin_unshifted_s0[7:6] + bin_unshifted_s0[9:8];
  wire [7:0] bin_addr_s0 = {
    bin_unshifted_s0[1:0], bin_unshifted_s0[3:2], bin_unshifted_s0[5:4], bin_unshifted_s0[7:6]
  };
  wire stream_read_s0 = stream_run_q && stream_inside_s0;

  // PIPELINE REGISTERS
  reg stream_valid_s1;
  reg stream_inside_s1;
  reg stream_bit_s1;
  reg [1:0] stream_bank_s1;
  reg stream_valid_s2;
  reg stream_inside_s2;
  reg stream_bit_s2;
  reg signed [11:0] bin_i_s2;
  reg signed [11:0] bin_q_s2;
  reg stream_valid_s3;
  reg stream_inside_s3;
  reg stream_bit_s3;
  reg stream_first_s3;
  reg stream_negative_s3;
  reg signed [23:0] mul_a_s3;
  reg signed [23:0] mul_b_s3;
  reg signed [11:0] bin_i_s3;
  reg signed [11:0] bin_i_s4;
  reg stream_valid_s4;
  reg stream_inside_s4;
  reg stream_bit_s4;
  reg stream_first_s4;
  reg stream_negative_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [24:0] sum_s4;  // power LSBs are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [11:0] prev_i_q;
  reg signed [11:0] prev_q_q;
  reg [K_W:0] active_count_q;

  wire stream_busy = stream_run_q || stream_valid_s1 || stream_valid_s2 || stream_valid_s3 || stream_valid_s4;

  // ACCUMULATORS
  reg [ACC_W-1:0] metric_q[0:OFFSETS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [OFFSETS-1:0] metric_window_q;  // top bit shifts out
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OFFSETS-1:0] metric_window_next = {metric_window_q[OFFSETS-2:0], stream_bit_s4};
  wire [ACC_W-1:0] metric_power_s4 = {{(ACC_W - 24 + POWER_DROP) {1'b0}}, sum_s4[23:POWER_DROP]};

  // DECODED BITS
  reg [ACTIVE-1:0] bits_q;
  reg reference_sign_q;  // running product of the differential signs
  reg first_negative_q;
  reg signed [REF_W-1:0] reference_sum_q;
  reg [SCR_W-1:0] scrambler_q;
  reg [K_W:0] bit_count_q;
  wire bit_raw_s4 = stream_first_s4 ? stream_negative_s4 : sum_s4[24];
  wire bit_take_s4 = decode_mode && stream_valid_s4 && stream_inside_s4 && stream_bit_s4 && (bit_count_q < K_ACTIVE);
  wire scrambler_feedback = ^(scrambler_q & cfg_scr_taps);

  // SIGNATURE RAM AND TABLE ARBITRATION
  reg [K_W:0] distance_k_q;
  reg tbl_busy_q;
  reg tbl_ack_q;
  reg [31:0] tbl_rdata_q;
  reg [3:0] tbl_age_q;
  reg tbl_ram_rd_q;

  wire tbl_is_map = tbl_addr[10];
  wire tbl_pending = tbl_req && !tbl_busy_q && !tbl_ack_q;
  wire distance_want = (sig_state_q == ST_DIST) && (distance_k_q < K_ACTIVE);
  wire tbl_grant = tbl_pending && (tbl_is_map || !distance_want || (tbl_age_q >= AGE_LIMIT));
  wire tbl_ram_grant = tbl_grant && !tbl_is_map;
  wire distance_issue = distance_want && !tbl_ram_grant;

  wire [SIG_ADDR_W-1:0] distance_addr = (distance_k_q < K_S1_LEN) ? distance_k_q[SIG_ADDR_W-1:0] :
      (distance_k_q < K_S2_END) ? (distance_k_q[SIG_ADDR_W-1:0] - S2_BASE) :
      (distance_k_q[SIG_ADDR_W-1:0] - S1_WRAP);
  wire distance_is_s2 = (distance_k_q >= K_S1_LEN) && (distance_k_q < K_S2_END);

  wire ram_en = tbl_ram_grant || distance_issue;
  wire ram_we = tbl_ram_grant && tbl_we;
  wire [SIG_ADDR_W-1:0] ram_addr = distance_issue ? distance_addr : tbl_addr[9:2];
  wire [SIG_W-1:0] ram_rdata;

  dln_ram_sp #(
      .WIDTH(SIG_W),
      .DEPTH(SIG_DEPTH)
  ) u_sig_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wmask({SIG_W{1'b1}}),
      .wdata(tbl_wdata[SIG_W-1:0]),
      .rdata(ram_rdata)
  );

  // HAMMING PIPELINE
  reg distance_valid_h1;
  reg distance_bit_h1;
  reg distance_s2_h1;
  reg distance_valid_h2;
  reg distance_bit_h2;
  reg distance_s2_h2;
  reg [SIG_W-1:0] distance_word_h2;
  reg [D1_W-1:0] distance1_q[0:S1_COUNT-1];
  reg [D2_W-1:0] distance2_q[0:S2_COUNT-1];
  wire distance_busy = distance_want || distance_valid_h1 || distance_valid_h2;

  // SELECTION
  reg [4:0] select_index_q;
  reg [2:0] best1_q;
  reg [3:0] best2_q;
  reg [D1_W-1:0] best_distance1_q;
  reg [D2_W-1:0] best_distance2_q;

  // RESULT REGISTERS
  reg [31:0] cap_index_q;
  reg [31:0] cap_frac_q;
  reg [3:0] size_log2_q;
  reg size_ok_q;
  reg strong_q;

  wire [3:0] size_entry = cfg_size_map[{best2_q, 2'b00}+:4];
  // the upper bound is always met in the large build
  /* verilator lint_off CMPCONST */
  wire size_in_build = (size_entry <= SIZE_MAX);
  /* verilator lint_on CMPCONST */
  wire size_valid = (size_entry >= SIZE_MIN) && size_in_build;
  wire decode_strong = (best_distance1_q <= {1'b0, cfg_thr1}) && (best_distance2_q <= cfg_thr2);

  // FSM
  wire pick_last = (pick_index_q == PICK_LAST);
  wire signed [OFF_W-1:0] pick_offset = pass_base_q + $signed({2'b00, pick_index_q});
  wire pick_in_range = (pick_offset <= range_hi);
  wire [ACC_W-1:0] pick_metric = metric_q[(pick_index_q > PICK_LAST) ? PICK_LAST : pick_index_q];
  wire signed [OFF_W:0] next_base = {pass_base_q[OFF_W-1], pass_base_q} + OFFSETS_STEP;
  wire select_last = (select_index_q == SELECT_LAST);

  integer j;

  // Reset at a clock edge: the state and distance counter decide the signature
  // RAM's read, whose inputs must not move between the fall of rst_n and the
  // next edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      sig_state_q       <= ST_IDLE;
      cap_seen_q        <= 1'b0;
      sig_fft_req_q     <= 1'b0;
      sig_release_q     <= 1'b0;
      sig_done_q        <= 1'b0;
      stream_run_q      <= 1'b0;
      stream_position_q <= {POS_W{1'b0}};
      pass_base_q       <= {OFF_W{1'b0}};
      best_off_q        <= {OFF_W{1'b0}};
      best_metric_q     <= {ACC_W{1'b0}};
      best_found_q      <= 1'b0;
      pick_index_q      <= 5'd0;
      distance_k_q      <= {(K_W + 1) {1'b0}};
      select_index_q    <= 5'd0;
      cap_index_q       <= 32'd0;
      cap_frac_q        <= 32'd0;
      range_q           <= 6'd0;
    end else if (sw_rst) begin
      sig_state_q    <= ST_IDLE;
      cap_seen_q     <= 1'b0;
      sig_fft_req_q  <= 1'b0;
      sig_release_q  <= 1'b0;
      sig_done_q     <= 1'b0;
      stream_run_q   <= 1'b0;
      pick_index_q   <= 5'd0;
      distance_k_q   <= {(K_W + 1) {1'b0}};
      select_index_q <= 5'd0;
    end else begin
      sig_release_q <= 1'b0;
      sig_done_q    <= 1'b0;
      if (!pre_cap_ready) begin
        cap_seen_q <= 1'b0;
      end

      if (stream_run_q) begin
        stream_position_q <= stream_position_q + 1'b1;
        if (stream_position_q == POS_LAST) begin
          stream_run_q <= 1'b0;
        end
      end

      case (sig_state_q)
        ST_IDLE: begin
          if (cap_rise) begin
            range_q       <= narrow_q ? narrow_range : full_range;
            cap_seen_q    <= 1'b1;
            sig_fft_req_q <= 1'b1;
            cap_index_q   <= pre_cap_index;
            cap_frac_q    <= pre_cap_frac;
            sig_state_q   <= ST_FFT;
          end
        end

        ST_FFT: begin
          if (fft_pre_done) begin
            sig_fft_req_q <= 1'b0;
            pass_base_q   <= range_lo;
            best_found_q  <= 1'b0;
            best_off_q    <= {OFF_W{1'b0}};
            stream_run_q    <= 1'b1;
            stream_position_q    <= PREROLL_START;
            sig_state_q   <= ST_CORR;
          end
        end

        ST_CORR: begin
          if (!stream_busy) begin
            pick_index_q <= 5'd0;
            sig_state_q  <= ST_PICK;
          end
        end

        ST_PICK: begin
          if (pick_in_range && (!best_found_q || (pick_metric > best_metric_q))) begin
            best_found_q  <= 1'b1;
            best_metric_q <= pick_metric;
            best_off_q    <= pick_offset;
          end
          pick_index_q <= pick_index_q + 1'b1;
          if (pick_last) begin
            if (next_base > $signed({range_hi[OFF_W-1], range_hi})) begin
              stream_run_q <= 1'b1;
              stream_position_q <= {POS_W{1'b0}};
              sig_state_q <= ST_DECODE;
            end else begin
              pass_base_q <= next_base[OFF_W-1:0];
              stream_run_q <= 1'b1;
              stream_position_q <= PREROLL_START;
              sig_state_q <= ST_CORR;
            end
          end
        end

        ST_DECODE: begin
          if (!stream_busy) begin
            distance_k_q <= {(K_W + 1) {1'b0}};
            sig_state_q  <= ST_DIST;
          end
        end

        ST_DIST: begin
          if (distance_issue) begin
            distance_k_q <= distance_k_q + 1'b1;
          end
          if (!distance_busy) begin
            select_index_q <= 5'd0;
            sig_state_q    <= ST_SELECT;
          end
        end

        ST_SELECT: begin
          select_index_q <= select_index_q + 1'b1;
          if (select_last) begin
            sig_state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          sig_done_q  <= 1'b1;
          sig_state_q <= ST_RELEASE;
        end

        ST_RELEASE: begin
          sig_release_q <= 1'b1;
          sig_state_q   <= ST_IDLE;
        end

        default: sig_state_q <= ST_IDLE;
      endcase
    end
  end

  // STREAM PIPELINE VALIDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_s1 <= 1'b0;
      stream_valid_s2 <= 1'b0;
      stream_valid_s3 <= 1'b0;
      stream_valid_s4 <= 1'b0;
    end else if (sw_rst) begin
      stream_valid_s1 <= 1'b0;
      stream_valid_s2 <= 1'b0;
      stream_valid_s3 <= 1'b0;
      stream_valid_s4 <= 1'b0;
    end else begin
      stream_valid_s1 <= stream_run_q;
      stream_valid_s2 <= stream_valid_s1;
      stream_valid_s3 <= stream_valid_s2;
      stream_valid_s4 <= stream_valid_s3;
    end
  end

  // STREAM PIPELINE DATA
  reg [23:0] cap_word_s1;
  always @* begin
    case (stream_bank_s1)
      2'd0: cap_word_s1 = cap_rdata[23:0];
      2'd1: cap_word_s1 = cap_rdata[47:24];
      2'd2: cap_word_s1 = cap_rdata[71:48];
      default: cap_word_s1 = cap_rdata[95:72];
    endcase
  end
  wire mul_power_s2 = !decode_mode;
  wire signed [11:0] mul_a_left = bin_i_s2;
  wire signed [11:0] mul_a_right = mul_power_s2 ? bin_i_s2 : prev_i_q;
  wire signed [11:0] mul_b_left = bin_q_s2;
  wire signed [11:0] mul_b_right = mul_power_s2 ? bin_q_s2 : prev_q_q;
  wire active_s2 = stream_valid_s2 && stream_inside_s2 && stream_bit_s2;

  always @(posedge clk) begin
    stream_inside_s1   <= stream_inside_s0;
    stream_bit_s1      <= map_bit_s0;
    stream_bank_s1     <= bin_bank_s0;

    stream_inside_s2   <= stream_inside_s1;
    stream_bit_s2      <= stream_bit_s1;
    bin_i_s2           <= cap_word_s1[11:0];
    bin_q_s2           <= cap_word_s1[23:12];

    stream_inside_s3   <= stream_inside_s2;
    stream_bit_s3      <= stream_bit_s2;
    stream_first_s3    <= (active_count_q == 0);
    stream_negative_s3 <= bin_i_s2[11];
    bin_i_s3           <= bin_i_s2;
    mul_a_s3           <= mul_a_left * mul_a_right;
    mul_b_s3           <= mul_b_left * mul_b_right;

    stream_inside_s4   <= stream_inside_s3;
    stream_bit_s4      <= stream_bit_s3;
    stream_first_s4    <= stream_first_s3;
    stream_negative_s4 <= stream_negative_s3;
    bin_i_s4           <= bin_i_s3;
    sum_s4             <= {mul_a_s3[23], mul_a_s3} + {mul_b_s3[23], mul_b_s3};
  end

  // previous active bin for the differential product
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_i_q       <= 12'sd0;
      prev_q_q       <= 12'sd0;
      active_count_q <= {(K_W + 1) {1'b0}};
    end else if (sw_rst || (sig_state_q == ST_PICK)) begin
      active_count_q <= {(K_W + 1) {1'b0}};
    end else if (active_s2) begin
      prev_i_q <= bin_i_s2;
      prev_q_q <= bin_q_s2;
      if (active_count_q != {(K_W + 1) {1'b1}}) begin
        active_count_q <= active_count_q + 1'b1;
      end
    end
  end

  // OFFSET METRIC ACCUMULATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_window_q <= {OFFSETS{1'b0}};
      for (j = 0; j < OFFSETS; j = j + 1) begin
        metric_q[j] <= {ACC_W{1'b0}};
      end
    end else if (sw_rst || (sig_state_q == ST_FFT) || ((sig_state_q == ST_PICK) && pick_last)) begin
      metric_window_q <= {OFFSETS{1'b0}};
      for (j = 0; j < OFFSETS; j = j + 1) begin
        metric_q[j] <= {ACC_W{1'b0}};
      end
    end else if (!decode_mode && stream_valid_s4) begin
      metric_window_q <= metric_window_next;
      if (stream_inside_s4) begin
        for (j = 0; j < OFFSETS; j = j + 1) begin
          if (metric_window_next[j]) begin
            metric_q[j] <= metric_q[j] + metric_power_s4;
          end
        end
      end
    end
  end

  // DIFFERENTIAL BITS AND DESCRAMBLING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrambler_q <= {SCR_W{1'b0}};
      bit_count_q <= {(K_W + 1) {1'b0}};
    end else if (sw_rst || (sig_state_q == ST_PICK)) begin
      scrambler_q <= cfg_scr_init;
      bit_count_q <= {(K_W + 1) {1'b0}};
    end else if (bit_take_s4) begin
      scrambler_q <= {scrambler_feedback, scrambler_q[SCR_W-1:1]};
      bit_count_q <= bit_count_q + 1'b1;
    end
  end

  // FIRST CELL REFERENCE
  // s_0 is the only bit carried by an absolute phase, and one sample of timing error
  // turns a cell at the band edge by up to 180 degrees. The first cell's sign is
  // therefore taken from all cells combined with their differential signs, which
  // averages the timing ramp around the band centre.
  wire reference_sign_s4 = stream_first_s4 ? 1'b0 : (reference_sign_q ^ sum_s4[24]);
  wire signed [REF_W-1:0] reference_term_s4 = reference_sign_s4 ?
      -{{(REF_W - 12) {bin_i_s4[11]}}, bin_i_s4} : {{(REF_W - 12) {bin_i_s4[11]}}, bin_i_s4};
  wire decode_end = decode_mode && !stream_busy;
  wire reference_flip = (bit_count_q == K_ACTIVE) && (first_negative_q ^ reference_sum_q[REF_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_sign_q <= 1'b0;
      first_negative_q <= 1'b0;
      reference_sum_q  <= {REF_W{1'b0}};
    end else if (sw_rst || (sig_state_q == ST_PICK)) begin
      reference_sign_q <= 1'b0;
      first_negative_q <= 1'b0;
      reference_sum_q  <= {REF_W{1'b0}};
    end else if (bit_take_s4) begin
      reference_sign_q <= reference_sign_s4;
      reference_sum_q  <= stream_first_s4 ? reference_term_s4 : (reference_sum_q + reference_term_s4);
      if (stream_first_s4) begin
        first_negative_q <= stream_negative_s4;
      end
    end
  end

  always @(posedge clk) begin
    if (bit_take_s4) begin
      bits_q <= {bit_raw_s4 ^ scrambler_q[0], bits_q[ACTIVE-1:1]};
    end else if (distance_issue) begin
      bits_q <= {1'b0, bits_q[ACTIVE-1:1]};
    end else if (decode_end) begin
      bits_q[0] <= bits_q[0] ^ reference_flip;
    end
  end

  // HAMMING DISTANCES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      distance_valid_h1 <= 1'b0;
      distance_valid_h2 <= 1'b0;
    end else if (sw_rst) begin
      distance_valid_h1 <= 1'b0;
      distance_valid_h2 <= 1'b0;
    end else begin
      distance_valid_h1 <= distance_issue;
      distance_valid_h2 <= distance_valid_h1;
    end
  end

  always @(posedge clk) begin
    distance_bit_h1  <= bits_q[0];
    distance_s2_h1   <= distance_is_s2;
    distance_bit_h2  <= distance_bit_h1;
    distance_s2_h2   <= distance_s2_h1;
    distance_word_h2 <= ram_rdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < S1_COUNT; j = j + 1) begin
        distance1_q[j] <= {D1_W{1'b0}};
      end
      for (j = 0; j < S2_COUNT; j = j + 1) begin
        distance2_q[j] <= {D2_W{1'b0}};
      end
    end else if (sw_rst || (sig_state_q == ST_DECODE)) begin
      for (j = 0; j < S1_COUNT; j = j + 1) begin
        distance1_q[j] <= {D1_W{1'b0}};
      end
      for (j = 0; j < S2_COUNT; j = j + 1) begin
        distance2_q[j] <= {D2_W{1'b0}};
      end
    end else if (distance_valid_h2) begin
      if (distance_s2_h2) begin
        for (j = 0; j < S2_COUNT; j = j + 1) begin
          distance2_q[j] <= distance2_q[j] + {{(D2_W - 1) {1'b0}}, distance_bit_h2 ^ distance_word_h2[S1_COUNT+j]};
        end
      end else begin
        for (j = 0; j < S1_COUNT; j = j + 1) begin
          distance1_q[j] <= distance1_q[j] + {{(D1_W - 1) {1'b0}}, distance_bit_h2 ^ distance_word_h2[j]};
        end
      end
    end
  end

  // MINIMUM DISTANCE, TIES TO THE LOWER INDEX
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best1_q          <= 3'd0;
      best2_q          <= 4'd0;
      best_distance1_q <= {D1_W{1'b0}};
      best_distance2_q <= {D2_W{1'b0}};
    end else if (sig_state_q == ST_SELECT) begin
      if ((select_index_q == 0) || (distance2_q[select_index_q[3:0]] < best_distance2_q)) begin
        best2_q          <= select_index_q[3:0];
        best_distance2_q <= distance2_q[select_index_q[3:0]];
      end
      if (select_index_q < S1_COUNT_IDX) begin
        if ((select_index_q == 0) || (distance1_q[select_index_q[2:0]] < best_distance1_q)) begin
          best1_q          <= select_index_q[2:0];
          best_distance1_q <= distance1_q[select_index_q[2:0]];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_log2_q <= 4'd0;
      size_ok_q   <= 1'b0;
      strong_q    <= 1'b0;
    end else if (sig_state_q == ST_DONE) begin
      size_log2_q <= size_entry;
      size_ok_q   <= size_valid;
      strong_q    <= decode_strong;
    end
  end

  // NARROW RANGE STATE
  // An accepted decode is the one trk adds to the frequency word: strong,
  // mapped and outside tracking. The result registers are valid with sig_done.
  wire decode_accepted = sig_done_q && strong_q && size_ok_q && !sync_tracking;
  wire decode_weak = sig_done_q && !strong_q && !sync_tracking;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      narrow_q <= 1'b0;
    end else if (sw_rst || sync_stop) begin
      narrow_q <= 1'b0;
    end else if (decode_accepted) begin
      narrow_q <= 1'b1;
    end else if (decode_weak) begin
      narrow_q <= 1'b0;
    end
  end

  // TABLE PORT
  // Reset at a clock edge: the grant that these flops decide reaches the
  // signature RAM and the carrier-map flops, whose inputs must not move between
  // the fall of rst_n and the next edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_busy_q   <= 1'b0;
      tbl_ack_q    <= 1'b0;
      tbl_rdata_q  <= 32'd0;
      tbl_age_q    <= 4'd0;
      tbl_ram_rd_q <= 1'b0;
    end else begin
      tbl_ack_q    <= 1'b0;
      tbl_ram_rd_q <= 1'b0;
      if (tbl_grant) begin
        tbl_age_q <= 4'd0;
        if (tbl_is_map) begin
          tbl_ack_q   <= 1'b1;
          tbl_rdata_q <= pmap_bits_q[{tbl_addr[6:2], 5'b00000}+:32];
        end else begin
          tbl_busy_q   <= 1'b1;
          tbl_ram_rd_q <= 1'b1;
        end
      end else if (tbl_pending && (tbl_age_q != 4'hF)) begin
        tbl_age_q <= tbl_age_q + 1'b1;
      end
      if (tbl_ram_rd_q) begin
        tbl_busy_q  <= 1'b0;
        tbl_ack_q   <= 1'b1;
        tbl_rdata_q <= {{(32 - SIG_W) {1'b0}}, ram_rdata};
      end
    end
  end

  // table contents have no reset
  always @(posedge clk) begin
    if (tbl_grant && tbl_is_map && tbl_we) begin
      pmap_bits_q[{tbl_addr[6:2], 5'b00000}+:32] <= tbl_wdata;
    end
  end

  // OUTPUTS
  assign sig_fft_req = sig_fft_req_q;
  assign sig_cap_en = (stream_read_s0 && pre_cap_ready) ? (4'b0001 << bin_bank_s0) : 4'b0000;
  assign sig_cap_addr = {4{bin_addr_s0}};
  assign sig_cap_release = sig_release_q;
  assign sig_done = sig_done_q;
  assign sig_s1 = best1_q;
  assign sig_s2 = best2_q;
  assign sig_dist1 = best_distance1_q[D1_W-1] ? 7'h7F : best_distance1_q[6:0];
  assign sig_dist2 = best_distance2_q;
  assign sig_int_offset = best_off_q;
  assign sig_size_log2 = size_log2_q;
  assign sig_strong = strong_q;
  assign sig_size_ok = size_ok_q;
  assign sig_index = cap_index_q;
  assign sig_frac_word = cap_frac_q;
  assign tbl_ack = tbl_ack_q;
  assign tbl_rdata = tbl_rdata_q;

endmodule
