// Guard-interval detector, symbol counter and frame-parameter controller
module dln_gi #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    // only the INIT and guard-list words of the acquisition bus are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [511:0] cfg_acq,
    /* verilator lint_on UNUSEDSIGNAL */

    // SAMPLE STREAM
    input wire        fe_valid,
    input wire [11:0] fe_i,
    input wire [11:0] fe_q,
    input wire [31:0] fe_index,

    // PREAMBLE DECODE
    input wire        sig_done,
    input wire        sig_strong,
    input wire        sig_size_ok,
    input wire [ 3:0] sig_size_log2,
    input wire [31:0] sig_index,

    input wire sync_tracking,
    input wire sync_stop,

    // DELAY LINE
    output wire        gi_dl_en,
    output wire        gi_dl_we,
    output wire [15:0] gi_dl_addr,
    output wire [23:0] gi_dl_wdata,
    input  wire [23:0] fft_dl_rdata,
    input  wire        fft_dl_ready,

    // RESULTS
    output wire        gi_peak,
    output wire [31:0] gi_peak_index,
    output wire        gi_frac_valid,
    output wire [31:0] gi_frac_word,
    output wire [15:0] gi_centroid,     // mean frequency of the spectrum, turns per sample x 2^16
    output wire [ 3:0] gi_fft_log2,
    output wire [ 2:0] gi_guard_entry,
    output wire [14:0] gi_guard_len,
    output wire [11:0] gi_nsym,
    output wire [ 2:0] gi_known,
    output wire        gi_param_change
);

  // shared include files define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "dln_defs.vh"
  `include "dln_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam integer LIST = DLN_GI_LIST;
  localparam integer FRAC_W = DLN_GI_FRAC_W;
  localparam integer GLEN_W = 15;
  localparam integer LEN_W = 16;  // N up to 32K
  localparam integer HIST_W = 12;
  localparam integer SYM_W = 18;  // signed position within a symbol
  localparam integer COUNT_W = 13;
  localparam integer ELAPSED_W = 17;
  localparam integer PEAK_W = 18;
  localparam integer FRAC_ACC_W = 25;  // 64 peaks
  localparam integer FRAC_COUNT_W = 7;
  localparam [FRAC_COUNT_W-1:0] FRAC_PEAKS_MAX = 7'd64;
  localparam integer VECTOR_W = 18;
  localparam integer VECTOR_TOP = 14;  // highest magnitude bit sent to the CORDIC
  localparam [3:0] PRE_SPAN_LOG2 = 4'd13;  // smallest N whose decode precedes the next peak
  localparam integer CHAIN = 4;  // longest span of a guard estimate, in symbols
  localparam [HIST_W-1:0] GUARD_WEIGHT_MIN = 12'd2;
  localparam [GLEN_W-1:0] SHORT_WINDOW = 15'd32;
  localparam [11:0] NSYM_INIT = 12'd4095;
  localparam [LEN_W-1:0] STEADY_MAX = 16'd1024;  // half the preamble
  localparam [3:0] LIST_LEN_MAX = LIST[3:0];
  localparam [3:0] RESET_LOG2 = 4'd11;
  localparam [SYM_W-1:0] PREAMBLE_LEN = 18'd2048;
  localparam integer KNOWN_SIZE = 0;
  localparam integer KNOWN_GUARD = 1;
  localparam integer KNOWN_COUNT = 2;

  // CONFIGURATION
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cfg_init = cfg_acq[32*DLN_A_INIT+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] init_log2 = cfg_init[3:0];
  wire [2:0] init_entry = cfg_init[6:4];
  wire [3:0] list_len_raw = cfg_init[11:8];
  wire [3:0] list_len = (list_len_raw == 4'd0) ? 4'd1 : (list_len_raw > LIST_LEN_MAX) ? LIST_LEN_MAX : list_len_raw;

  wire [FRAC_W-1:0] list_frac[0:LIST-1];
  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < LIST; entry_g = entry_g + 1) begin : g_list
      assign list_frac[entry_g] = cfg_acq[32*(DLN_A_GI01+entry_g/2)+16*(entry_g%2)+:FRAC_W];
    end
  endgenerate

  // G = f * N / 4096
  function [GLEN_W-1:0] guard_samples;
    input [FRAC_W-1:0] frac;
    input [3:0] log2_n;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [FRAC_W+15:0] scaled;  // fraction bits below one sample
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      scaled = {{16{1'b0}}, frac} << log2_n;
      guard_samples = scaled[12+:GLEN_W];
    end
  endfunction

  // CONTROLLER STATE
  reg [3:0] size_q;
  reg [2:0] known_q;
  reg [2:0] entry_q;
  reg [11:0] nsym_q;
  reg [GLEN_W-1:0] guard_len_q;

  wire [FRAC_W-1:0] entry_frac = list_frac[entry_q];
  wire [LEN_W-1:0] len_n = {{(LEN_W - 1) {1'b0}}, 1'b1} << size_q;
  wire [LEN_W:0] symbol_len = {1'b0, len_n} + {2'b00, guard_len_q};

  // shortest listed guard, registered because it only follows the configuration
  reg [FRAC_W-1:0] frac_min;
  reg [FRAC_W-1:0] frac_min_q;
  integer list_index;
  always @* begin
    frac_min = list_frac[0];
    for (list_index = 1; list_index < LIST; list_index = list_index + 1) begin
      if ((list_index < list_len) && (list_frac[list_index] < frac_min)) begin
        frac_min = list_frac[list_index];
      end
    end
  end

  // the window follows the parameters in the same cycle, so a restart keeps its sample
  wire [GLEN_W-1:0] window_raw = guard_samples(
      known_q[KNOWN_GUARD] ? entry_frac : frac_min_q, size_q
  );
  wire [GLEN_W-1:0] corr_window = (window_raw == 0) ? {{(GLEN_W - 1) {1'b0}}, 1'b1} : window_raw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_len_q <= {GLEN_W{1'b0}};
      frac_min_q  <= {FRAC_W{1'b0}};
    end else begin
      guard_len_q <= guard_samples(entry_frac, size_q);
      frac_min_q  <= frac_min;
    end
  end

  // CORRELATOR
  wire preamble = sig_done && sig_strong && sig_size_ok;
  reg [3:0] corr_log2_q;
  reg [GLEN_W-1:0] corr_window_q;
  // The correlator is held in restart until the delay line is back. While the
  // symbol buffers drain after tracking, reads return zeros and writes are lost,
  // so sums built across that gap would stay wrong. It keeps running across
  // preambles, because a short frame would not cover its own warm-up.
  wire corr_clear = sw_rst || sync_tracking || sync_stop || !fft_dl_ready || (corr_log2_q != size_q) ||
      (corr_window_q != corr_window);
  wire corr_peak;
  wire [31:0] corr_peak_index;
  wire [31:0] corr_mid_index;
  wire [17:0] corr_peak_level;
  wire corr_frac;
  wire [PEAK_W-1:0] corr_frac_re;
  wire [PEAK_W-1:0] corr_frac_im;
  wire frac_start;
  wire [VECTOR_W-1:0] frac_vector_re;
  wire [VECTOR_W-1:0] frac_vector_im;
  wire frac_angle_done;
  wire [15:0] frac_angle;
  wire centroid_clear;
  wire centroid_run;
  wire [47:0] centroid_re;
  wire [47:0] centroid_im;
  wire angle_start;
  wire [VECTOR_W-1:0] angle_re;
  wire [VECTOR_W-1:0] angle_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_log2_q   <= RESET_LOG2;
      corr_window_q <= {GLEN_W{1'b0}};
    end else begin
      corr_log2_q   <= size_q;
      corr_window_q <= corr_window;
    end
  end

  dln_gi_corr #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .corr_clear     (corr_clear),
      .corr_run       (!sync_tracking && fft_dl_ready),
      .corr_log2      (size_q),
      .corr_window    (corr_window),
      .fe_valid       (fe_valid),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .fe_index       (fe_index),
      .gi_dl_en       (gi_dl_en),
      .gi_dl_we       (gi_dl_we),
      .gi_dl_addr     (gi_dl_addr),
      .gi_dl_wdata    (gi_dl_wdata),
      .fft_dl_rdata   (fft_dl_rdata),
      .corr_peak      (corr_peak),
      .corr_peak_index(corr_peak_index),
      .corr_mid_index (corr_mid_index),
      .corr_peak_level(corr_peak_level),
      .corr_frac      (corr_frac),
      .corr_frac_re   (corr_frac_re),
      .corr_frac_im   (corr_frac_im),
      .centroid_clear (centroid_clear),
      .centroid_run   (centroid_run),
      .centroid_re    (centroid_re),
      .centroid_im    (centroid_im),
      .angle_start    (angle_start),
      .angle_re       (angle_re),
      .angle_im       (angle_im),
      .angle_done     (frac_angle_done),
      .angle_value    (frac_angle)
  );

  // GUARD ESTIMATE OVER UP TO FOUR SYMBOLS
  // A short correlator window leaves the middle of each plateau uncertain by
  // several samples, so a run of regular peaks gives its estimate over the
  // longest span of one, two or four symbol periods, and the vote weighs as
  // many symbols as the span.
  reg prev_mid_valid_q;
  reg [31:0] chain_mid_q[0:CHAIN-1];  // latest first
  reg [17:0] chain_level_q;  // magnitude of the latest peak
  reg [2:0] chain_len_q;  // regular periods ending at the latest peak
  reg [GLEN_W-1:0] chain_interval_q;  // latest period less N
  reg match_run_q;
  reg [3:0] match_index_q;
  reg [GLEN_W:0] match_est_q;
  reg [2:0] match_weight_q;
  reg [2:0] match_best_q;
  reg [GLEN_W:0] match_err_q;

  // PREAMBLE BETWEEN TWO PEAKS
  // From 8K on a preamble's decode lands before the first peak behind it, so
  // a period with a decode between its peaks spans that preamble. It starts a
  // new run and gives no vote, because with weak plateaus it could outvote the
  // periods inside the frames.
  reg pre_between_q;  // the size is taken at the decode, off the path to the vote

  wire [31:0] len_n_wide = {{(32 - LEN_W) {1'b0}}, len_n};
  wire [31:0] mid_distance = corr_mid_index - chain_mid_q[0] - len_n_wide;
  // A second region less than a symbol after the latest one is a noise
  // crossing or the true plateau after one, so only the stronger stays.
  wire too_close = prev_mid_valid_q && mid_distance[31];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_between_q <= 1'b0;
    end else if (sw_rst) begin
      pre_between_q <= 1'b0;
    end else if (sig_done) begin
      pre_between_q <= (size_q >= PRE_SPAN_LOG2);
    end else if (corr_peak && !too_close) begin
      pre_between_q <= 1'b0;
    end
  end

  wire replace_head = too_close && (corr_peak_level > chain_level_q);
  wire distance_ok = (mid_distance[31:GLEN_W] == 0) && (mid_distance[GLEN_W-1:0] <= len_n[LEN_W-1:1]);
  // A period far from the one before it, such as a spurious region next to a
  // preamble, starts a new run. The limit stays below half the preamble, so
  // that at 32K the period across a preamble never counts as regular.
  wire [GLEN_W-1:0] interval = mid_distance[GLEN_W-1:0];
  wire [GLEN_W-1:0] interval_change = (interval >= chain_interval_q) ? (interval - chain_interval_q) :
      (chain_interval_q - interval);
  wire [LEN_W-1:0] len_sixteenth = len_n >> 4;
  wire [LEN_W-1:0] steady_limit = (len_sixteenth > STEADY_MAX) ? STEADY_MAX : len_sixteenth;
  wire interval_steady = (chain_len_q == 3'd0) || ({1'b0, interval_change} <= steady_limit);
  wire chain_step = prev_mid_valid_q && distance_ok && !pre_between_q;
  wire [2:0] chain_next = !interval_steady ? 3'd1 : (chain_len_q == CHAIN[2:0]) ? CHAIN[2:0] :
      chain_len_q + 3'd1;
  wire [1:0] span_log2 = (chain_next == CHAIN[2:0]) ? 2'd2 : (chain_next >= 3'd2) ? 2'd1 : 2'd0;
  wire [2:0] span = 3'd1 << span_log2;
  wire [1:0] span_back = (span_log2 == 2'd2) ? 2'd3 : {1'b0, span_log2[0]};
  wire [31:0] span_start = chain_mid_q[span_back];
  wire [31:0] span_distance = corr_mid_index - span_start - (len_n_wide << span_log2) + {30'd0, span[2:1]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] span_guard = span_distance >> span_log2;  // at most half a symbol
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GLEN_W-1:0] match_guard = guard_samples(list_frac[match_index_q[2:0]], size_q);
  wire [GLEN_W:0] match_diff = (match_est_q >= {1'b0, match_guard}) ? (match_est_q - {1'b0, match_guard}) :
      ({1'b0, match_guard} - match_est_q);
  wire match_last = (match_index_q == list_len - 4'd1);
  wire [GLEN_W-1:0] best_guard = guard_samples(list_frac[match_best_q], size_q);
  wire [GLEN_W:0] match_tolerance = ({1'b0, best_guard} >> 3) + {{(GLEN_W - 1) {1'b0}}, 2'd2};
  reg match_vote_q;
  reg [2:0] match_vote_entry_q;
  reg [2:0] match_vote_weight_q;

  // SYMBOL PEAKS
  // Only the first region of a symbol period goes to the timing, so a noise
  // crossing inside a symbol is not reported. With a window of a few samples
  // the middle of the region marks the peak better than its largest sample,
  // because the energy of single samples shifts the largest one.
  reg peak_q;
  reg [31:0] peak_index_q;
  wire short_window = (corr_window < SHORT_WINDOW);
  wire [31:0] peak_at = short_window ? corr_mid_index : corr_peak_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q       <= 1'b0;
      peak_index_q <= 32'd0;
    end else begin
      peak_q <= corr_peak && !corr_clear && !too_close;
      if (corr_peak && !too_close) begin
        peak_index_q <= peak_at - {{(32 - LEN_W) {1'b0}}, len_n} + 32'd1;
      end
    end
  end

  integer chain_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (chain_index = 0; chain_index < CHAIN; chain_index = chain_index + 1) begin
        chain_mid_q[chain_index] <= 32'd0;
      end
      prev_mid_valid_q    <= 1'b0;
      chain_level_q       <= 18'd0;
      chain_len_q         <= 3'd0;
      chain_interval_q    <= {GLEN_W{1'b0}};
      match_run_q         <= 1'b0;
      match_index_q       <= 4'd0;
      match_est_q         <= {(GLEN_W + 1) {1'b0}};
      match_weight_q      <= 3'd0;
      match_best_q        <= 3'd0;
      match_err_q         <= {(GLEN_W + 1) {1'b0}};
      match_vote_q        <= 1'b0;
      match_vote_entry_q  <= 3'd0;
      match_vote_weight_q <= 3'd0;
    end else if (corr_clear) begin
      prev_mid_valid_q <= 1'b0;
      chain_len_q      <= 3'd0;
      match_run_q      <= 1'b0;
      match_index_q    <= 4'd0;
      match_vote_q     <= 1'b0;
    end else begin
      match_vote_q <= 1'b0;
      if (corr_peak && replace_head) begin
        chain_mid_q[0] <= corr_mid_index;
        chain_level_q  <= corr_peak_level;
        chain_len_q    <= 3'd0;
      end else if (corr_peak && !too_close) begin
        prev_mid_valid_q <= 1'b1;
        chain_level_q    <= corr_peak_level;
        chain_mid_q[0]   <= corr_mid_index;
        for (chain_index = 1; chain_index < CHAIN; chain_index = chain_index + 1) begin
          chain_mid_q[chain_index] <= chain_mid_q[chain_index-1];
        end
        chain_len_q <= chain_step ? chain_next : 3'd0;
        chain_interval_q <= interval;
        if (chain_step && !known_q[KNOWN_GUARD]) begin
          match_run_q    <= 1'b1;
          match_index_q  <= 4'd0;
          match_est_q    <= {1'b0, span_guard[GLEN_W-1:0]};
          match_weight_q <= span;
        end
      end else if (match_run_q) begin
        match_index_q <= match_index_q + 1'b1;
        if ((match_index_q == 0) || (match_diff < match_err_q)) begin
          match_best_q <= match_index_q[2:0];
          match_err_q  <= match_diff;
        end
        if (match_last) begin
          match_run_q <= 1'b0;
        end
      end else if (match_index_q != 0) begin
        // one cycle after the scan the best entry is settled
        match_index_q       <= 4'd0;
        match_vote_q        <= (match_err_q <= match_tolerance);
        match_vote_entry_q  <= match_best_q;
        match_vote_weight_q <= match_weight_q;
      end
    end
  end

  // HISTOGRAM OF GUARD VOTES
  reg [HIST_W-1:0] hist_q[0:LIST-1];
  reg [HIST_W-1:0] hist_max_q;
  reg [2:0] hist_best_q;
  reg hist_frame_q;  // the histogram covers a whole frame
  wire [HIST_W:0] hist_sum = {1'b0, hist_q[match_vote_entry_q]} + {{(HIST_W - 2) {1'b0}}, match_vote_weight_q};
  wire [HIST_W-1:0] hist_next = hist_sum[HIST_W] ? {HIST_W{1'b1}} : hist_sum[HIST_W-1:0];

  // PREAMBLE EVENTS
  wire size_new = preamble && (!known_q[KNOWN_SIZE] || (sig_size_log2 != size_q));
  // A frame whose best entry has fewer than two symbol periods behind it gives
  // no guard, and its estimates are kept for the next frame, because a single
  // estimate from a short window can fall on a neighbouring entry.
  wire hist_enough = (hist_max_q >= GUARD_WEIGHT_MIN);
  wire guard_take = preamble && !size_new && !known_q[KNOWN_GUARD] && hist_frame_q && hist_enough;
  wire hist_keep = preamble && !size_new && !known_q[KNOWN_GUARD] && hist_frame_q && !hist_enough;
  wire hist_clear = sw_rst || sync_stop || (preamble && !hist_keep);

  integer hist_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (hist_index = 0; hist_index < LIST; hist_index = hist_index + 1) begin
        hist_q[hist_index] <= {HIST_W{1'b0}};
      end
      hist_max_q   <= {HIST_W{1'b0}};
      hist_best_q  <= 3'd0;
      hist_frame_q <= 1'b0;
    end else if (hist_clear) begin
      hist_frame_q <= preamble && !sw_rst && !sync_stop;
      for (hist_index = 0; hist_index < LIST; hist_index = hist_index + 1) begin
        hist_q[hist_index] <= {HIST_W{1'b0}};
      end
      hist_max_q  <= {HIST_W{1'b0}};
      hist_best_q <= 3'd0;
    end else if (match_vote_q) begin
      hist_q[match_vote_entry_q] <= hist_next;
      if ((hist_next > hist_max_q) || ((hist_next == hist_max_q) && (match_vote_entry_q < hist_best_q))) begin
        hist_max_q  <= hist_next;
        hist_best_q <= match_vote_entry_q;
      end
    end
  end

  // SYMBOL COUNTER WITH ROUNDING
  reg [31:0] last_index_q;
  reg frame_run_q;
  reg signed [SYM_W-1:0] frame_position_q;
  reg [COUNT_W-1:0] frame_count_q;
  reg [1:0] frame_settle_q;
  reg final_run_q;
  reg final_done_q;
  reg signed [SYM_W-1:0] final_position_q;
  reg [COUNT_W-1:0] final_count_q;

  wire [31:0] elapsed_full = last_index_q + 32'd1 - sig_index;
  wire [ELAPSED_W-1:0] elapsed = (elapsed_full[31:ELAPSED_W] != 0) ? {ELAPSED_W{1'b1}} :
      elapsed_full[ELAPSED_W-1:0];
  wire signed [SYM_W-1:0] elapsed_signed = $signed({1'b0, elapsed});
  wire signed [SYM_W-1:0] symbol_signed = $signed({{(SYM_W - LEN_W - 1) {1'b0}}, symbol_len});
  wire signed [SYM_W-1:0] frame_position_step = frame_position_q + {{(SYM_W - 1) {1'b0}}, fe_valid};
  // The guard length follows an adoption two cycles late, and the preamble
  // decode can come more than a symbol after the preamble end, so the counter
  // waits for the new length before it takes off whole symbols.
  wire frame_wrap_up = (frame_settle_q == 2'd0) && (frame_position_step >= symbol_signed);
  wire final_wrap_down = (final_position_q < 0) && (final_count_q != 0);
  wire signed [SYM_W-1:0] final_rest = symbol_signed - final_position_q;
  wire final_round = (final_position_q > 0) && (final_rest < $signed(
      {{(SYM_W - GLEN_W) {1'b0}}, guard_len_q}
  ));
  wire [COUNT_W-1:0] final_total = final_count_q + {{(COUNT_W - 1) {1'b0}}, final_round};
  wire [11:0] final_nsym = (final_total > {1'b0, NSYM_INIT}) ? NSYM_INIT :
      (final_total == 0) ? 12'd1 : final_total[11:0];
  wire frame_restart = preamble && (known_q[KNOWN_GUARD] || guard_take);
  wire frame_finish = preamble && known_q[KNOWN_GUARD] && frame_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index_q <= 32'd0;
    end else if (fe_valid) begin
      last_index_q <= fe_index;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_run_q <= 1'b0;
      frame_position_q <= {SYM_W{1'b0}};
      frame_count_q <= {COUNT_W{1'b0}};
      frame_settle_q <= 2'd0;
      final_run_q <= 1'b0;
      final_done_q <= 1'b0;
      final_position_q <= {SYM_W{1'b0}};
      final_count_q <= {COUNT_W{1'b0}};
    end else if (sw_rst || sync_stop || size_new) begin
      frame_run_q  <= 1'b0;
      final_run_q  <= 1'b0;
      final_done_q <= 1'b0;
    end else begin
      final_done_q   <= 1'b0;
      frame_settle_q <= {frame_settle_q[0], frame_restart};

      // live count since the last preamble
      if (frame_restart) begin
        frame_run_q <= 1'b1;
        frame_position_q <= elapsed_signed - $signed(PREAMBLE_LEN);
        frame_count_q <= {COUNT_W{1'b0}};
      end else if (frame_run_q) begin
        if (frame_wrap_up) begin
          frame_position_q <= frame_position_step - symbol_signed;
          if (frame_count_q != {COUNT_W{1'b1}}) begin
            frame_count_q <= frame_count_q + 1'b1;
          end
        end else begin
          frame_position_q <= frame_position_step;
        end
      end

      // count at the new preamble start, taken back by the samples since
      if (frame_finish) begin
        final_run_q <= 1'b1;
        final_position_q <= frame_position_q - elapsed_signed;
        final_count_q <= frame_count_q;
      end else if (final_run_q) begin
        if (final_wrap_down) begin
          final_position_q <= final_position_q + symbol_signed;
          final_count_q <= final_count_q - 1'b1;
        end else begin
          final_run_q  <= 1'b0;
          final_done_q <= 1'b1;
        end
      end
    end
  end

  // FRAME-PARAMETER CONTROLLER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q  <= RESET_LOG2;
      known_q <= 3'b000;
      entry_q <= 3'd0;
      nsym_q  <= NSYM_INIT;
    end else if (sw_rst) begin
      size_q  <= init_log2;
      known_q <= 3'b000;
      entry_q <= init_entry;
      nsym_q  <= NSYM_INIT;
    end else begin
      if (size_new) begin
        size_q  <= sig_size_log2;
        known_q <= 3'b001;
        entry_q <= init_entry;
        nsym_q  <= NSYM_INIT;
      end else if (guard_take) begin
        known_q[KNOWN_GUARD] <= 1'b1;
        entry_q              <= hist_best_q;
      end else if (final_done_q && known_q[KNOWN_GUARD] && !known_q[KNOWN_COUNT]) begin
        known_q[KNOWN_COUNT] <= 1'b1;
        nsym_q               <= final_nsym;
      end

      // a stop keeps the size and measures guard and count again
      if (sync_stop) begin
        known_q[KNOWN_GUARD] <= 1'b0;
        known_q[KNOWN_COUNT] <= 1'b0;
        entry_q              <= init_entry;
        nsym_q               <= NSYM_INIT;
      end
    end
  end

  // FRACTIONAL OFFSET, ONCE PER ADOPTED GUARD
  // The correlations of the symbol peaks from the adoption on add up to one
  // vector, whose angle the shared CORDIC measures after every change. The
  // word stays constant over the sum, and the last angle is sent when
  // tracking starts, before the first symbol window opens. A peak's vector
  // comes a window after its best match, and the next region, whether a
  // symbol or a crossing too close to one, takes the wait over. Only a peak
  // one regular period after the one before it is summed, and a preamble
  // decode takes back the vectors of peaks inside that preamble.
  reg frac_wait_q;
  reg [FRAC_COUNT_W-1:0] frac_peaks_q;
  reg signed [FRAC_ACC_W-1:0] frac_re_q;
  reg signed [FRAC_ACC_W-1:0] frac_im_q;
  reg frac_norm_q;
  reg [5:0] frac_shift_q;
  reg frac_start_q;
  reg frac_busy_q;
  reg frac_have_q;
  reg [15:0] frac_angle_q;
  reg frac_sent_q;
  reg frac_valid_q;
  reg [31:0] frac_word_q;

  // CENTROID ANGLE AT THE SEND
  localparam integer CENTROID_W = 48;
  localparam [1:0] CEN_IDLE = 2'd0;
  localparam [1:0] CEN_SHIFT = 2'd1;
  localparam [1:0] CEN_ANGLE = 2'd2;
  reg [1:0] cen_step_q;
  reg cen_start_q;
  reg signed [CENTROID_W-1:0] cen_work_re_q;
  reg signed [CENTROID_W-1:0] cen_work_im_q;
  reg [5:0] cen_shift_q;
  reg [15:0] centroid_q;

  // REGULAR PERIOD
  // A period is regular within the tolerance of the guard estimates of N + G,
  // or of N + G plus the preamble. A region inside a preamble is then regular
  // only near the place of the missing symbol. The first peak after the
  // correlator starts has no period and counts as regular.
  localparam [31:0] PREAMBLE_SPAN = 32'd2048;
  reg [31:0] period_low_q;  // N + G less the tolerance
  reg [31:0] period_span_low_q;  // the same plus the preamble
  reg [LEN_W:0] period_width_q;  // twice the tolerance
  wire [31:0] period_offset = corr_mid_index - chain_mid_q[0] - period_low_q;
  wire [31:0] period_span_offset = corr_mid_index - chain_mid_q[0] - period_span_low_q;
  wire period_regular = !prev_mid_valid_q || ((period_offset <= {{(31 - LEN_W) {1'b0}}, period_width_q}) ||
      (period_span_offset <= {{(31 - LEN_W) {1'b0}}, period_width_q}));

  // the bounds follow the adopted guard, two cycles after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_low_q      <= 32'd0;
      period_span_low_q <= 32'd0;
      period_width_q    <= {(LEN_W + 1) {1'b0}};
    end else begin
      period_low_q <= {{(31 - LEN_W) {1'b0}}, symbol_len} - {{(32 - LEN_W) {1'b0}}, steady_limit};
      period_span_low_q <= period_low_q + PREAMBLE_SPAN;
      period_width_q <= {steady_limit, 1'b0};
    end
  end

  // LAST TWO VECTORS SUMMED
  // A region on the place of the missing symbol passes the period check, so
  // each preamble decode takes back a summed vector whose peak lies in that
  // preamble. At 1K the next symbol peak can be summed before the decode, so
  // two vectors are kept.
  localparam [31:0] SPAN_LEAD = 32'd64;  // the decode index may come late by a few samples
  localparam [31:0] SPAN_LEN = 32'd2112;
  reg [1:0] mark_valid_q;
  reg mark_slot_q;  // slot of the next vector
  reg [31:0] mark_index_q[0:1];
  reg [PEAK_W-1:0] mark_re_q[0:1];
  reg [PEAK_W-1:0] mark_im_q[0:1];
  reg decode_q;
  reg [31:0] decode_start_q;
  reg take_back_q;
  reg [1:0] take_back_count_q;
  reg signed [PEAK_W:0] take_back_re_q;
  reg signed [PEAK_W:0] take_back_im_q;

  wire signed [FRAC_ACC_W-1:0] peak_re_wide = {{(FRAC_ACC_W - PEAK_W) {corr_frac_re[PEAK_W-1]}}, corr_frac_re};
  wire signed [FRAC_ACC_W-1:0] peak_im_wide = {{(FRAC_ACC_W - PEAK_W) {corr_frac_im[PEAK_W-1]}}, corr_frac_im};
  wire frac_peak = corr_peak && !corr_clear && !too_close && known_q[KNOWN_GUARD] && !frac_sent_q &&
      (frac_peaks_q != FRAC_PEAKS_MAX) && period_regular;
  wire frac_collect = corr_frac && frac_wait_q && !corr_clear && !frac_sent_q && (frac_peaks_q != FRAC_PEAKS_MAX);

  wire [31:0] mark_offset_0 = mark_index_q[0] - decode_start_q;
  wire [31:0] mark_offset_1 = mark_index_q[1] - decode_start_q;
  wire [1:0] mark_in_span = {
    mark_valid_q[1] && (mark_offset_1 < SPAN_LEN), mark_valid_q[0] && (mark_offset_0 < SPAN_LEN)
  };
  wire signed [PEAK_W:0] back_re_0 = mark_in_span[0] ? {mark_re_q[0][PEAK_W-1], mark_re_q[0]} : {(PEAK_W + 1) {1'b0}};
  wire signed [PEAK_W:0] back_im_0 = mark_in_span[0] ? {mark_im_q[0][PEAK_W-1], mark_im_q[0]} : {(PEAK_W + 1) {1'b0}};
  wire signed [PEAK_W:0] back_re_1 = mark_in_span[1] ? {mark_re_q[1][PEAK_W-1], mark_re_q[1]} : {(PEAK_W + 1) {1'b0}};
  wire signed [PEAK_W:0] back_im_1 = mark_in_span[1] ? {mark_im_q[1][PEAK_W-1], mark_im_q[1]} : {(PEAK_W + 1) {1'b0}};
  wire signed [FRAC_ACC_W-1:0] add_re = frac_collect ? peak_re_wide : {FRAC_ACC_W{1'b0}};
  wire signed [FRAC_ACC_W-1:0] add_im = frac_collect ? peak_im_wide : {FRAC_ACC_W{1'b0}};
  // The take-back waits for an angle in flight, so that the angle sent is
  // always that of the whole sum. From the start of tracking the sum is final.
  wire take_back = take_back_q && !sync_tracking && !frac_busy_q;
  wire signed [FRAC_ACC_W-1:0] back_re = take_back ?
      {{(FRAC_ACC_W - PEAK_W - 1) {take_back_re_q[PEAK_W]}}, take_back_re_q} : {FRAC_ACC_W{1'b0}};
  wire signed [FRAC_ACC_W-1:0] back_im = take_back ?
      {{(FRAC_ACC_W - PEAK_W - 1) {take_back_im_q[PEAK_W]}}, take_back_im_q} : {FRAC_ACC_W{1'b0}};
  wire frac_change = frac_collect || take_back;
  wire frac_send = sync_tracking && known_q[KNOWN_GUARD] && !frac_sent_q && frac_have_q && !frac_busy_q;

  // both parts within the CORDIC's input, as for the peak sum
  wire [CENTROID_W-VECTOR_TOP-1:0] cen_top_re = cen_work_re_q[CENTROID_W-1:VECTOR_TOP];
  wire [CENTROID_W-VECTOR_TOP-1:0] cen_top_im = cen_work_im_q[CENTROID_W-1:VECTOR_TOP];
  wire cen_fits = ((&cen_top_re) || !(|cen_top_re)) && ((&cen_top_im) || !(|cen_top_im));
  wire cen_done = (cen_step_q == CEN_ANGLE) && frac_angle_done;
  wire [4:0] frac_word_shift = 5'd16 - {1'b0, size_q};

  // NORMALISATION FOR THE CORDIC
  // The ones' complement stands in for the magnitude, since one unit does
  // not move the angle.
  wire [FRAC_ACC_W-2:0] frac_re_abs = frac_re_q[FRAC_ACC_W-2:0] ^ {(FRAC_ACC_W - 1) {frac_re_q[FRAC_ACC_W-1]}};
  wire [FRAC_ACC_W-2:0] frac_im_abs = frac_im_q[FRAC_ACC_W-2:0] ^ {(FRAC_ACC_W - 1) {frac_im_q[FRAC_ACC_W-1]}};
  wire [FRAC_ACC_W-2:0] frac_bits = frac_re_abs | frac_im_abs;
  localparam integer LEADING_IN_W = CENTROID_W - 1;
  localparam integer LEADING_PLACE_W = 6;
  `include "dln_leading_one.vh"
  wire [5:0] frac_top = leading_one({{(CENTROID_W - FRAC_ACC_W) {1'b0}}, frac_bits});
  wire [5:0] frac_shift = (frac_top > VECTOR_TOP[5:0]) ? frac_top - VECTOR_TOP[5:0] : 6'd0;

  // The centroid goes to the CORDIC one bit narrower than the fraction. Its
  // shift is taken at the send and applied in one step, which rounds as the
  // same number of one-bit shifts would.
  wire [CENTROID_W-2:0] cen_re_abs = centroid_re[CENTROID_W-2:0] ^ {(CENTROID_W - 1) {centroid_re[CENTROID_W-1]}};
  wire [CENTROID_W-2:0] cen_im_abs = centroid_im[CENTROID_W-2:0] ^ {(CENTROID_W - 1) {centroid_im[CENTROID_W-1]}};
  wire [5:0] cen_top = leading_one(cen_re_abs | cen_im_abs);
  wire [5:0] cen_shift = (cen_top >= VECTOR_TOP[5:0]) ? cen_top - VECTOR_TOP[5:0] + 6'd1 : 6'd0;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FRAC_ACC_W-1:0] frac_re_scaled = frac_re_q >>> frac_shift_q;  // below 2^15
  wire signed [FRAC_ACC_W-1:0] frac_im_scaled = frac_im_q >>> frac_shift_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_wait_q       <= 1'b0;
      frac_peaks_q      <= {FRAC_COUNT_W{1'b0}};
      frac_re_q         <= {FRAC_ACC_W{1'b0}};
      frac_im_q         <= {FRAC_ACC_W{1'b0}};
      mark_valid_q      <= 2'b00;
      mark_slot_q       <= 1'b0;
      decode_q          <= 1'b0;
      decode_start_q    <= 32'd0;
      take_back_q       <= 1'b0;
      take_back_count_q <= 2'd0;
      take_back_re_q    <= {(PEAK_W + 1) {1'b0}};
      take_back_im_q    <= {(PEAK_W + 1) {1'b0}};
      frac_norm_q       <= 1'b0;
      frac_shift_q      <= 6'd0;
      frac_start_q      <= 1'b0;
      frac_busy_q       <= 1'b0;
      frac_have_q       <= 1'b0;
      frac_angle_q      <= 16'd0;
      frac_sent_q       <= 1'b0;
      frac_valid_q      <= 1'b0;
      frac_word_q       <= 32'd0;
      cen_step_q        <= CEN_IDLE;
      cen_start_q       <= 1'b0;
      centroid_q        <= 16'd0;
    end else if (sw_rst || !known_q[KNOWN_GUARD]) begin
      frac_wait_q  <= 1'b0;
      frac_peaks_q <= {FRAC_COUNT_W{1'b0}};
      frac_re_q    <= {FRAC_ACC_W{1'b0}};
      frac_im_q    <= {FRAC_ACC_W{1'b0}};
      mark_valid_q <= 2'b00;
      mark_slot_q  <= 1'b0;
      decode_q     <= 1'b0;
      take_back_q  <= 1'b0;
      frac_norm_q  <= 1'b0;
      frac_start_q <= 1'b0;
      frac_have_q  <= 1'b0;
      frac_sent_q  <= 1'b0;
      frac_valid_q <= 1'b0;
      cen_step_q   <= CEN_IDLE;
      cen_start_q  <= 1'b0;
      // an angle still in the CORDIC comes back while this holds, and is dropped
      frac_busy_q  <= 1'b0;
    end else begin
      frac_norm_q  <= frac_change;
      frac_start_q <= frac_norm_q;
      frac_valid_q <= cen_done;
      cen_start_q  <= 1'b0;
      if (corr_peak) begin
        frac_wait_q <= frac_peak;
      end else if (frac_collect) begin
        frac_wait_q <= 1'b0;
      end

      // vectors inside the decoded preamble
      decode_q       <= sig_done && !sync_tracking;
      decode_start_q <= sig_index - SPAN_LEAD;
      if (decode_q) begin
        take_back_q       <= (mark_in_span != 2'b00);
        take_back_count_q <= {1'b0, mark_in_span[0]} + {1'b0, mark_in_span[1]};
        take_back_re_q    <= back_re_0 + back_re_1;
        take_back_im_q    <= back_im_0 + back_im_1;
      end else if (take_back || sync_tracking) begin
        take_back_q <= 1'b0;
      end
      if (frac_collect) begin
        mark_valid_q[mark_slot_q] <= 1'b1;
        mark_slot_q               <= !mark_slot_q;
      end
      if (decode_q && mark_in_span[0] && !(frac_collect && !mark_slot_q)) begin
        mark_valid_q[0] <= 1'b0;
      end
      if (decode_q && mark_in_span[1] && !(frac_collect && mark_slot_q)) begin
        mark_valid_q[1] <= 1'b0;
      end

      if (frac_change) begin
        frac_peaks_q <= frac_peaks_q + {{(FRAC_COUNT_W - 1) {1'b0}}, frac_collect} -
            (take_back ? {{(FRAC_COUNT_W - 2) {1'b0}}, take_back_count_q} : {FRAC_COUNT_W{1'b0}});
        frac_re_q <= frac_re_q + add_re - back_re;
        frac_im_q <= frac_im_q + add_im - back_im;
        frac_busy_q <= 1'b1;
      end else if (frac_angle_done && !frac_norm_q && !frac_start_q) begin
        frac_busy_q <= 1'b0;
      end
      if (frac_norm_q) begin
        frac_shift_q <= frac_shift;
      end
      if (frac_angle_done && !frac_sent_q) begin
        frac_have_q  <= 1'b1;
        frac_angle_q <= frac_angle;
      end
      if (frac_send) begin
        frac_sent_q <= 1'b1;
        frac_word_q <= {{16{frac_angle_q[15]}}, frac_angle_q} << frac_word_shift;
      end

      // the word goes out with the centroid, a few tens of cycles later
      case (cen_step_q)
        CEN_IDLE: begin
          if (frac_send) begin
            cen_step_q <= CEN_SHIFT;
          end
        end
        CEN_SHIFT: begin
          if (cen_fits) begin
            cen_start_q <= 1'b1;
            cen_step_q  <= CEN_ANGLE;
          end
        end
        CEN_ANGLE: begin
          if (frac_angle_done) begin
            centroid_q <= frac_angle;
            cen_step_q <= CEN_IDLE;
          end
        end
        default: begin
          cen_step_q <= CEN_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (frac_collect) begin
      mark_index_q[mark_slot_q] <= peak_index_q;
      mark_re_q[mark_slot_q]    <= corr_frac_re;
      mark_im_q[mark_slot_q]    <= corr_frac_im;
    end
  end

  always @(posedge clk) begin
    if (frac_send) begin
      cen_work_re_q <= centroid_re;
      cen_work_im_q <= centroid_im;
      cen_shift_q   <= cen_shift;
    end else if ((cen_step_q == CEN_SHIFT) && !cen_fits) begin
      cen_work_re_q <= cen_work_re_q >>> cen_shift_q;
      cen_work_im_q <= cen_work_im_q >>> cen_shift_q;
    end
  end

  assign centroid_clear = sw_rst || !known_q[KNOWN_GUARD];
  assign centroid_run   = known_q[KNOWN_GUARD] && !frac_sent_q;
  assign angle_start    = frac_start || cen_start_q;
  assign angle_re       = cen_start_q ? cen_work_re_q[VECTOR_W-1:0] : frac_vector_re;
  assign angle_im       = cen_start_q ? cen_work_im_q[VECTOR_W-1:0] : frac_vector_im;

  assign frac_start     = frac_start_q;
  assign frac_vector_re = frac_re_scaled[VECTOR_W-1:0];
  assign frac_vector_im = frac_im_scaled[VECTOR_W-1:0];

  // PARAMETER CHANGE
  reg [3:0] last_size_q;
  reg [2:0] last_entry_q;
  reg [GLEN_W-1:0] last_len_q;
  reg [11:0] last_nsym_q;
  reg [2:0] last_known_q;
  reg change_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_size_q  <= RESET_LOG2;
      last_entry_q <= 3'd0;
      last_len_q   <= {GLEN_W{1'b0}};
      last_nsym_q  <= NSYM_INIT;
      last_known_q <= 3'b000;
      change_q     <= 1'b0;
    end else begin
      last_size_q <= size_q;
      last_entry_q <= entry_q;
      last_len_q <= guard_len_q;
      last_nsym_q <= nsym_q;
      last_known_q <= known_q;
      change_q <= (last_size_q != size_q) || (last_entry_q != entry_q) || (last_len_q != guard_len_q) ||
          (last_nsym_q != nsym_q) || (last_known_q != known_q);
    end
  end

  // OUTPUTS
  assign gi_peak         = peak_q;
  assign gi_peak_index   = peak_index_q;
  assign gi_frac_valid   = frac_valid_q;
  assign gi_frac_word    = frac_word_q;
  assign gi_centroid     = centroid_q;
  assign gi_fft_log2     = size_q;
  assign gi_guard_entry  = entry_q;
  assign gi_guard_len    = guard_len_q;
  assign gi_nsym         = nsym_q;
  assign gi_known        = known_q;
  assign gi_param_change = change_q;

endmodule
