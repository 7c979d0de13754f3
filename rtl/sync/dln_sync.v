// Symbol timing, FFT-window placement and fill, lock and loss-of-lock checks
module dln_sync #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    input wire [32*16-1:0] cfg_acq,

    // SAMPLE STREAM
    input wire        fe_valid,
    input wire [11:0] fe_i,
    input wire [11:0] fe_q,
    input wire [31:0] fe_index,

    // PREAMBLE AND SIGNATURE
    input wire        pre_peak,
    input wire [31:0] pre_peak_index,
    input wire        pre_busy_miss,
    input wire        sig_done,
    input wire        sig_strong,
    input wire        sig_size_ok,
    input wire [ 3:0] sig_size_log2,
    input wire [31:0] sig_index,

    // FRAME PARAMETERS AND SYMBOL PEAKS
    input wire        gi_peak,
    input wire [31:0] gi_peak_index,
    input wire [ 3:0] gi_fft_log2,
    input wire [14:0] gi_guard_len,
    input wire [11:0] gi_nsym,
    input wire [ 2:0] gi_known,
    input wire        gi_param_change,

    input wire trk_search_done,
    input wire trk_cp_no_pair,
    input wire trk_mer_loss,
    input wire fft_drop,
    input wire [1:0] csr_bank_busy,
    input wire [6:0] fft_slot_free,
    input wire [6:0] pmap_slot_free,
    input wire [6:0] chest_slot_free,
    input wire [6:0] fdi_slot_free,

    // FILL
    output wire        sync_fill_valid,
    output wire [14:0] sync_fill_addr,
    output wire [23:0] sync_fill_data,
    output wire        sync_fill_done,
    output wire [47:0] sync_fill_desc,

    // STATUS AND STROBES
    output wire        sync_tracking,
    output wire        sync_fe_update,
    output wire [15:0] sync_fe_sample,
    output wire        sync_rate_valid,
    output wire [23:0] sync_rate_est,
    output wire        sync_adopt,
    output wire        sync_adopt_bank,
    output wire        sync_tag,
    output wire        sync_tag_bank,
    output wire [ 1:0] sync_open,
    output wire [ 1:0] sync_discard,
    output wire        sync_miss_hold,
    output wire        sync_miss_discard,
    output wire [ 6:0] sync_slot_cancel,
    output wire        sync_frame,
    output wire        sync_pre_miss,
    output wire [ 2:0] sync_state,
    output wire        sync_lock,
    output wire        sync_lock_lost,
    output wire [ 2:0] sync_lock_cause,
    output wire        sync_stop
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"

  localparam integer PRE_LEN = DLN_PRE_LEN;
  localparam integer LEN_W = 18;  // symbol and frame step lengths
  localparam integer DIST_W = 18;  // saturated signed distances
  localparam [2:0] KNOWN_ALL = 3'b111;
  localparam [3:0] MIN_LOG2 = DLN_FFT_MIN_LOG2[3:0];
  localparam [3:0] MAX_LOG2 = FFT_MAX_LOG2[3:0];
  localparam [3:0] TOP_LOG2 = 4'd15;
  localparam [3:0] RATE_SETTLE = 4'd8;  // cycles for trk to add the rate before fe takes it
  localparam [LEN_W-1:0] ADVANCE_MAX = 18'd32;  // largest fixed window advance

  // CONFIGURATION FIELDS
  wire [     31:0] cfg_np2 = cfg_acq[32*DLN_A_NP2+:32];
  wire [     31:0] cfg_sync = cfg_acq[32*DLN_A_SYNC+:32];
  wire [      7:0] cfg_lock_count = cfg_sync[7:0];
  wire [      7:0] cfg_sync_tol = cfg_sync[15:8];
  wire [     15:0] cfg_backoff = cfg_sync[31:16];
  wire [     15:0] cfg_track_tol = cfg_acq[32*DLN_A_TRACK+:16];
  wire [      3:0] cfg_avg_shift = cfg_acq[32*DLN_A_TRACK+16+:4];
  wire [      3:0] cfg_warm_frames = cfg_acq[32*DLN_A_TRACK+DLN_A_TRACK_WARM_LSB+:4];
  wire             cfg_search_en = cfg_acq[32*DLN_A_TRK+8];

  // FRAME GEOMETRY
  // Lengths are registered from the adopted parameters, and the grid starts
  // one cycle after they are all known, so they are settled before use.
  // The window starts min(G / 4, 32) samples plus the backoff ahead of the
  // timing, because the timing lands up to about 14 samples after the first
  // path on echo channels at every size. The readout turn removes the slope
  // of the advance, so the advance is not scaled down with N.
  reg  [LEN_W-1:0] geo_n_q;  // N
  reg  [LEN_W-1:0] geo_b_req_q;  // advance plus backoff, at most G, as written
  reg  [LEN_W-1:0] geo_b_q;  // the same, in use by the grid
  reg  [LEN_W-1:0] geo_step_q;  // N + G
  reg  [LEN_W-1:0] geo_frame_step_q;  // N + G + preamble
  reg  [LEN_W-1:0] geo_pre_to_win_q;  // preamble + G - backoff
  reg  [LEN_W-1:0] geo_end_q;  // backoff + N, window start to symbol end
  reg  [LEN_W-1:0] geo_lead_q;  // guard start to window start, at least 1
  reg  [LEN_W-1:0] geo_capture_q;  // N / 8
  reg  [     11:0] geo_nsym_q;
  reg  [      3:0] geo_np2_q;
  reg  [      3:0] geo_log2_q;
  reg  [      2:0] geo_known_q;

  wire [LEN_W-1:0] fft_len = {{(LEN_W - 1) {1'b0}}, 1'b1} << gi_fft_log2;
  wire [LEN_W-1:0] guard_len = {{(LEN_W - 15) {1'b0}}, gi_guard_len};
  wire [LEN_W-1:0] backoff_req = {{(LEN_W - 16) {1'b0}}, cfg_backoff};
  wire [LEN_W-1:0] advance_guard = guard_len >> 2;
  wire [LEN_W-1:0] advance_len = (advance_guard < ADVANCE_MAX) ? advance_guard : ADVANCE_MAX;
  wire [LEN_W-1:0] backoff_sum = backoff_req + advance_len;
  wire [LEN_W-1:0] backoff_len = (backoff_sum > guard_len) ? guard_len : backoff_sum;
  wire [      2:0] size_slot = gi_fft_log2[2:0] - MIN_LOG2[2:0];
  wire [      3:0] np2_field = cfg_np2[4*size_slot+:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_n_q          <= {LEN_W{1'b0}};
      geo_b_req_q      <= {LEN_W{1'b0}};
      geo_step_q       <= {LEN_W{1'b0}};
      geo_frame_step_q <= {LEN_W{1'b0}};
      geo_capture_q    <= {LEN_W{1'b0}};
      geo_nsym_q       <= 12'd0;
      geo_np2_q        <= 4'd0;
      geo_log2_q       <= 4'd0;
      geo_known_q      <= 3'd0;
    end else begin
      geo_n_q <= fft_len;
      geo_b_req_q <= backoff_len;
      geo_step_q <= fft_len + guard_len;
      geo_frame_step_q <= fft_len + guard_len + PRE_LEN[LEN_W-1:0];
      geo_capture_q <= fft_len >> 3;
      geo_nsym_q <= gi_nsym;
      geo_np2_q <= np2_field;
      geo_log2_q <= gi_fft_log2;
      geo_known_q <= gi_known;
    end
  end

  // SAMPLE CAPTURE
  reg        smp_valid_q;
  reg        smp_seen_q;
  reg [31:0] smp_index_q;
  reg [23:0] smp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_valid_q <= 1'b0;
      smp_seen_q  <= 1'b0;
      smp_index_q <= 32'd0;
      smp_data_q  <= 24'd0;
    end else if (sw_rst) begin
      smp_valid_q <= 1'b0;
      smp_seen_q  <= 1'b0;
    end else begin
      smp_valid_q <= fe_valid;
      if (fe_valid) begin
        smp_seen_q  <= 1'b1;
        smp_index_q <= fe_index;
        smp_data_q  <= {fe_q, fe_i};
      end
    end
  end

  // TIMING STATE
  reg trk_on_q;  // tracking, fft owns the buffers
  reg [2:0] trk_mode_q;  // OFFSET or TRACK
  reg trk_end_q;  // end of tracking this cycle
  reg acq_fresh_q;  // accepted decode since the last end
  reg [31:0] acq_pre_index_q;  // preamble start of that decode

  // GRID
  reg grd_run_q;
  reg [31:0] grd_win_q;  // window start of the current symbol
  reg [31:0] grd_pre_q;  // expected preamble start of the current frame
  reg [31:0] grd_pre_prev_q;
  reg [31:0] grd_useful_prev_q;  // useful start of the previous symbol
  reg [11:0] grd_sym_q;

  wire [31:0] win_offset = smp_index_q - grd_win_q;
  wire [31:0] n_ext = {{(32 - LEN_W) {1'b0}}, geo_n_q};
  wire [31:0] b_ext = {{(32 - LEN_W) {1'b0}}, geo_b_q};
  wire win_ahead = win_offset[31];
  wire win_inside = ~win_ahead & (win_offset < n_ext);
  wire win_last = win_offset == (n_ext - 32'd1);
  wire grd_advance = grd_run_q & smp_seen_q & ~win_ahead & (win_offset >= (n_ext - 32'd1));
  wire sym_last = ({1'b0, grd_sym_q} + 13'd1) >= {1'b0, geo_nsym_q};
  wire grd_new_frame = grd_advance & sym_last;
  wire grd_start = ~grd_run_q & ~trk_on_q & acq_fresh_q & (geo_known_q == KNOWN_ALL);

  // WINDOW OFFSET
  // A running grid takes a new offset only where it places the next window,
  // which moves by the change so that the timing does not. In tracking the
  // offset and the move are those taken when the gap before it was named.
  wire             gap_named;
  wire [LEN_W-1:0] gap_shift;
  wire [     15:0] gap_move;
  wire             gap_rate;
  wire [LEN_W-1:0] b_place = gap_named ? gap_shift : geo_b_req_q;
  wire [LEN_W-1:0] b_next = (~grd_run_q | grd_advance) ? b_place : geo_b_q;
  wire [LEN_W-1:0] b_move = geo_b_q - b_place;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_b_q          <= {LEN_W{1'b0}};
      geo_pre_to_win_q <= {LEN_W{1'b0}};
      geo_end_q        <= {LEN_W{1'b0}};
      geo_lead_q       <= {LEN_W{1'b0}};
    end else begin
      geo_b_q          <= b_next;
      geo_pre_to_win_q <= PRE_LEN[LEN_W-1:0] + guard_len - b_next;
      geo_end_q        <= b_next + fft_len;
      geo_lead_q       <= (guard_len > b_next) ? (guard_len - b_next) : {{(LEN_W - 1) {1'b0}}, 1'b1};
    end
  end

  // DISTANCE DETECTOR
  reg dd_valid1_q;
  reg [31:0] dd_cur_q;
  reg [31:0] dd_prev_q;
  reg dd_valid2_q;
  reg signed [DIST_W-1:0] dd_dist_q;
  reg [DIST_W-2:0] dd_mag_q;

  wire [DIST_W-1:0] dd_dist_next;
  wire [DIST_W-2:0] dd_mag_next;

  dln_sync_nearest #(
      .DIST_W(DIST_W)
  ) u_nearest (
      .diff_a(dd_cur_q),
      .diff_b(dd_prev_q),
      .distance(dd_dist_next),
      .mag   (dd_mag_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_valid1_q <= 1'b0;
      dd_cur_q    <= 32'd0;
      dd_prev_q   <= 32'd0;
      dd_valid2_q <= 1'b0;
      dd_dist_q   <= {DIST_W{1'b0}};
      dd_mag_q    <= {(DIST_W - 1) {1'b0}};
    end else if (sw_rst) begin
      dd_valid1_q <= 1'b0;
      dd_valid2_q <= 1'b0;
    end else begin
      dd_valid1_q <= gi_peak & grd_run_q & ~trk_on_q;
      if (gi_peak) begin
        dd_cur_q    <= gi_peak_index - (grd_win_q + b_ext);
        dd_prev_q   <= gi_peak_index - grd_useful_prev_q;
      end
      dd_valid2_q <= dd_valid1_q & grd_run_q & ~trk_on_q;
      if (dd_valid1_q) begin
        dd_dist_q   <= dd_dist_next;
        dd_mag_q    <= dd_mag_next;
      end
    end
  end

  // MEASUREMENT, CORRECTION AND LOCK
  // Within twice the tolerance the grid moves by half the distance, truncated
  // toward zero, to average the peak jitter, and the measurement continues the
  // lock run; outside it the grid takes the whole distance and the run
  // restarts. Lock needs a measurement within the tolerance itself, so the
  // halving has pulled the grid in. Peaks beyond N/8 belong to no symbol of
  // the grid.
  reg [7:0] lk_run_q;
  reg lk_start_q;

  wire [7:0] lock_target = (cfg_lock_count == 8'd0) ? 8'd1 : cfg_lock_count;
  wire [DIST_W-2:0] tol_ext = {{(DIST_W - 9) {1'b0}}, cfg_sync_tol};
  wire dd_capture = dd_valid2_q & ({1'b0, dd_mag_q} <= geo_capture_q[DIST_W-1:0]);
  wire dd_in_tol = dd_mag_q <= {tol_ext[DIST_W-3:0], 1'b0};
  wire dd_lock_tol = dd_mag_q <= tol_ext;
  wire [DIST_W-1:0] dd_half = ($signed(
      dd_dist_q
  ) + $signed(
      {{(DIST_W - 1) {1'b0}}, dd_dist_q[DIST_W-1]}
  )) >>> 1;
  wire [DIST_W-1:0] dd_corr = dd_in_tol ? dd_half : dd_dist_q;
  wire dd_apply = dd_capture & grd_run_q & ~trk_on_q;
  wire [31:0] corr_ext = dd_apply ? {{(32 - DIST_W) {dd_corr[DIST_W-1]}}, dd_corr} : 32'd0;
  wire lk_reached = ({1'b0, lk_run_q} + 9'd1) >= {1'b0, lock_target};
  wire lk_event = dd_apply & dd_lock_tol & lk_reached;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_run_q   <= 8'd0;
      lk_start_q <= 1'b0;
    end else if (sw_rst || !grd_run_q || trk_on_q) begin
      lk_run_q   <= 8'd0;
      lk_start_q <= 1'b0;
    end else begin
      lk_start_q <= lk_event;
      if (dd_apply) begin
        if (!dd_in_tol) begin
          lk_run_q <= 8'd0;
        end else if (lk_run_q != 8'hFF) begin
          lk_run_q <= lk_run_q + 8'd1;
        end
      end
    end
  end

  // RATE ESTIMATE
  // The first accepted decode of an acquisition anchors the span, and the
  // estimate at lock is the drift of the latest decode against whole frames.
  reg         rate_anchored_q;
  reg  [31:0] rate_anchor_q;
  reg  [ 3:0] rate_anchor_log2_q;
  wire        rate_done;
  wire [23:0] rate_word;
  reg  [ 3:0] rate_age_q;
  reg         rate_ready_q;
  wire [31:0] rate_span = acq_pre_index_q - rate_anchor_q;

  dln_sync_rate u_rate (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (sw_rst),
      .start   (lk_start_q),
      .anchored(rate_anchored_q),
      .span    (rate_span),
      .step    (geo_step_q),
      .nsym    (geo_nsym_q),
      .done    (rate_done),
      .rate    (rate_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_age_q   <= 4'd0;
      rate_ready_q <= 1'b0;
    end else if (sw_rst || trk_end_q || !trk_on_q) begin
      rate_age_q   <= 4'd0;
      rate_ready_q <= 1'b0;
    end else if (rate_done) begin
      rate_age_q   <= 4'd1;
      rate_ready_q <= 1'b0;
    end else if (rate_age_q != 4'd0) begin
      if (rate_age_q == RATE_SETTLE) begin
        rate_ready_q <= 1'b1;
      end else begin
        rate_age_q <= rate_age_q + 4'd1;
      end
    end
  end

  // PREAMBLE ARRIVAL IN TRACKING
  // At lock the preamble of the accepted decode is measured against the grid
  // at once, so the first output frame already has the window it implies.
  reg         pa_on_q;
  wire        pa_miss;
  wire [15:0] pa_move;
  wire        pa_seed = trk_on_q & ~pa_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pa_on_q <= 1'b0;
    end else if (sw_rst) begin
      pa_on_q <= 1'b0;
    end else begin
      pa_on_q <= trk_on_q;
    end
  end

  wire [15:0] pa_step;
  wire [15:0] move_place = gap_named ? gap_move : pa_move;
  wire [31:0] move_ext = grd_new_frame ? {{16{move_place[15]}}, move_place} : 32'd0;
  wire [31:0] end_ext = {{(32 - LEN_W) {1'b0}}, geo_end_q};

  // SIGNATURE CHECKS
  reg         sg_done_q;
  reg         sg_strong_q;
  reg         sg_valid_q;
  reg  [ 3:0] sg_log2_q;
  reg  [31:0] sg_index_q;
  reg         sg_adopt_q;
  reg         sg_tracking_q;  // the decode came in tracking

  wire        size_above;
  wire        sig_mapped = sig_size_ok & (sig_size_log2 >= MIN_LOG2) & ~size_above;

  generate
    if (MAX_LOG2 < TOP_LOG2) begin : g_size_limit
      assign size_above = sig_size_log2 > MAX_LOG2;
    end else begin : g_size_full
      assign size_above = 1'b0;
    end
  endgenerate
  wire sg_accept = sg_done_q & sg_strong_q & sg_valid_q;
  wire sg_conflict = sg_done_q & sg_strong_q & (~sg_valid_q | (sg_log2_q != geo_log2_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_done_q <= 1'b0;
      sg_strong_q <= 1'b0;
      sg_valid_q <= 1'b0;
      sg_log2_q <= 4'd0;
      sg_index_q <= 32'd0;
      sg_adopt_q <= 1'b0;
      sg_tracking_q <= 1'b0;
    end else if (sw_rst) begin
      sg_done_q  <= 1'b0;
      sg_adopt_q <= 1'b0;
    end else begin
      sg_done_q <= sig_done;
      if (sig_done) begin
        sg_strong_q <= sig_strong;
        sg_valid_q  <= sig_mapped;
        sg_log2_q   <= sig_size_log2;
        sg_index_q  <= sig_index;
      end
      sg_adopt_q <= sig_done & sig_strong & sig_mapped;
      if (sig_done) begin
        sg_tracking_q <= trk_on_q;
      end
    end
  end

  // Measured preambles join the arrival blocks at their strong decode.
  dln_sync_arrival u_arrival (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (sw_rst | ~trk_on_q | trk_end_q),
      .pre_peak      (pre_peak),
      .pre_peak_index(pre_peak_index),
      .pre_busy      (pre_busy_miss),
      .decode        (sg_done_q),
      .decode_index  (sg_index_q),
      .decode_ok     (sg_strong_q & sg_valid_q & (sg_log2_q == geo_log2_q)),
      .seed          (pa_seed),
      .seed_index    (acq_pre_index_q),
      .expect_cur    (grd_pre_q),
      .expect_prev   (grd_pre_prev_q),
      .tolerance     (cfg_track_tol),
      .seed_tolerance(cfg_sync_tol),
      .avg_shift     (cfg_avg_shift),
      .new_frame     (grd_new_frame),
      .move_taken    (move_place),
      .miss          (pa_miss),
      .move          (pa_move),
      .step          (pa_step)
  );

  // RATE ANCHOR
  wire anchor_take = sg_accept & ~trk_on_q & (~rate_anchored_q | (sg_log2_q != rate_anchor_log2_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_anchored_q    <= 1'b0;
      rate_anchor_q      <= 32'd0;
      rate_anchor_log2_q <= 4'd0;
    end else if (sw_rst || trk_end_q) begin
      rate_anchored_q <= 1'b0;
    end else if (anchor_take) begin
      rate_anchored_q    <= 1'b1;
      rate_anchor_q      <= sg_index_q;
      rate_anchor_log2_q <= sg_log2_q;
    end
  end

  // TIMING MISS
  // A preamble off the expected starts ends tracking only when its capture
  // decodes strong, so a false detection on the symbols is ignored like any
  // weak decode. A peak that found the banks busy has no decode and is dropped.
  reg        tm_busy1_q;
  reg        tm_busy2_q;
  reg        tm_pending_q;
  reg [31:0] tm_index_q;

  wire       tm_decoded = tm_pending_q & sg_done_q & (sg_index_q == tm_index_q);
  wire       timing_miss = tm_decoded & sg_strong_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_busy1_q   <= 1'b0;
      tm_busy2_q   <= 1'b0;
      tm_pending_q <= 1'b0;
      tm_index_q   <= 32'd0;
    end else if (sw_rst || !trk_on_q || trk_end_q) begin
      tm_busy1_q   <= 1'b0;
      tm_busy2_q   <= 1'b0;
      tm_pending_q <= 1'b0;
    end else begin
      tm_busy1_q <= pre_busy_miss;
      tm_busy2_q <= tm_busy1_q;
      if (pa_miss && !tm_busy2_q) begin
        tm_pending_q <= 1'b1;
        tm_index_q   <= pre_peak_index;
      end else if (tm_decoded) begin
        tm_pending_q <= 1'b0;
      end
    end
  end

  // ACQUISITION AND TRACKING CONTROL
  wire mer_lose;
  wire cp_lose;
  wire trk_lose = trk_on_q & (timing_miss | sg_conflict | gi_param_change | mer_lose | cp_lose);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_on_q        <= 1'b0;
      trk_mode_q      <= DLN_ST_TRACK;
      trk_end_q       <= 1'b0;
      acq_fresh_q     <= 1'b0;
      acq_pre_index_q <= 32'd0;
    end else if (sw_rst) begin
      trk_on_q    <= 1'b0;
      trk_mode_q  <= DLN_ST_TRACK;
      trk_end_q   <= 1'b0;
      acq_fresh_q <= 1'b0;
    end else begin
      trk_end_q <= trk_lose;
      if (sg_accept) begin
        acq_fresh_q     <= 1'b1;
        acq_pre_index_q <= sg_index_q;
      end
      if (trk_lose) begin
        trk_on_q    <= 1'b0;
        acq_fresh_q <= 1'b0;
      end else if (lk_event) begin
        trk_on_q   <= 1'b1;
        trk_mode_q <= cfg_search_en ? DLN_ST_OFFSET : DLN_ST_TRACK;
      end else if (trk_on_q && trk_search_done && (trk_mode_q == DLN_ST_OFFSET)) begin
        trk_mode_q <= DLN_ST_TRACK;
      end
    end
  end

  // FRAME RECORDS AND BANKS
  // A frame's preamble is expected where the arrival measures it, with every
  // decided move in, also the part that waits for a later frame start.
  wire        fr_start = grd_new_frame & trk_on_q & ~trk_lose;
  wire [31:0] fr_expect = grd_win_q + end_ext + {{16{pa_move[15]}}, pa_move};
  wire        fr_bank;
  wire [ 1:0] fr_open;
  wire [ 1:0] fr_discard;
  wire        fr_adopt;
  wire        fr_adopt_bank;
  wire        fr_confirm;
  wire        fr_miss;

  dln_sync_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (sw_rst),
      .tracking      (trk_on_q),
      .counting      (trk_on_q & (trk_mode_q == DLN_ST_TRACK)),
      .lose          (trk_lose),
      .frame_start   (fr_start),
      .frame_expect  (fr_expect),
      .move_step     (pa_step),
      .tolerance     (cfg_track_tol),
      .size_log2     (geo_log2_q),
      .sample_index  (smp_index_q),
      .pre_peak      (pre_peak),
      .pre_peak_index(pre_peak_index),
      .pre_busy_miss (pre_busy_miss),
      .decode        (sg_done_q),
      .decode_index  (sg_index_q),
      .acq_adopt     (sg_adopt_q & ~sg_tracking_q & ~trk_on_q),
      .bank_busy     (csr_bank_busy),
      .cur_bank      (fr_bank),
      .open          (fr_open),
      .discard       (fr_discard),
      .adopt         (fr_adopt),
      .adopt_bank    (fr_adopt_bank),
      .confirm       (fr_confirm),
      .pre_miss      (fr_miss)
  );

  // GRID UPDATE
  // A decode that finds no measurement run in progress restarts the grid
  // from its preamble, so a grid started from a poor detection recovers.
  wire grd_retry = grd_run_q & sg_accept & (lk_run_q == 8'd0);
  wire grd_stop = trk_lose | (~trk_on_q & (gi_param_change | grd_retry |
      (geo_known_q != KNOWN_ALL)));
  wire [31:0] pre_to_win_ext = {{(32 - LEN_W) {1'b0}}, geo_pre_to_win_q};
  wire [LEN_W-1:0] step_move = (sym_last ? geo_frame_step_q : geo_step_q) + b_move;
  wire [31:0] step_move_ext = {{(32 - LEN_W) {1'b0}}, step_move};
  wire [31:0] win_base = grd_advance ? (grd_win_q + step_move_ext) : grd_win_q;
  wire [31:0] pre_base = grd_new_frame ? (grd_win_q + end_ext) : grd_pre_q;
  wire [31:0] pre_prev_base = grd_new_frame ? grd_pre_q : grd_pre_prev_q;
  wire [31:0] useful_prev_base = grd_advance ? (grd_win_q + b_ext) : grd_useful_prev_q;

  // Corrections come only in acquisition and moves only in tracking, so one
  // adder serves both.
  wire [31:0] shift_ext = trk_on_q ? move_ext : corr_ext;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grd_run_q         <= 1'b0;
      grd_win_q         <= 32'd0;
      grd_pre_q         <= 32'd0;
      grd_pre_prev_q    <= 32'd0;
      grd_useful_prev_q <= 32'd0;
      grd_sym_q         <= 12'd0;
    end else if (sw_rst || grd_stop) begin
      grd_run_q <= 1'b0;
    end else if (grd_start) begin
      grd_run_q         <= 1'b1;
      grd_pre_q         <= acq_pre_index_q;
      grd_pre_prev_q    <= acq_pre_index_q;
      grd_win_q         <= acq_pre_index_q + pre_to_win_ext;
      grd_useful_prev_q <= acq_pre_index_q - n_ext;
      grd_sym_q         <= 12'd0;
    end else if (grd_run_q) begin
      grd_win_q         <= win_base + shift_ext;
      grd_pre_q         <= pre_base + shift_ext;
      grd_pre_prev_q    <= pre_prev_base + corr_ext;
      grd_useful_prev_q <= useful_prev_base + corr_ext;
      if (grd_advance) begin
        grd_sym_q <= sym_last ? 12'd0 : (grd_sym_q + 12'd1);
      end
    end
  end

  // FILL AND DESCRIPTORS
  reg         fl_enable_q;  // windows are written
  reg         fl_out_q;  // output has started
  reg         fl_pair_q;  // the previous window was written
  reg         fl_valid_q;
  reg  [14:0] fl_addr_q;
  reg  [23:0] fl_data_q;
  reg         fl_last_q;  // last sample of the window on the fill port
  reg         fl_done_q;
  reg  [47:0] fl_desc_q;
  reg  [11:0] ds_sym_q;
  reg         ds_p2_q;
  reg         ds_first_q;
  reg         ds_last_q;
  reg  [ 3:0] ds_log2_q;
  reg  [14:0] ds_shift_q;
  reg         ds_discard_q;
  reg         ds_warm_q;
  reg         ds_pair_q;
  reg         warm_ready_q;  // the words of TRACK have reached the front end
  reg         ds_bank_q;
  reg  [ 3:0] warm_frames_q;  // whole warm frames begun
  reg         upd_pending_q;  // window done, guard start still to come

  wire        fl_write = smp_valid_q & fl_enable_q & trk_on_q & grd_run_q & win_inside;
  wire        fl_begin = fl_write & (win_offset == 32'd0);
  wire        fl_end = fl_write & win_last;
  wire        out_frame = (grd_sym_q == 12'd0) & (trk_mode_q == DLN_ST_TRACK);
  wire        out_next = fl_out_q | (out_frame & (warm_frames_q >= cfg_warm_frames));
  wire        sym_p2 = {8'd0, grd_sym_q} < {16'd0, geo_np2_q};
  wire        sym_pair = ({8'd0, grd_sym_q} > {16'd0, geo_np2_q}) & fl_pair_q;
  wire        fl_arm = trk_on_q & gap_named & gap_rate & grd_advance & ~fl_enable_q;

  // first sample of the next guard interval
  wire [31:0] lead_ext = {{(32 - LEN_W) {1'b0}}, geo_lead_q};
  wire        guard_reached = $signed(win_offset) >= $signed(32'd0 - lead_ext);
  wire        upd_due = upd_pending_q & smp_valid_q & ~grd_advance & guard_reached;

  // PREAMBLES OFF THE EXPECTED START
  wire        mh_hold;
  wire        mh_discard;
  wire [DLN_SLOTS-1:0] mh_take;
  wire [DLN_DESC_SLOT_W-1:0] sl_next;
  wire [DLN_DESC_SLOT_W-1:0] sl_next_free;

  dln_sync_miss #(
      .SLOTS (DLN_SLOTS),
      .SLOT_W(DLN_DESC_SLOT_W)
  ) u_miss (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (sw_rst),
      .tracking    (trk_on_q),
      .lose        (trk_lose),
      .restart     (lk_event),
      .size_log2   (geo_log2_q),
      .sample_index(smp_index_q),
      .report      (pa_miss & ~tm_busy2_q),
      .report_index(pre_peak_index),
      .decode      (sg_done_q),
      .decode_index(sg_index_q),
      .fill_end    (fl_end),
      .fill_slot   (sl_next_free),
      .hold        (mh_hold),
      .discard     (mh_discard),
      .take_mask   (mh_take)
  );

  // SYMBOLS IN FLIGHT
  wire [DLN_SLOTS-1:0] sl_cancel;
  wire [DLN_SLOTS-1:0] sl_used;
  wire                 sl_full;

  dln_sync_slots #(
      .SLOTS (DLN_SLOTS),
      .SLOT_W(DLN_DESC_SLOT_W)
  ) u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (sw_rst),
      .reserve     (fl_end),
      .cut         (trk_lose | ~trk_on_q),
      .alloc       (fl_done_q),
      .release_mask(fft_slot_free | pmap_slot_free | chest_slot_free | fdi_slot_free),
      .cancel_mask (mh_take),
      .next_free   (sl_next_free),
      .next_slot   (sl_next),
      .full        (sl_full),
      .used        (sl_used),
      .cancel      (sl_cancel)
  );

  wire        ds_open = fr_open[ds_bank_q] | mh_hold;

  // FRONT-END UPDATE SAMPLE
  dln_sync_gap #(
      .LEN_W(LEN_W)
  ) u_gap (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (sw_rst | trk_lose),
      .tracking     (trk_on_q),
      .sample_valid (smp_valid_q),
      .window_inside(grd_run_q & win_inside),
      .window_offset(win_offset),
      .window_start (grd_win_q),
      .fft_len      (geo_n_q),
      .guard_len    (guard_len),
      .frame_last   (sym_last),
      .advance      (grd_advance),
      .shift_now    (geo_b_q),
      .shift_request(geo_b_req_q),
      .move_request (pa_move),
      .rate_ready   (rate_ready_q),
      .named        (gap_named),
      .named_shift  (gap_shift),
      .named_move   (gap_move),
      .named_rate   (gap_rate),
      .update       (sync_fe_update),
      .update_sample(sync_fe_sample)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_enable_q   <= 1'b0;
      fl_out_q      <= 1'b0;
      fl_pair_q     <= 1'b0;
      fl_valid_q    <= 1'b0;
      fl_addr_q     <= 15'd0;
      fl_data_q     <= 24'd0;
      fl_last_q     <= 1'b0;
      fl_done_q     <= 1'b0;
      fl_desc_q     <= 48'd0;
      ds_sym_q      <= 12'd0;
      ds_p2_q       <= 1'b0;
      ds_first_q    <= 1'b0;
      ds_last_q     <= 1'b0;
      ds_log2_q     <= 4'd0;
      ds_shift_q    <= 15'd0;
      ds_discard_q  <= 1'b0;
      ds_warm_q     <= 1'b0;
      ds_pair_q     <= 1'b0;
      warm_ready_q  <= 1'b0;
      ds_bank_q     <= 1'b0;
      warm_frames_q <= 4'd0;
      upd_pending_q <= 1'b0;
    end else if (sw_rst || trk_lose || !trk_on_q) begin
      fl_enable_q   <= 1'b0;
      fl_out_q      <= 1'b0;
      fl_pair_q     <= 1'b0;
      fl_valid_q    <= 1'b0;
      fl_last_q     <= 1'b0;
      fl_done_q     <= 1'b0;
      upd_pending_q <= 1'b0;
      warm_ready_q  <= 1'b0;
      warm_frames_q <= 4'd0;
    end else begin
      // A window that starts after the first update in TRACK sees the words
      // of the integer search, so its pilots can feed the loops.
      if (sync_fe_update && (trk_mode_q == DLN_ST_TRACK)) begin
        warm_ready_q <= 1'b1;
      end
      if (grd_advance) begin
        upd_pending_q <= 1'b1;
      end else if (upd_due) begin
        upd_pending_q <= 1'b0;
      end
      fl_valid_q <= fl_write;
      if (fl_write) begin
        fl_addr_q <= win_offset[14:0];
        fl_data_q <= smp_data_q;
      end
      if (fl_arm) begin
        fl_enable_q <= 1'b1;
      end
      // whole warm frames before the output
      if (fl_begin && out_frame && !out_next) begin
        warm_frames_q <= warm_frames_q + 4'd1;
      end
      if (fl_begin) begin
        fl_out_q     <= out_next;
        ds_sym_q     <= grd_sym_q;
        ds_p2_q      <= sym_p2;
        ds_first_q   <= grd_sym_q == 12'd0;
        ds_last_q    <= sym_last;
        ds_log2_q    <= geo_log2_q;
        ds_shift_q   <= geo_b_q[14:0];
        ds_discard_q <= ~out_next;
        ds_warm_q    <= ~out_next & warm_ready_q;
        ds_pair_q    <= sym_pair;
        ds_bank_q    <= fr_bank;
      end
      fl_last_q <= fl_end;
      fl_done_q <= fl_last_q;
      if (fl_last_q) begin
        fl_pair_q <= 1'b1;
        // A warm window of a frame still waiting for its verdict could be read
        // with the bank before its adoption, so it is discarded unread.
        fl_desc_q <= {
          ds_shift_q,
          sl_next,
          ds_warm_q & ~ds_open,
          1'b0,
          ~ds_discard_q & ds_open,
          ds_pair_q,
          ds_discard_q,
          5'd0,
          ds_log2_q,
          ds_bank_q,
          ds_last_q,
          ds_first_q,
          ds_p2_q,
          ds_sym_q
        };
      end
    end
  end

  // MER LOSS OF LOCK
  // A low MER ends tracking at the next guard, where no window is being filled.
  reg       mer_pending_q;
  reg       cp_pending_q;
  reg [2:0] lock_cause_q;

  assign mer_lose = mer_pending_q & upd_due;
  assign cp_lose  = cp_pending_q & upd_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_pending_q <= 1'b0;
    end else if (sw_rst || !trk_on_q || trk_lose) begin
      mer_pending_q <= 1'b0;
    end else if (trk_mer_loss) begin
      mer_pending_q <= 1'b1;
    end
  end

  // a continual-pilot list the search cannot use ends tracking the same way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_pending_q <= 1'b0;
    end else if (sw_rst || !trk_on_q || trk_lose) begin
      cp_pending_q <= 1'b0;
    end else if (trk_cp_no_pair) begin
      cp_pending_q <= 1'b1;
    end
  end

  // Lowest cause number first. A loss in the cycle of a software reset is
  // cancelled with it, so its cause is not kept either.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_cause_q <= DLN_LOCK_NONE;
    end else if (trk_lose && !sw_rst) begin
      lock_cause_q <= timing_miss ? DLN_LOCK_TIMING :
                      ((sg_conflict & sg_valid_q) | gi_param_change) ? DLN_LOCK_SIZE :
                      sg_conflict ? DLN_LOCK_UNMAPPED :
                      mer_lose ? DLN_LOCK_MER : DLN_LOCK_CP_PAIR;
    end
  end

  // STATE
  // After tracking ends the state reads GUARD until the controller has
  // dropped its symbol count or the grid starts again, so it never shows
  // SYNC for the cycles in which the controller still reports the old count.
  reg [2:0] st_state_q;
  reg       st_restart_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_restart_q <= 1'b0;
    end else if (sw_rst || !gi_known[2] || grd_start) begin
      st_restart_q <= 1'b0;
    end else if (trk_lose) begin
      st_restart_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_state_q <= DLN_ST_IDLE;
    end else if (sw_rst) begin
      st_state_q <= DLN_ST_IDLE;
    end else if (trk_on_q && !trk_lose) begin
      st_state_q <= trk_mode_q;
    end else if (trk_lose || st_restart_q) begin
      st_state_q <= DLN_ST_GUARD;
    end else if (gi_known[2]) begin
      st_state_q <= DLN_ST_SYNC;
    end else if (gi_known[1]) begin
      st_state_q <= DLN_ST_FRAME;
    end else if (gi_known[0]) begin
      st_state_q <= DLN_ST_GUARD;
    end else begin
      st_state_q <= DLN_ST_SEARCH;
    end
  end

  // OUTPUTS
  assign sync_fill_valid = fl_valid_q;
  assign sync_fill_addr  = fl_addr_q;
  assign sync_fill_data  = fl_data_q;
  assign sync_fill_done  = fl_done_q;
  assign sync_fill_desc  = fl_desc_q;
  assign sync_tracking   = trk_on_q;
  assign sync_rate_valid = rate_done & trk_on_q;
  assign sync_rate_est   = rate_word;
  assign sync_adopt      = fr_adopt;
  assign sync_adopt_bank = fr_adopt_bank;
  assign sync_tag        = fl_done_q & ~fl_desc_q[DLN_DESC_HOLD] &
      (~fl_desc_q[DLN_DESC_DISCARD] | fl_desc_q[DLN_DESC_WARM]);
  assign sync_tag_bank   = fl_desc_q[DLN_DESC_BANK];
  assign sync_open       = fr_open;
  assign sync_discard    = fr_discard;
  assign sync_miss_hold  = mh_hold;
  assign sync_miss_discard = mh_discard;
  assign sync_slot_cancel = sl_cancel;
  assign sync_frame      = fr_confirm;
  assign sync_pre_miss   = fr_miss;
  assign sync_state      = st_state_q;
  // shown with the state, a cycle after trk_on_q rises
  assign sync_lock       = (st_state_q == DLN_ST_OFFSET) | (st_state_q == DLN_ST_TRACK);
  assign sync_lock_lost  = trk_end_q;
  assign sync_lock_cause = lock_cause_q;
  assign sync_stop       = trk_end_q;

  // The fft reports its own drops downstream; sync keeps no state on them.
  wire unused_ok = &{1'b0, fft_drop, cfg_acq, sl_used, sl_full, 1'b0};

endmodule
