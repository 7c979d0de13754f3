// Unit testbench of dln_sync with a timing model of the transmitted frames
module tb_sync;

  localparam int FFT_MAX_LOG2 = 15;
  `include "dln_defs.vh"
  localparam int PRE_LEN = 2048;
  localparam int WATCHDOG_CYCLES = 60_000_000;

  // acquisition register words used by sync
  localparam int A_NP2 = 11;
  localparam int A_SYNC = 12;
  localparam int A_TRACK = 13;
  localparam int A_TRK = 14;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_SEARCH = 3'd1;
  localparam logic [2:0] ST_GUARD = 3'd2;
  localparam logic [2:0] ST_FRAME = 3'd3;
  localparam logic [2:0] ST_SYNC = 3'd4;
  localparam logic [2:0] ST_OFFSET = 3'd5;
  localparam logic [2:0] ST_TRACK = 3'd6;

  // detection latencies of the modelled units, in samples after the event
  localparam int PRE_LAT = 40;  // preamble peak after the preamble's end
  localparam int SIG_LAT = 300;  // decode after the peak
  localparam int GI_LAT = 12;  // symbol peak after the symbol's end
  localparam longint RATE_DRIFT_MIN = 12;  // smallest drift of a nonzero clock estimate
  localparam longint RATE_SPAN_MIN = 262144;  // shortest span of preamble starts for a clock estimate

  typedef enum {
    END_NONE,
    END_SIZE,
    END_UNMAPPED,
    END_MISS
  } ending_t;

  // SCENARIO
  typedef struct {
    string   name;
    int      log2;
    int      guard;
    int      nsym;
    int      np2;
    int      backoff;
    int      lock_count;
    int      sync_tol;
    int      track_tol;
    int      avg_shift;
    int      warm_frames;       // TRACK[23:20]
    bit      search;
    int      gi_jitter;
    int      gi_bias;           // symbol peaks reported late by this many samples
    real     ppm;
    int      frames;
    int      jump_frame;
    int      jump;
    int      jump2_frame;       // a second jump, after the first
    int      jump2;
    int      weak_frame;
    ending_t ending;
    int      end_frame;
    bit      ctl_frozen;        // controller ignores decodes while tracking
    int      pre_error;         // preamble index error of the acquisition frames
    int      pre_error_frames;
    int      sig_lat;           // decode after the peak
    int      miss_frame;        // no preamble detected
    int      busy_frame;        // the preamble finds the capture banks busy
    int      nodecode_frame;    // detected, its decode never comes
    int      bank_busy_frame;   // the bank this frame adopts into stays in use
    int      bank_busy_until;   // samples after the frame's start
    int      false_frame;       // a detection on this frame's second symbol
    bit      false_busy;        // it finds the capture banks busy, else it decodes weak
    int      backoff_frame;     // SYNC.BACKOFF written in this frame's second window
    int      backoff_new;
    int      backoff_at_end;    // written this many samples before that window ends, else mid-window
    int      false_early_from;  // from this frame a detection 40 samples early takes the
                                // capture and decodes weak, and the real preamble is busy
    int      early;             // END_MISS: the ending preamble this many samples early, not late
    int      far_false_frame;   // a detection this many samples ahead of this frame's
    int      far_false_lead;    // preamble takes the capture and decodes weak
    bit      far_false_silent;  // its decode never comes
    bit      rate_expect_zero;  // no clock offset: the estimate must be 0
  } scenario_t;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  logic sw_rst = 1'b1;
  logic [32*16-1:0] cfg_acq = '0;
  logic fe_valid = 0;
  logic [11:0] fe_i = 0, fe_q = 0;
  logic [31:0] fe_index = 0;
  logic pre_busy_miss = 0;
  logic [1:0] csr_bank_busy = 2'b00;
  logic pre_peak = 0, sig_done = 0, sig_strong = 0, sig_size_ok = 0, gi_peak = 0;
  logic [31:0] pre_peak_index = 0, sig_index = 0, gi_peak_index = 0;
  logic [3:0] sig_size_log2 = 0, gi_fft_log2 = 0;
  logic [14:0] gi_guard_len = 0;
  logic [11:0] gi_nsym = 0;
  logic [ 2:0] gi_known = 0;
  logic gi_param_change = 0, trk_search_done = 0;
  logic trk_mer_loss = 0;

  logic sync_fill_valid, sync_fill_done, sync_tracking, sync_fe_update, sync_rate_valid;
  logic [15:0] sync_fe_sample;
  logic sync_adopt, sync_lock, sync_lock_lost, sync_stop;
  logic sync_adopt_bank, sync_tag, sync_tag_bank, sync_frame, sync_pre_miss;
  logic [1:0] sync_open, sync_discard;
  logic sync_miss_hold, sync_miss_discard;
  logic [DLN_SLOTS-1:0] sync_slot_cancel;
  logic [DLN_SLOTS-1:0] fdi_slot_free = '0;
  logic [14:0] sync_fill_addr;
  logic [23:0] sync_fill_data;
  logic [47:0] sync_fill_desc;
  logic [23:0] sync_rate_est;
  logic [ 2:0] sync_state;
  logic [ 2:0] sync_lock_cause;

  dln_sync #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .fe_valid       (fe_valid),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .fe_index       (fe_index),
      .pre_peak       (pre_peak),
      .pre_peak_index (pre_peak_index),
      .pre_busy_miss  (pre_busy_miss),
      .sig_done       (sig_done),
      .sig_strong     (sig_strong),
      .sig_size_ok    (sig_size_ok),
      .sig_size_log2  (sig_size_log2),
      .sig_index      (sig_index),
      .gi_peak        (gi_peak),
      .gi_peak_index  (gi_peak_index),
      .gi_fft_log2    (gi_fft_log2),
      .gi_guard_len   (gi_guard_len),
      .gi_nsym        (gi_nsym),
      .gi_known       (gi_known),
      .gi_param_change(gi_param_change),
      .trk_search_done(trk_search_done),
      .trk_mer_loss   (trk_mer_loss),
      .trk_cp_no_pair (1'b0),
      .fft_drop       (1'b0),
      .csr_bank_busy  (csr_bank_busy),
      .fft_slot_free  ('0),
      .pmap_slot_free ('0),
      .chest_slot_free('0),
      .fdi_slot_free  (fdi_slot_free),
      .sync_fill_valid(sync_fill_valid),
      .sync_fill_addr (sync_fill_addr),
      .sync_fill_data (sync_fill_data),
      .sync_fill_done (sync_fill_done),
      .sync_fill_desc (sync_fill_desc),
      .sync_tracking  (sync_tracking),
      .sync_fe_update (sync_fe_update),
      .sync_fe_sample (sync_fe_sample),
      .sync_rate_valid(sync_rate_valid),
      .sync_rate_est  (sync_rate_est),
      .sync_adopt     (sync_adopt),
      .sync_adopt_bank(sync_adopt_bank),
      .sync_tag       (sync_tag),
      .sync_tag_bank  (sync_tag_bank),
      .sync_open      (sync_open),
      .sync_discard   (sync_discard),
      .sync_miss_hold (sync_miss_hold),
      .sync_miss_discard(sync_miss_discard),
      .sync_slot_cancel(sync_slot_cancel),
      .sync_frame     (sync_frame),
      .sync_pre_miss  (sync_pre_miss),
      .sync_state     (sync_state),
      .sync_lock      (sync_lock),
      .sync_lock_lost (sync_lock_lost),
      .sync_lock_cause(sync_lock_cause),
      .sync_stop      (sync_stop)
  );

  // CHECK BOOKKEEPING
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // TIMING MODEL
  // Frame k starts at pre_start[k]. Symbol l has its useful part at
  // useful[k][l] = pre_start[k] + 2048 + l*(N+G) + G, scaled by the clock
  // offset when there is one. Indices are those of the sample stream.
  scenario_t sc;
  localparam int MAX_FRAMES = 16;
  localparam int MAX_SYMS = 64;
  longint pre_start[MAX_FRAMES];
  int frame_log2[MAX_FRAMES];
  int frame_guard[MAX_FRAMES];
  int frame_nsym[MAX_FRAMES];
  longint useful[MAX_FRAMES][MAX_SYMS];

  // OBSERVER STATE
  longint win_start;
  int win_frame, win_sym, win_err;
  int prev_frame = -1, prev_sym = -1;
  bit out_armed = 0, out_started = 0;
  int warm_frames_seen = 0;  // frame starts that began a whole warm frame
  int out_first_frame = -1;
  // a window is warm when it starts, before the output, after an update sent in TRACK
  bit update_seen = 0, warm_armed = 0, win_warm = 0;
  int warm_windows = 0;
  bit win_open = 0;
  longint win_last;  // last sample of the latest window
  // completed windows in tracking, for the take-back at a report
  longint done_end[$];
  int done_slot[$];
  // The bench ends every symbol downstream once four later windows are done,
  // and every one in flight at a software reset.
  int flight_slot[$];
  logic [DLN_SLOTS-1:0] cancel_q = '0;
  int windows_checked = 0, windows_output = 0, fe_updates_gap = 0;
  int bank_tag = 0, adoptions = 0;
  int max_err_settled = 0;

  // Expected window error per frame under the arrival averaging of the
  // specification: blocks of 2^TRACK[19:16] preambles measured in tracking,
  // the rounded block average moving the windows from the next frame on. The
  // accepted preamble measured at lock and the first preamble measured in
  // tracking are blocks of their own before them.
  int expect_err[MAX_FRAMES];
  int jump_err[MAX_FRAMES];  // window error from the jumps alone
  int arrival_sum = 0, arrival_count = 0;
  bit arrival_primed = 0;
  // Every move decided so far counts in a measurement, also one that waits
  // for a later frame start, and so does the grid's offset at lock.
  int moves_decided = 0;
  int grid_offset = 0;
  bit lock_seen = 0, lost_seen = 0, rate_seen = 0;
  longint lost_sample = -1;
  logic [2:0] state_trace[$];
  logic [2:0] state_seen_q = ST_IDLE;
  logic lock_q = 1'b0;
  real rate_expected;
  int rate_got;
  // preamble starts of the acquisition decodes that the estimate is taken from
  longint rate_anchor = -1;
  int rate_anchor_log2 = 0;
  longint rate_latest = -1;
  longint lock_anchor = -1;
  longint lock_latest = -1;
  int sync_peaks = 0;
  bit jump_seen = 0;

  function automatic int lock_slack();
    int err;
    err = (sc.pre_error < 0) ? -sc.pre_error : sc.pre_error;
    // a start beyond N/8 is never measured, and the grid waits for the next decode
    if (err > ((1 << sc.log2) >> 3)) return 1 << 20;
    return ((err + sc.gi_jitter + sc.gi_bias > sc.sync_tol) ? 1 : 0) +
        ((sc.gi_jitter > 0 || sc.gi_bias != 0) ? 2 : 0);
  endfunction

  // scheduled unit events, keyed by the stream index at which they fire
  longint pre_at[longint];  // -> frame
  longint gi_at [longint];  // -> reported peak index
  longint sig_at[longint];  // -> frame
  // a preamble off its expected start holds the windows from its report to its decode
  longint mh_from = -1, mh_until = -1;
  longint false_pre_at[longint];  // -> reported index of a false detection
  longint false_sig_at[longint];

  function automatic bit false_early(input int k);
    return sc.false_early_from >= 0 && k >= sc.false_early_from;
  endfunction

  function automatic bit is_busy(input int k);
    return k == sc.busy_frame || false_early(k);
  endfunction

  // nearest sample of a nominal time under the clock offset
  function automatic longint scale(longint nominal);
    real exact;
    exact = real'(nominal) * (1.0 + sc.ppm * 1.0e-6);
    return longint'(exact);
  endfunction

  function automatic void build_timeline();
    longint start, nominal;
    int n, g, l, lg;
    pre_at.delete();
    gi_at.delete();
    sig_at.delete();
    false_pre_at.delete();
    false_sig_at.delete();
    mh_from  = -1;
    mh_until = -1;
    nominal = 3000;
    for (int k = 0; k < sc.frames; k++) begin
      lg = sc.log2;
      g  = sc.guard;
      l  = sc.nsym;
      if (sc.ending == END_SIZE && k >= sc.end_frame) begin
        lg = sc.log2 + 1;
        g  = 2 * sc.guard;
      end
      if (k == sc.jump_frame) nominal += sc.jump;
      if (k == sc.jump2_frame) nominal += sc.jump2;
      jump_err[k] = ((sc.jump_frame >= 0 && k >= sc.jump_frame) ? -sc.jump : 0) +
          ((sc.jump2_frame >= 0 && k >= sc.jump2_frame) ? -sc.jump2 : 0);
      expect_err[k] = jump_err[k];
      if (sc.ending == END_MISS && k == sc.end_frame) begin
        if (sc.early > 0) nominal -= sc.early;
        else nominal += sc.track_tol + 36;
        mh_from  = scale(nominal) + PRE_LEN + PRE_LAT;
        mh_until = mh_from + sc.sig_lat;
      end
      n = 1 << lg;
      start = scale(nominal);
      pre_start[k] = start;
      frame_log2[k] = lg;
      frame_guard[k] = g;
      frame_nsym[k] = l;
      for (int s = 0; s < l; s++) begin
        useful[k][s] = scale(nominal + PRE_LEN + s * (n + g) + g);
      end
      if (k != sc.miss_frame) pre_at[start+PRE_LEN+PRE_LAT] = k;
      if (k == sc.false_frame) begin
        false_pre_at[useful[k][1]+PRE_LEN+PRE_LAT] = useful[k][1];
        if (!sc.false_busy) begin
          false_sig_at[useful[k][1]+PRE_LEN+PRE_LAT+sc.sig_lat] = useful[k][1];
          mh_from  = useful[k][1] + PRE_LEN + PRE_LAT;
          mh_until = mh_from + sc.sig_lat;
        end
      end
      if (k == sc.far_false_frame) begin
        false_pre_at[start-sc.far_false_lead+PRE_LEN+PRE_LAT] = start - sc.far_false_lead;
        mh_from  = start - sc.far_false_lead + PRE_LEN + PRE_LAT;
        if (sc.far_false_silent) begin
          mh_until = start - sc.far_false_lead + decode_due(lg);
        end else begin
          false_sig_at[mh_from+sc.sig_lat] = start - sc.far_false_lead;
          mh_until = mh_from + sc.sig_lat;
        end
      end
      if (false_early(k)) begin
        false_pre_at[start-40+PRE_LEN+PRE_LAT] = start - 40;
        false_sig_at[start-40+PRE_LEN+PRE_LAT+sc.sig_lat] = start - 40;
      end
      if (k != sc.miss_frame && !is_busy(k) && k != sc.nodecode_frame)
        sig_at[start+PRE_LEN+PRE_LAT+sc.sig_lat] = k;
      for (int s = 0; s < l; s++) begin
        gi_at[useful[k][s]+n+GI_LAT+s%3] = useful[k][s] + sc.gi_bias +
            ((sc.gi_jitter == 0) ? 0 : $urandom_range(0, 2 * sc.gi_jitter) - sc.gi_jitter);
      end
      nominal += PRE_LEN + l * (n + g);
    end
  endfunction

  // SAMPLE STREAM AND UNIT MODELS
  longint stream_index = 0;
  bit     models_clear = 0;
  bit     stream_run = 0;
  longint last_sample;

  // frame-parameter controller as the specification orders it: size, then
  // guard at the next preamble, then the count at the one after
  int     ctl_log2 = 11;
  int     decodes_accepted = 0;
  int     decodes_acq = 0;
  int     adopt_pulses = 0;

  // A move decided at sample t is made at the first frame start whose gap is
  // named after t, 64 samples before the end of the frame's last window.
  function automatic int first_named_after(input longint t);
    for (int j = 1; j < sc.frames; j++)
      if (pre_start[j] + expect_err[j-1] - window_lead(frame_log2[j-1], frame_guard[j-1]) - 64 > t)
        return j;
    return sc.frames;
  endfunction

  task automatic make_move(input int move, input longint decided_at);
    for (int j = first_named_after(decided_at); j < MAX_FRAMES; j++) expect_err[j] += move;
    moves_decided += move;
  endtask

  // preamble k measured against its expected start with every move decided so far
  task automatic model_arrival(input int k);
    int shift, block, move;
    shift = arrival_primed ? sc.avg_shift : 0;
    block = 1 << shift;
    arrival_sum += -(jump_err[k] + grid_offset + moves_decided);
    arrival_count++;
    if (arrival_count == block) begin
      move = (arrival_sum + block / 2) >>> shift;
      if (shift == 0) move = arrival_sum;
      make_move(move, stream_index);
      arrival_sum    = 0;
      arrival_count  = 0;
      arrival_primed = 1;
    end
  endtask

  // Grid offset at lock from symbol peaks gi_bias late, by the distance
  // detector's rule: within twice SYNC.TOLERANCE the grid moves by half the
  // distance truncated toward zero, and lock comes with the LOCK_COUNT-th such
  // measurement in a row that is within SYNC.TOLERANCE itself.
  function automatic int acq_offset();
    int offset = 0, run = 0, distance, corr;
    for (int i = 0; i < 1000; i++) begin
      distance = sc.gi_bias - offset;
      if ((distance < 0 ? -distance : distance) <= 2 * sc.sync_tol) begin
        corr = (distance < 0) ? -((-distance) / 2) : distance / 2;
        offset += corr;
        if ((distance < 0 ? -distance : distance) <= sc.sync_tol && run + 1 >= sc.lock_count) return offset;
        run++;
      end else begin
        offset += distance;
        run = 0;
      end
    end
    return offset;
  endfunction

  // At lock the preamble of the latest accepted decode is measured against the
  // grid, a block of its own, dropped beyond SYNC.TOLERANCE.
  task automatic model_seed();
    longint seed_err;
    grid_offset = acq_offset();
    for (int j = 0; j < MAX_FRAMES; j++) expect_err[j] += grid_offset;
    if (rate_latest < 0) return;
    seed_err = rate_latest - (pre_start[nearest_frame(rate_latest)] + grid_offset);
    if ((seed_err < 0 ? -seed_err : seed_err) <= sc.sync_tol) make_move(int'(seed_err), last_sample);
  endtask

  function automatic int jump_last();
    return (sc.jump2_frame > sc.jump_frame) ? sc.jump2_frame : sc.jump_frame;
  endfunction

  // frames by which a decode after the next frame's gap is named delays the move
  function automatic int move_lag();
    int frame_len;
    frame_len = PRE_LEN + sc.nsym * ((1 << sc.log2) + sc.guard);
    return (PRE_LEN + PRE_LAT + sc.sig_lat > frame_len - window_lead(sc.log2, sc.guard) - 64) ? 1 : 0;
  endfunction

  function automatic int jump_span();
    return ((sc.jump < 0) ? -sc.jump : sc.jump) + ((sc.jump2 < 0) ? -sc.jump2 : sc.jump2);
  endfunction

  // preamble start as the detector reports it
  function automatic longint pre_reported(input int k);
    return pre_start[k] + ((k < sc.pre_error_frames) ? sc.pre_error : 0);
  endfunction

  task automatic controller_decode(input int k, input bit is_strong, input bit is_mapped,
                                   input int lg);
    if (!is_strong || !is_mapped) return;
    decodes_accepted++;
    if (!sync_tracking) begin
      decodes_acq++;
      if (rate_anchor < 0 || lg != rate_anchor_log2) begin
        rate_anchor = pre_reported(k);
        rate_anchor_log2 = lg;
      end
      rate_latest = pre_reported(k);
    end
    if (sc.ctl_frozen && sync_tracking) return;
    if (gi_known[0] == 1'b0 || lg != ctl_log2) begin
      ctl_log2 = lg;
      gi_fft_log2 <= 4'(lg);
      gi_known <= 3'b001;
      gi_param_change <= 1'b1;
    end else if (gi_known[1] == 1'b0) begin
      gi_guard_len <= 15'(frame_guard[k]);
      gi_known <= 3'b011;
      gi_param_change <= 1'b1;
    end else if (gi_known[2] == 1'b0) begin
      gi_nsym <= 12'(frame_nsym[k]);
      gi_known <= 3'b111;
      gi_param_change <= 1'b1;
    end
  endtask

  // One sample every 6 to 8 cycles, 7 on average. The unit strobes are
  // driven from this one process, the controller's reset rules included.
  int gap_count = 0;
  bit inject_unmapped = 0;  // a strong decode with an unmapped size, outside the stream

  always @(posedge clk) begin
    fe_valid        <= 1'b0;
    pre_peak        <= 1'b0;
    pre_busy_miss   <= 1'b0;
    sig_done        <= 1'b0;
    gi_peak         <= 1'b0;
    gi_param_change <= 1'b0;
    if (models_clear) begin
      gi_known     <= 3'b000;
      gi_fft_log2  <= 4'd0;
      gi_guard_len <= 15'd0;
      gi_nsym      <= 12'd0;
      gap_count = 0;
    end
    if (inject_unmapped) begin
      sig_done      <= 1'b1;
      sig_strong    <= 1'b1;
      sig_size_ok   <= 1'b0;
      sig_size_log2 <= 4'd0;
      sig_index     <= 32'(last_sample) + 32'h4000_0000;  // matches no open frame
    end
    if (sync_stop) begin
      gi_known        <= 3'b001;
      gi_param_change <= 1'b1;
    end
    if (stream_run && !sw_rst) begin
      if (gap_count > 0) begin
        gap_count--;
      end else begin
        fe_valid <= 1'b1;
        fe_index <= 32'(stream_index);
        fe_i     <= stream_index[11:0];
        fe_q     <= stream_index[23:12];
        last_sample = stream_index;
        if (pre_at.exists(stream_index)) begin
          pre_peak       <= 1'b1;
          pre_busy_miss  <= is_busy(int'(pre_at[stream_index]));
          pre_peak_index <= 32'(pre_reported(int'(pre_at[stream_index])));
        end
        if (false_pre_at.exists(stream_index)) begin
          pre_peak       <= 1'b1;
          pre_busy_miss  <= sc.false_busy;
          pre_peak_index <= 32'(false_pre_at[stream_index]);
        end
        if (false_sig_at.exists(stream_index)) begin
          sig_done      <= 1'b1;
          sig_strong    <= 1'b0;
          sig_size_ok   <= 1'b1;
          sig_size_log2 <= 4'(sc.log2);
          sig_index     <= 32'(false_sig_at[stream_index]);
        end
        if (gi_at.exists(stream_index) && !sync_tracking && gi_known[0]) begin
          gi_peak       <= 1'b1;
          gi_peak_index <= 32'(gi_at[stream_index]);
        end
        if (sig_at.exists(stream_index)) fire_decode(int'(sig_at[stream_index]));
        stream_index++;
        gap_count = $urandom_range(0, 2) + 5;
      end
    end
  end

  task automatic fire_decode(input int k);
    bit is_strong, is_mapped;
    int lg;
    lg        = frame_log2[k];
    is_strong = !(k == sc.weak_frame);
    is_mapped = !(sc.ending == END_UNMAPPED && k == sc.end_frame);
    if (k == sc.weak_frame) lg = sc.log2 + 2;
    // only a strong decode of the current size is measured for the arrival
    if (sync_tracking && is_strong && is_mapped && lg == ctl_log2 &&
        !(sc.ending == END_MISS && k == sc.end_frame))
      model_arrival(k);
    sig_done      <= 1'b1;
    sig_strong    <= is_strong;
    sig_size_ok   <= is_mapped;
    sig_size_log2 <= is_mapped ? 4'(lg) : 4'd0;
    sig_index     <= 32'(pre_reported(k));
    controller_decode(k, is_strong, is_mapped, lg);
  endtask

  // integer search: done two windows after the first fill in OFFSET
  int offset_fills = 0;
  bit search_done_sent = 0;

  always @(posedge clk) begin
    trk_search_done <= 1'b0;
    if (sync_fill_done && sync_state == ST_OFFSET && !search_done_sent) begin
      offset_fills++;
      if (offset_fills == 2) begin
        trk_search_done <= 1'b1;
        search_done_sent = 1;
      end
    end
  end

  // HOLD MODEL
  // Frame k in tracking is released when both its verdict is known and its
  // adoption has taken place, at the sample the specification gives.
  localparam int PEAK_DUE = PRE_LEN + 640;

  int     open_frame[2];
  int     frame_bank[MAX_FRAMES];
  longint frame_adopt_at[MAX_FRAMES];
  int     frame_adoptions[MAX_FRAMES];
  bit     frame_released[MAX_FRAMES];
  int     frame_counts[MAX_FRAMES];  // CNT_FRAMES events per frame
  int     adopt_acq = 0, pre_misses = 0, holds_seen = 0, releases_checked = 0;
  int     both_open = 0;  // cycles with two frames held
  longint pre_miss_at = -1;
  logic [1:0] open_q = 2'b00;
  int     pending_frame[$];
  int     pending_bank[$];

  function automatic int decode_due(input int lg);
    return (lg == 15) ? 11000 : (lg == 14) ? 5600 : 4400;
  endfunction

  function automatic longint confirm_at(input int k);
    if (k == sc.miss_frame) return pre_start[k] + sc.track_tol + PEAK_DUE;
    if (false_early(k)) return pre_start[k] - 40 + PRE_LEN + PRE_LAT;
    return pre_start[k] + PRE_LEN + PRE_LAT;
  endfunction

  function automatic longint adopt_at(input int k);
    longint a = confirm_at(k);
    if (k == sc.bank_busy_frame && pre_start[k] + sc.bank_busy_until > a)
      a = pre_start[k] + sc.bank_busy_until;
    return a;
  endfunction

  function automatic longint release_at(input int k);
    longint v;
    if (k == sc.miss_frame || k == sc.busy_frame) v = confirm_at(k);
    else if (k == sc.nodecode_frame) v = pre_start[k] + sc.track_tol + decode_due(frame_log2[k]);
    else v = confirm_at(k) + sc.sig_lat;
    return (adopt_at(k) > v) ? adopt_at(k) : v;
  endfunction

  function automatic int nearest_frame(input longint x);
    int best = 0;
    for (int k = 1; k < sc.frames; k++)
      if ((x - pre_start[k] < 0 ? pre_start[k] - x : x - pre_start[k]) <
          (x - pre_start[best] < 0 ? pre_start[best] - x : x - pre_start[best]))
        best = k;
    return best;
  endfunction

  function automatic int frame_of(input longint x);
    int f = 0;
    for (int k = 0; k < sc.frames; k++) if (pre_start[k] <= x) f = k;
    return f;
  endfunction

  function automatic bit near(input longint a, input longint b, input int slack);
    return (a - b <= slack) && (b - a <= slack);
  endfunction

  int frame_k;

  always @(posedge clk) begin
    if (rst_n && !sw_rst && !models_clear) begin
      for (int b = 0; b < 2; b++) begin
        if (sync_open[b] && !open_q[b]) begin
          open_frame[b] = nearest_frame(last_sample);
          if (open_frame[b] == sc.bank_busy_frame) csr_bank_busy[b] <= 1'b1;
        end
        if (!sync_open[b] && open_q[b] && !sync_lock_lost) begin
          frame_k = open_frame[b];
          frame_released[frame_k] = 1;
          releases_checked++;
          check(near(last_sample, release_at(frame_k), 4 + jump_span()),
                $sformatf("%s: frame %0d released at sample %0d, expected %0d", sc.name, frame_k,
                          last_sample, release_at(frame_k)));
        end
        if (csr_bank_busy[b] && open_frame[b] >= 0 &&
            last_sample >= pre_start[open_frame[b]] + sc.bank_busy_until)
          csr_bank_busy[b] <= 1'b0;
      end
      if (sync_lock_lost) begin
        check((sync_discard & open_q) == open_q && sync_open == 2'b00, $sformatf(
              "%s: frames discarded %b, open at the end of tracking %b", sc.name, sync_discard, open_q));
      end
      open_q = sync_open;
      if (sync_open == 2'b11) both_open++;

      if (sync_adopt) begin
        check(!csr_bank_busy[sync_adopt_bank], "adoption into a bank in use");
        if (!sync_tracking) begin
          adopt_acq++;
        end else begin
          // the oldest open frame not yet adopted; with a wide tolerance the next frame may be open too
          frame_k = -1;
          for (int b = 0; b < 2; b++)
            if (sync_open[b] && open_frame[b] >= 0 && frame_adoptions[open_frame[b]] == 0 &&
                (frame_k < 0 || open_frame[b] < frame_k))
              frame_k = open_frame[b];
          if (frame_k < 0) frame_k = frame_of(last_sample + sc.track_tol);
          frame_adoptions[frame_k]++;
          frame_adopt_at[frame_k] = last_sample;
          frame_bank[frame_k] = sync_adopt_bank;
          check(near(last_sample, adopt_at(frame_k), 4 + jump_span()),
                $sformatf("%s: frame %0d adopted at sample %0d, expected %0d", sc.name, frame_k,
                          last_sample, adopt_at(frame_k)));
          if (frame_k > 0 && frame_adoptions[frame_k-1] > 0)
            check(frame_bank[frame_k] != frame_bank[frame_k-1], $sformatf(
                  "%s: frames %0d and %0d adopted into the same bank", sc.name, frame_k - 1, frame_k));
          for (int i = pending_frame.size() - 1; i >= 0; i--) begin
            if (pending_frame[i] == frame_k) begin
              check(pending_bank[i] == sync_adopt_bank, $sformatf(
                    "%s: held window of frame %0d has bank %0d, its frame adopted %0d", sc.name,
                    frame_k, pending_bank[i], sync_adopt_bank));
              pending_frame.delete(i);
              pending_bank.delete(i);
            end
          end
        end
      end

      if (sync_pre_miss) begin
        pre_misses++;
        pre_miss_at = last_sample;
      end

      // a frame start is counted when it is confirmed in TRACK
      if (sync_frame) begin
        frame_k = 0;
        for (int k = 1; k < sc.frames; k++)
          if ((last_sample - confirm_at(k) < 0 ? confirm_at(k) - last_sample : last_sample - confirm_at(k)) <
              (last_sample - confirm_at(frame_k) < 0 ? confirm_at(frame_k) - last_sample :
               last_sample - confirm_at(frame_k)))
            frame_k = k;
        frame_counts[frame_k]++;
        check(sync_state == ST_TRACK, $sformatf("%s: frame start counted in state %0d", sc.name, sync_state));
        check(near(last_sample, confirm_at(frame_k), 4 + jump_span()), $sformatf(
              "%s: frame %0d counted at sample %0d, confirmed at %0d", sc.name, frame_k, last_sample,
              confirm_at(frame_k)));
      end
    end
  end

  // OBSERVERS

  // window start ahead of the useful part
  function automatic int window_lead(input int log2, input int guard);
    int advance, lead;
    advance = guard / 4;
    if (advance > 32) advance = 32;
    lead = advance + lead_backoff;
    return (lead < guard) ? lead : guard;
  endfunction

  // A backoff written after lock places the first window whose gap was not yet named at
  // the write. The gap after window l is named at its sample s_l + N - 64.
  int lead_backoff = 0;
  longint backoff_write_at = -1;
  int backoff_windows = 0;  // windows placed with the written backoff

  // FRONT-END UPDATE SAMPLES
  // The update sample of the gap after window l is m = e + floor(L / 2), where e is the
  // first sample after the window, or after the preamble when the next window starts a
  // frame, and L the samples from e to the next window's start.
  longint name_at = -1;  // sample at the latest name
  logic [15:0] name_sample;
  longint prev_win_start = -1;  // the window before the current one, in this lock
  int prev_win_log2;
  int names_checked = 0;
  longint gap_start, gap_middle;

  // windows after a size-changing preamble keep the old size
  function automatic bit size_changed(input int frame);
    return sc.ending == END_SIZE && sc.end_frame >= 0 && frame >= sc.end_frame;
  endfunction
  bit backoff_first = 0;
  int backoff_frame_seen = -1, backoff_sym_seen = -1;  // first window with the written backoff

  function automatic void locate_window(input longint start, output int frame, output int sym,
                                        output int err);
    int best = 1 << 30, b;
    frame = -1;
    sym   = -1;
    err   = best;
    for (int k = 0; k < sc.frames; k++) begin
      b = window_lead(frame_log2[k], frame_guard[k]);
      for (int s = 0; s < frame_nsym[k]; s++) begin
        longint diff = start - (useful[k][s] - b);
        if ((diff < 0 ? -diff : diff) < (err < 0 ? -err : err)) begin
          err   = int'(diff);
          frame = k;
          sym   = s;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && !sw_rst) begin
      // state sequence
      if ((state_trace.size() == 0 && sync_state != ST_IDLE) ||
          (state_trace.size() != 0 && state_trace[$] != sync_state)) begin
        state_trace.push_back(sync_state);
      end

      if (sync_adopt) begin
        adopt_pulses++;
        bank_tag = sync_adopt_bank;
        adoptions++;
      end

      // LOCK exactly while OFFSET or TRACK, checked at every change of either
      if (sync_lock != lock_q || sync_state != state_seen_q)
        check(sync_lock == (sync_state == ST_OFFSET || sync_state == ST_TRACK), $sformatf(
              "%s: LOCK %0b with state %0d at sample %0d", sc.name, sync_lock, sync_state, last_sample));
      lock_q = sync_lock;
      state_seen_q = sync_state;

      if (gi_peak && sync_state == ST_SYNC) sync_peaks++;
      if (sync_lock && !lock_seen) begin
        lock_seen = 1;
        lock_anchor = rate_anchor;
        lock_latest = rate_latest;
        model_seed();
        if (!sc.search) out_armed = 1;
        // one peak may be taken to pull in an initial error beyond tolerance
        check(
            sync_peaks >= sc.lock_count && sync_peaks <= sc.lock_count + lock_slack(), $sformatf(
            "%s: locked after %0d symbol peaks, LOCK_COUNT %0d", sc.name, sync_peaks, sc.lock_count
            ));
      end

      if (sync_rate_valid && !rate_seen) begin
        rate_seen = 1;
        rate_got  = int'($signed(sync_rate_est));
      end

      // STATE follows the mode a cycle later
      if (update_seen && sync_state == ST_TRACK) warm_armed = 1;
      update_seen = sync_fe_update;
      if (sync_fe_update) begin
        fe_updates_gap++;
        name_at = last_sample;
        name_sample = sync_fe_sample;
        if (win_open && !size_changed(win_frame))
          check(last_sample == win_start + (longint'(1) << frame_log2[win_frame]) - 64, $sformatf(
                "%s: gap named at sample %0d, window from %0d", sc.name, last_sample, win_start));
      end

      if (sync_fill_valid) win_last = last_sample;
      if (sync_fill_valid) begin
        check(32'(last_sample) == {8'h0, sync_fill_data} + (32'(last_sample) & 32'hFF00_0000),
              "fill data is not the latest sample");
        if (sync_fill_addr == 0) begin
          win_start = last_sample;
          win_open  = 1;
          if (backoff_write_at >= 0 && name_at > backoff_write_at && lead_backoff != sc.backoff_new)
          begin
            lead_backoff = sc.backoff_new;
            backoff_first = 1;
          end
          locate_window(win_start, win_frame, win_sym, win_err);
          if (backoff_first) begin
            backoff_first = 0;
            backoff_frame_seen = win_frame;
            backoff_sym_seen = win_sym;
          end
          if (size_changed(win_frame)) prev_win_start = -1;
          if (prev_win_start >= 0) begin
            check(fe_updates_gap == 1, $sformatf("%s: %0d fe updates between two windows", sc.name,
                  fe_updates_gap));
            gap_start = prev_win_start + (longint'(1) << prev_win_log2) + ((win_sym == 0) ? PRE_LEN : 0);
            gap_middle = gap_start + ((win_start - gap_start) >>> 1);
            check(name_sample == 16'(gap_middle), $sformatf(
                  "%s: update sample %0d, the gap from %0d to %0d has its middle at %0d", sc.name,
                  name_sample, gap_start, win_start, gap_middle));
            names_checked++;
          end
          prev_win_start = win_start;
          prev_win_log2  = frame_log2[win_frame];
          fe_updates_gap = 0;
          if (out_armed && win_sym == 0 && !out_started) begin
            if (warm_frames_seen == sc.warm_frames) begin
              out_started = 1;
              out_first_frame = win_frame;
            end else begin
              warm_frames_seen++;
            end
          end
          win_warm = warm_armed && !out_started;
        end else begin
          check(win_open && (last_sample - win_start == sync_fill_addr), $sformatf(
                "fill address %0d at sample %0d, window from %0d",
                sync_fill_addr,
                last_sample,
                win_start
                ));
        end
      end

      if (sync_fill_done) begin
        check_window_done();
        win_open = 0;
      end

      if (trk_search_done) out_armed = 1;

      if (sync_lock_lost) begin
        lost_seen   = 1;
        warm_armed  = 0;
        warm_frames_seen = 0;
        lost_sample = last_sample;
        prev_win_start = -1;
        rate_anchor = -1;
        done_end.delete();
        done_slot.delete();
      end
    end
  end

  // DOWNSTREAM RELEASES
  always @(posedge clk) begin
    cancel_q <= sync_slot_cancel;
    fdi_slot_free <= '0;
    if (!rst_n || sw_rst) begin
      flight_slot.delete();
    end else if (flight_slot.size() > 4) begin
      fdi_slot_free <= DLN_SLOTS'(1) << flight_slot.pop_front();
    end
  end

  // PREAMBLES OFF THE EXPECTED START
  // At the report the windows completed behind the preamble, among the last
  // three, are taken back; the hold ends at the decode or with tracking.
  bit mh_q = 0;
  int mh_reports = 0, mh_takes = 0;

  always @(posedge clk) begin
    if (rst_n && !sw_rst && !models_clear) begin
      if (sync_miss_hold && !mh_q) begin
        longint p_start;
        int want, got, n;
        mh_reports++;
        p_start = mh_from - PRE_LEN - PRE_LAT;
        check(mh_from >= 0 && near(last_sample, mh_from, 2), $sformatf(
              "%s: miss hold from sample %0d, expected %0d", sc.name, last_sample, mh_from));
        want = 0;
        n = done_end.size();
        for (int i = n - 1; i >= 0 && i >= n - 3; i--) begin
          if (done_end[i] >= p_start) begin
            bit found;
            found = 0;
            want++;
            found = sync_slot_cancel[done_slot[i]] && !cancel_q[done_slot[i]];
            check(found, $sformatf("%s: window ending at %0d, behind the preamble at %0d, not taken back",
                                   sc.name, done_end[i], p_start));
          end
        end
        got = $countones(sync_slot_cancel & ~cancel_q);
        mh_takes += got;
        check(got == want, $sformatf("%s: %0d windows taken back, expected %0d", sc.name, got, want));
      end
      if (!sync_miss_hold && mh_q && !sync_lock_lost && !lost_seen)
        check(near(last_sample, mh_until, 2), $sformatf(
              "%s: miss hold ended at sample %0d, expected the decode at %0d", sc.name, last_sample,
              mh_until));
      if (sync_lock_lost)
        check(sync_miss_discard == mh_q, $sformatf(
              "%s: held windows discarded %0d at the end of tracking, hold %0d", sc.name,
              sync_miss_discard, mh_q));
      mh_q = sync_miss_hold;
    end
  end

  task automatic check_window_done();
    logic [47:0] d;
    int lg, np2, nsym;
    bit settled, in_mh, near_mh, behind_early;
    d = sync_fill_desc;
    windows_checked++;
    in_mh = mh_from >= 0 && last_sample >= mh_from && last_sample < mh_until;
    near_mh = mh_from >= 0 && (near(last_sample, mh_from, 2) || near(last_sample, mh_until, 2));
    behind_early = sc.early > 0 && win_last >= pre_start[sc.end_frame];
    // a window is counted in its bank when it will be read out, warm or not
    check(sync_tag == (!d[27] && (!d[25] || d[29])) && (!sync_tag || sync_tag_bank == d[15]),
          $sformatf("%s: tag %0d for a window with HOLD %0d DISCARD %0d WARM %0d", sc.name,
                    sync_tag, d[27], d[25], d[29]));
    // a window takes a slot that is not in flight
    foreach (flight_slot[i])
      check(flight_slot[i] != int'(d[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W]), $sformatf(
            "%s: slot %0d of symbol %0d still in flight", sc.name, d[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W],
            d[11:0]));
    flight_slot.push_back(int'(d[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W]));
    if (sync_tracking) begin
      done_end.push_back(win_last);
      done_slot.push_back(int'(d[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W]));
    end
    lg = frame_log2[win_frame];
    np2 = sc.np2;
    nsym = frame_nsym[win_frame];
    // window position against the true symbol start
    settled = (sc.jump == 0) || (win_frame < sc.jump_frame) ||
              (win_frame > jump_last() + (1 << sc.avg_shift) + move_lag());
    // without a front end in the loop a clock offset drifts the windows, and
    // windows after a size-changing preamble keep the old size until its decode
    if (sc.ppm != 0.0 || (sc.ending == END_SIZE && win_frame >= sc.end_frame) || behind_early) begin
    end else if (settled) begin
      if ((win_err < 0 ? -win_err : win_err) > max_err_settled)
        max_err_settled = (win_err < 0 ? -win_err : win_err);
      check((win_err < 0 ? -win_err : win_err) <= sc.gi_jitter + sc.gi_bias + 1, $sformatf(
            "%s: window of frame %0d symbol %0d off by %0d", sc.name, win_frame, win_sym, win_err));
    end else begin
      check(
          (win_err < 0 ? -win_err : win_err) <= sc.gi_jitter + sc.gi_bias + 1 + jump_span(),
          $sformatf("%s: window during the move off by %0d", sc.name, win_err));
      if (win_frame == sc.jump_frame) jump_seen = jump_seen || (win_err == -sc.jump);
    end
    // With biased symbol peaks the grid leaves acquisition off, and the
    // preamble of the accepted decode, measured at lock, sets every output window.
    if (sc.ppm == 0.0 && sc.gi_jitter == 0 && (sc.gi_bias == 0 || out_started) &&
        !(sc.ending == END_SIZE && win_frame >= sc.end_frame) && !behind_early) begin
      check(win_err == expect_err[win_frame], $sformatf(
            "%s: window of frame %0d off by %0d, the averaged moves give %0d",
            sc.name,
            win_frame,
            win_err,
            expect_err[win_frame]
            ));
    end
    // descriptor fields
    check(d[11:0] == 12'(win_sym), $sformatf("descriptor symbol %0d, expected %0d", d[11:0], win_sym
          ));
    check(d[12] == (win_sym < np2), "descriptor P2 flag");
    check(d[13] == (win_sym == 0), "descriptor FIRST flag");
    check(d[14] == (win_sym == nsym - 1), "descriptor LAST flag");
    // a window after a size-changing preamble is placed with the old size
    if (!(sc.ending == END_SIZE && win_frame >= sc.end_frame))
      check(int'(d[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]) == window_lead(lg, frame_guard[win_frame]), $sformatf(
          "%s: window of frame %0d symbol %0d placed with offset %0d, descriptor %0d", sc.name, win_frame,
          win_sym, window_lead(lg, frame_guard[win_frame]), d[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]));
    if (backoff_write_at >= 0 && lead_backoff == sc.backoff_new) backoff_windows++;
    if (d[25] || !sync_tracking) begin
      // a window carries its frame's bank, which may be adopted after it
      if (sync_tracking && frame_adoptions[win_frame] > 0) begin
        check(d[15] == frame_bank[win_frame][0], $sformatf(
              "%s: discarded window of frame %0d has bank %0d, its frame adopted %0d", sc.name,
              win_frame, d[15], frame_bank[win_frame]));
      end else if (sync_tracking && d[15] != bank_tag[0]) begin
        pending_frame.push_back(win_frame);
        pending_bank.push_back(int'(d[15]));
      end else begin
        check(d[15] == bank_tag[0], $sformatf("descriptor bank %0d, expected %0d", d[15], bank_tag));
      end
      check(!d[27], "descriptor of a window without output is held");
    end else if (sc.ending != END_NONE && win_frame >= sc.end_frame) begin
      holds_seen += d[27];
    end else begin
      longint r = release_at(win_frame);
      if (!near(last_sample, r, 2) && !near_mh) begin
        check(d[27] == (last_sample < r || in_mh), $sformatf(
              "%s: window of frame %0d symbol %0d done at %0d, HOLD %0d, release at %0d", sc.name,
              win_frame, win_sym, last_sample, d[27], r));
      end
      holds_seen += d[27];
      if (frame_adoptions[win_frame] > 0) begin
        check(d[15] == frame_bank[win_frame][0], $sformatf(
              "%s: window of frame %0d has bank %0d, its frame adopted %0d", sc.name, win_frame,
              d[15], frame_bank[win_frame]));
      end else begin
        check(d[27], $sformatf("%s: window of frame %0d not held before its adoption", sc.name,
                               win_frame));
        pending_frame.push_back(win_frame);
        pending_bank.push_back(int'(d[15]));
      end
    end
    if (!(sc.ending == END_SIZE && win_frame >= sc.end_frame))
      check(d[19:16] == 4'(lg), "descriptor FFT size");
    check(d[24:20] == 5'd0, "descriptor exponent");
    check(d[25] == !out_started, $sformatf(
          "descriptor DISCARD %0d, output started %0d", d[25], out_started));
    check(d[26] == ((win_sym > np2) && prev_frame == win_frame && prev_sym == win_sym - 1),
          "descriptor CPPAIR flag");
    // a warm window done before its frame's verdict and adoption is discarded unread
    if (!(d[25] && win_warm && (near(last_sample, release_at(win_frame), 2) || near_mh))) begin
      bit warm_due = d[25] && win_warm && (last_sample >= release_at(win_frame)) && !in_mh;
      check(d[29] == warm_due, $sformatf(
            "%s: window of frame %0d symbol %0d WARM %0d, expected %0d", sc.name, win_frame, win_sym,
            d[29], warm_due));
    end
    check(!d[28], "descriptor reserved bits");
    if (!d[25]) windows_output++;
    warm_windows += d[29];
    // after an ending preamble, no window may reach the output
    if (sc.ending != END_NONE && win_frame >= sc.end_frame && !(sc.early > 0 && last_sample < mh_from))
        begin
      check(d[25] || d[27], $sformatf(
            "%s: window of frame %0d after the ending preamble neither discarded nor held", sc.name, win_frame
            ));
    end
    prev_frame = win_frame;
    prev_sym   = win_sym;
  endtask

  // RUN ONE SCENARIO
  task automatic configure();
    cfg_acq = '0;
    cfg_acq[32*A_NP2+:32] = {
      8'h0, 4'(sc.np2), 4'(sc.np2), 4'(sc.np2), 4'(sc.np2), 4'(sc.np2), 4'(sc.np2)
    };
    cfg_acq[32*A_SYNC+:32] = {16'(sc.backoff), 8'(sc.sync_tol), 8'(sc.lock_count)};
    cfg_acq[32*A_TRACK+:32] = {8'h0, 4'(sc.warm_frames), 4'(sc.avg_shift), 16'(sc.track_tol)};
    cfg_acq[32*A_TRK+:32] = {23'h0, sc.search, 8'h0};
  endtask

  task automatic reset_models();
    lead_backoff = sc.backoff;
    backoff_write_at = -1;
    backoff_windows = 0;
    name_at = -1;
    prev_win_start = -1;
    names_checked = 0;
    backoff_first = 0;
    backoff_frame_seen = -1;
    backoff_sym_seen = -1;
    stream_index = 0;
    last_sample = 0;
    ctl_log2 = 11;
    decodes_accepted = 0;
    decodes_acq = 0;
    adopt_pulses = 0;
    adopt_acq = 0;
    pre_misses = 0;
    pre_miss_at = -1;
    holds_seen = 0;
    releases_checked = 0;
    both_open = 0;
    open_q = 2'b00;
    open_frame[0] = -1;
    open_frame[1] = -1;
    csr_bank_busy = 2'b00;
    pending_frame.delete();
    pending_bank.delete();
    for (int k = 0; k < MAX_FRAMES; k++) begin
      frame_bank[k] = -1;
      frame_adopt_at[k] = -1;
      frame_adoptions[k] = 0;
      frame_counts[k] = 0;
      frame_released[k] = 0;
    end
    offset_fills = 0;
    search_done_sent = 0;
    prev_frame = -1;
    prev_sym = -1;
    out_armed = 0;
    out_started = 0;
    warm_frames_seen = 0;
    out_first_frame = -1;
    update_seen = 0;
    warm_armed = 0;
    win_open = 0;
    windows_checked = 0;
    windows_output = 0;
    warm_windows = 0;
    fe_updates_gap = 0;
    bank_tag = 0;
    adoptions = 0;
    max_err_settled = 0;
    arrival_sum = 0;
    arrival_count = 0;
    arrival_primed = 0;
    moves_decided = 0;
    grid_offset = 0;
    lock_seen = 0;
    sync_peaks = 0;
    jump_seen = 0;
    lost_seen = 0;
    rate_seen = 0;
    rate_anchor = -1;
    rate_latest = -1;
    lock_anchor = -1;
    lock_latest = -1;
    lost_sample = -1;
    state_trace.delete();
    done_end.delete();
    done_slot.delete();
    mh_q = 0;
    mh_reports = 0;
    mh_takes = 0;
  endtask

  bit hard_reset_next = 0;  // the next scenario starts with rst_n instead of the software reset

  task automatic run_scenario(input scenario_t s);
    longint stop_at;
    longint write_at;
    sc = s;
    $display("scenario %s", sc.name);
    build_timeline();
    configure();
    // the unit is still acquiring or tracking in the last scenario's stream when either reset comes
    @(negedge clk);
    if (hard_reset_next) rst_n = 1'b0;
    else sw_rst = 1'b1;
    stream_run = 0;
    reset_models();
    models_clear = 1;
    @(negedge clk);
    models_clear = 0;
    repeat (4) @(negedge clk);
    check(sync_state == ST_IDLE && !sync_tracking, $sformatf("%s: not IDLE in reset",
          hard_reset_next ? "rst_n" : "software reset"));
    rst_n = 1'b1;
    sw_rst = 1'b0;
    hard_reset_next = 0;
    stream_run = 1;
    stop_at = pre_start[sc.frames-1] - 10;
    if (sc.backoff_frame >= 0) begin
      write_at = useful[sc.backoff_frame][1] + (1 << sc.log2) / 2;
      if (sc.backoff_at_end > 0)
        write_at = useful[sc.backoff_frame][1] - window_lead(sc.log2, sc.guard) + (1 << sc.log2) -
            sc.backoff_at_end;
      while (stream_index < write_at) @(negedge clk);
      cfg_acq[32*A_SYNC+16+:16] = 16'(sc.backoff_new);
      backoff_write_at = last_sample;
    end
    while (stream_index < stop_at) @(negedge clk);
    stream_run = 0;
    repeat (20) @(negedge clk);
    finish_scenario();
  endtask

  task automatic finish_scenario();
    // state order and lock
    check(lock_seen, $sformatf("%s: never locked", sc.name));
    check(
        state_trace.size() >= 5 && state_trace[0] == ST_SEARCH && state_trace[1] == ST_GUARD &&
          state_trace[2] == ST_FRAME && state_trace[3] == ST_SYNC,
        $sformatf("%s: acquisition states", sc.name));
    if (sc.search) begin
      check(state_trace[4] == ST_OFFSET && state_trace.size() >= 6 && state_trace[5] == ST_TRACK,
            $sformatf("%s: OFFSET then TRACK expected", sc.name));
    end else begin
      check(state_trace[4] == ST_TRACK, $sformatf("%s: TRACK expected after lock", sc.name));
    end
    check(adopt_acq == decodes_acq, $sformatf(
          "%s: %0d adoptions in acquisition for %0d accepted decodes", sc.name, adopt_acq, decodes_acq));
    for (int k = 0; k < sc.frames; k++) begin
      if (frame_released[k])
        check(frame_adoptions[k] == 1, $sformatf(
              "%s: frame %0d released after %0d adoptions", sc.name, k, frame_adoptions[k]));
    end
    // every frame released without the search was confirmed in TRACK, and no frame counts twice
    for (int k = 0; k < sc.frames; k++) begin
      check(frame_counts[k] <= 1, $sformatf("%s: frame %0d counted %0d times", sc.name, k, frame_counts[k]));
      if (frame_released[k] && !sc.search)
        check(frame_counts[k] == 1, $sformatf("%s: frame %0d released but counted %0d times", sc.name, k,
                                              frame_counts[k]));
    end
    check(pending_frame.size() == 0, $sformatf(
          "%s: %0d held windows never saw their frame adopt", sc.name, pending_frame.size()));
    if (sc.miss_frame >= 0) begin
      check(pre_misses == 1 && near(pre_miss_at, confirm_at(sc.miss_frame), 4), $sformatf(
            "%s: %0d missing preambles counted, last at %0d, expected one at %0d", sc.name,
            pre_misses, pre_miss_at, confirm_at(sc.miss_frame)));
      // released after the next frame has started, so both frames are held for a while
      if (sc.miss_frame + 1 < sc.frames && release_at(sc.miss_frame) > pre_start[sc.miss_frame+1])
        check(both_open > 0, $sformatf("%s: frame %0d released at %0d after frame %0d started at %0d, but never two frames held",
              sc.name, sc.miss_frame, release_at(sc.miss_frame), sc.miss_frame + 1, pre_start[sc.miss_frame+1]));
    end else begin
      check(pre_misses == 0, $sformatf("%s: %0d missing preambles counted", sc.name, pre_misses));
    end
    check(mh_reports == ((mh_from >= 0) ? 1 : 0), $sformatf(
          "%s: %0d preambles off the expected start reported", sc.name, mh_reports));
    if (sc.early > 0 || sc.far_false_frame >= 0)
      check(mh_takes > 0, $sformatf("%s: no window taken back", sc.name));
    check(windows_output > 0, $sformatf("%s: no window reached the output", sc.name));
    check(names_checked > 0, $sformatf("%s: %0d update samples checked", sc.name,
          names_checked));
    // a write before the name of the window being filled moves the next window, a write
    // after it the one after that
    if (sc.backoff_frame >= 0) begin
      int first;
      first = (sc.backoff_at_end > 0) ? 3 : 2;
      check(backoff_frame_seen == sc.backoff_frame + first / sc.nsym &&
            backoff_sym_seen == first % sc.nsym, $sformatf(
            "%s: first window with the written backoff is frame %0d symbol %0d", sc.name,
            backoff_frame_seen, backoff_sym_seen));
    end
    if (sc.backoff_frame >= 0)
      check(backoff_windows > 2 * sc.nsym, $sformatf("%s: %0d windows placed with the written backoff",
            sc.name, backoff_windows));
    check(rate_seen, $sformatf("%s: no rate estimate", sc.name));
    if (sc.jump != 0)
      check(jump_seen, $sformatf("%s: the arrival jump never showed in a window", sc.name));
    check(rate_got == rate_rule(), $sformatf("%s: rate %0d, the rule gives %0d from starts %0d and %0d",
          sc.name, rate_got, rate_rule(), lock_anchor, lock_latest));
    // a drift within a sample of the floor may round either way
    if (lock_anchor >= 0 && lock_latest - lock_anchor >= RATE_SPAN_MIN && sc.pre_error_frames == 0 &&
        rate_abs(sc.ppm) * 1.0e-6 * real'(lock_latest - lock_anchor) >= real'(RATE_DRIFT_MIN + 1)) begin
      // exact starts are rounded to the sample, so the two ends are off by a sample at most
      rate_expected = sc.ppm * 1.0e-6 * 4294967296.0;
      check(rate_abs(real'(rate_got) - rate_expected) <= 4294967296.0 / real'(lock_latest - lock_anchor) + 1.0,
            $sformatf("%s: rate %0d, the clock is %0.0f, span %0d samples", sc.name, rate_got,
            rate_expected, lock_latest - lock_anchor));
    end
    if (sc.rate_expect_zero)
      check(rate_got == 0, $sformatf("%s: rate %0d with no clock offset, starts %0d and %0d", sc.name, rate_got,
            lock_anchor, lock_latest));
    if (sc.ending == END_NONE) begin
      check(!lost_seen, $sformatf("%s: tracking ended without a cause", sc.name));
    end else begin
      check(lost_seen, $sformatf("%s: tracking did not end", sc.name));
      check(
          lost_sample >= pre_start[sc.end_frame] && lost_sample < pre_start[sc.end_frame] + PRE_LEN +
            PRE_LAT + sc.sig_lat + 8,
          $sformatf(
          "%s: lock lost at sample %0d, preamble at %0d",
          sc.name,
          lost_sample,
          pre_start[sc.end_frame]
          ));
      check(state_trace[$] == ST_GUARD || state_trace[$] == ST_FRAME || state_trace[$] == ST_SYNC,
            $sformatf("%s: state %0d after the end of tracking", sc.name, state_trace[$]));
    end
    $display("  %0d windows checked, %0d output from frame %0d, %0d warm, %0d held, %0d releases checked, %0d cycles with two frames held, largest settled error %0d, rate %0d, states %p",
             windows_checked, windows_output, out_first_frame, warm_windows, holds_seen, releases_checked, both_open,
             max_err_settled, rate_got, state_trace);
  endtask

  // acquisition sample-clock estimate as the specification gives it
  function automatic int rate_rule();
    longint span, frame, frames, drift, mag, word;
    if (lock_anchor < 0 || lock_latest <= lock_anchor) return 0;
    span   = lock_latest - lock_anchor;
    if (span < RATE_SPAN_MIN) return 0;
    frame  = longint'(sc.nsym) * ((longint'(1) << sc.log2) + sc.guard) + PRE_LEN;
    frames = (span + frame / 2) / frame;
    drift  = span - frames * frame;
    mag    = (drift < 0) ? -drift : drift;
    if (frames == 0 || frames > 255 || mag >= 65536 || mag < RATE_DRIFT_MIN) return 0;
    word = (mag << 32) / span;
    if (word >= (longint'(1) << 19)) return 0;
    return int'((drift < 0) ? -word : word);
  endfunction

  function automatic real rate_abs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic scenario_t base(string name);
    scenario_t s;
    s.name             = name;
    s.log2             = 11;
    s.guard            = 256;
    s.nsym             = 5;
    s.np2              = 2;
    s.backoff          = 16;
    s.lock_count       = 4;
    s.sync_tol         = 8;
    s.track_tol        = 64;
    s.avg_shift        = 1;
    s.warm_frames      = 0;
    s.search           = 1;
    s.gi_jitter        = 0;
    s.gi_bias          = 0;
    s.ppm              = 0.0;
    s.frames           = 11;
    s.jump_frame       = -1;
    s.jump             = 0;
    s.jump2_frame      = -1;
    s.jump2            = 0;
    s.weak_frame       = -1;
    s.ending           = END_NONE;
    s.end_frame        = -1;
    s.ctl_frozen       = 0;
    s.pre_error        = 0;
    s.pre_error_frames = 0;
    s.sig_lat          = SIG_LAT;
    s.miss_frame       = -1;
    s.busy_frame       = -1;
    s.nodecode_frame   = -1;
    s.bank_busy_frame  = -1;
    s.bank_busy_until  = 0;
    s.false_frame      = -1;
    s.false_busy       = 0;
    s.backoff_frame    = -1;
    s.backoff_new      = 0;
    s.backoff_at_end   = 0;
    s.false_early_from = -1;
    s.early            = 0;
    s.far_false_frame  = -1;
    s.far_false_lead   = 0;
    s.far_false_silent = 0;
    s.rate_expect_zero = 0;
    return s;
  endfunction

  // A strong unmapped decode reaches sync one cycle before a software reset,
  // or before ENABLE is cleared (the reset then held for reset_cycles), so
  // the loss of lock it would cause falls in the cycle of the reset.
  task automatic reset_loss(input string name, input int reset_cycles);
    logic [2:0] cause_before;
    bit lost = 0;
    check(sync_tracking, $sformatf("%s: not tracking before the reset", name));
    cause_before = sync_lock_cause;
    @(negedge clk);
    inject_unmapped = 1;
    @(negedge clk);
    inject_unmapped = 0;
    @(negedge clk);
    sw_rst = 1'b1;
    open_q = 2'b00;
    repeat (reset_cycles) begin
      @(negedge clk);
      lost |= sync_lock_lost;
    end
    sw_rst = 1'b0;
    repeat (4) begin
      @(negedge clk);
      lost |= sync_lock_lost;
    end
    check(!lost, $sformatf("%s: LOCK_LOST from a decode that the reset cancelled", name));
    check(sync_lock_cause == cause_before, $sformatf(
          "%s: LOCK_CAUSE %0d after the reset, %0d before it", name, sync_lock_cause, cause_before));
    check(!sync_tracking, $sformatf("%s: still tracking after the reset", name));
  endtask

  // MAIN
  initial begin
    scenario_t s;
    @(negedge clk);
    @(negedge clk);
    rst_n        = 1'b1;

    // lock, window placement, descriptors, a whole-sample move, a weak
    // decode of another size ignored, then a strong one of another size
    s            = base("size_change");
    s.jump_frame = 4;
    s.jump       = 3;
    s.weak_frame = 6;
    s.ending     = END_SIZE;
    s.end_frame  = 8;
    s.ctl_frozen = 1;
    run_scenario(s);

    // the same with a controller that adopts the new size itself
    s           = base("size_change_adopted");
    s.log2      = 13;
    s.guard     = 256;
    s.nsym      = 3;
    s.np2       = 1;
    s.frames    = 10;
    s.ending    = END_SIZE;
    s.end_frame = 7;
    run_scenario(s);

    // a preamble beyond TRACK.TOLERANCE, after a lock on one measurement
    s            = base("timing_miss");
    s.lock_count = 1;
    s.log2       = 12;
    s.guard      = 128;
    s.nsym       = 4;
    s.np2        = 1;
    s.backoff    = 0;
    s.search     = 0;
    s.frames     = 9;
    s.ending     = END_MISS;
    s.end_frame  = 7;
    hard_reset_next = 1;
    run_scenario(s);

    // false detections on a data symbol in tracking, decoded weak or finding the
    // banks busy, end nothing: tracking goes on and every frame is released on time
    s             = base("false_peak");
    s.frames      = 9;
    s.false_frame = 6;
    run_scenario(s);
    s.name        = "false_peak_busy";
    s.false_busy  = 1;
    run_scenario(s);

    // a strong decode with an unmapped size, after a late first detection
    // that starts the grid 100 samples off
    s                  = base("unmapped");
    s.log2             = 10;
    s.guard            = 128;
    s.nsym             = 8;
    s.backoff          = 200;
    s.gi_jitter        = 1;
    s.frames           = 9;
    s.ending           = END_UNMAPPED;
    s.end_frame        = 7;
    s.pre_error        = 100;
    s.pre_error_frames = 3;
    run_scenario(s);

    // a first detection beyond the capture range: the next decode restarts the
    // grid; then an early preamble, taken back at once without averaging
    s = base("bad_start");
    s.log2 = 10;
    s.guard = 64;
    s.nsym = 6;
    s.frames = 8;
    s.pre_error = 400;
    s.pre_error_frames = 3;
    s.avg_shift = 0;
    s.jump_frame = 5;
    s.jump = -2;
    run_scenario(s);

    // symbol peaks two samples late leave the grid a sample late at lock
    // with no backoff; the first output frame must already be on time
    s           = base("late_peaks");
    s.guard     = 128;
    s.np2       = 1;
    s.backoff   = 0;
    s.avg_shift = 2;
    s.search    = 0;
    s.gi_bias   = 2;
    s.frames    = 8;
    run_scenario(s);

    // an offset over a span of preamble starts below 2^18 samples gives no estimate
    s        = base("clock_short");
    s.ppm    = 30.0;
    s.frames = 9;
    run_scenario(s);

    // sample-clock offset measured from the drift of the preamble starts
    s            = base("clock_fast");
    s.ppm        = 45.0;
    s.nsym       = 40;
    s.lock_count = 60;
    s.sync_tol   = 12;
    s.frames     = 9;
    run_scenario(s);

    // the preamble starts give the offset whatever the jitter of the peaks
    s            = base("clock_jitter");
    s.ppm        = 60.0;
    s.nsym       = 20;
    s.lock_count = 100;
    s.sync_tol   = 12;
    s.gi_jitter  = 3;
    s.frames     = 12;
    run_scenario(s);

    // 16K peaks jittered by up to 5 samples leave the estimate at 0
    s            = base("jitter_16k");
    s.log2       = 14;
    s.guard      = 1024;
    s.nsym       = 8;
    s.lock_count = 8;
    s.sync_tol   = 16;
    s.gi_jitter  = 5;
    s.frames     = 6;
    run_scenario(s);

    s            = base("clock_slow");
    s.ppm        = -38.0;
    s.nsym       = 40;
    s.lock_count = 100;
    s.sync_tol   = 12;
    s.frames     = 9;
    s.search     = 0;
    run_scenario(s);

    // the long echo: the first two preambles are found 9 samples late on a
    // later part of the echo and the others on the first path, with no clock
    // offset, over a span of more than 2^18 samples
    s                  = base("clock_echo_zero");
    s.nsym             = 40;
    s.lock_count       = 150;
    s.sync_tol         = 12;
    s.gi_jitter        = 1;
    s.frames           = 10;
    s.pre_error        = 9;
    s.pre_error_frames = 2;
    s.rate_expect_zero = 1;
    run_scenario(s);

    // the decode lands after the first window of each frame; a weak decode,
    // a missing preamble, a busy one, a missing decode and a bank in use
    // each end the hold by their own rule
    s                 = base("held_1k");
    s.log2            = 10;
    s.guard           = 32;
    s.nsym            = 3;
    s.np2             = 1;
    s.search          = 0;
    s.frames          = 14;
    s.sig_lat         = 1500;
    s.weak_frame      = 6;
    s.miss_frame      = 7;
    s.busy_frame      = 8;
    s.nodecode_frame  = 10;
    s.bank_busy_frame = 11;
    s.bank_busy_until = 3900;
    run_scenario(s);

    // two symbols a frame and a missing preamble whose miss deadline, with a
    // tolerance short of overlapping windows, falls after the next frame's
    // start, so two frames are open at once
    s                = base("held_overlap");
    s.log2           = 10;
    s.guard          = 32;
    s.nsym           = 2;
    s.np2            = 1;
    s.search         = 0;
    s.frames         = 12;
    s.track_tol      = 1776;
    s.miss_frame     = 8;
    run_scenario(s);

    // a size change whose decode lands after the first window: that window
    // is held, then discarded
    s           = base("held_size_change");
    s.log2      = 10;
    s.guard     = 32;
    s.nsym      = 3;
    s.np2       = 1;
    s.search    = 0;
    s.frames    = 10;
    s.sig_lat   = 1500;
    s.ending    = END_SIZE;
    s.end_frame = 7;
    s.ctl_frozen = 1;
    run_scenario(s);

    // two whole warm frames before the output, where the decode lands after
    // the first window of each frame, with a missing and a busy preamble
    // among the warm frames
    s             = base("warm_frames_1k");
    s.log2        = 10;
    s.guard       = 32;
    s.nsym        = 3;
    s.np2         = 1;
    s.search      = 0;
    s.frames      = 14;
    s.sig_lat     = 1500;
    s.warm_frames = 2;
    s.miss_frame  = 4;
    s.busy_frame  = 5;
    run_scenario(s);

    // the same at 2K after the integer search, with a timing miss ending
    // tracking in the output
    s             = base("warm_frames_miss");
    s.log2        = 12;
    s.guard       = 128;
    s.nsym        = 4;
    s.np2         = 1;
    s.backoff     = 0;
    s.warm_frames = 3;
    s.frames      = 13;
    s.ending      = END_MISS;
    s.end_frame   = 11;
    run_scenario(s);

    // SYNC.BACKOFF written up and down in tracking: the window moves, the timing does not
    s               = base("backoff_write");
    s.log2          = 13;
    s.guard         = 256;
    s.nsym          = 3;
    s.np2           = 1;
    s.frames        = 9;
    s.backoff       = 0;
    s.backoff_frame = 5;
    s.backoff_new   = 48;
    run_scenario(s);
    s.name          = "backoff_write_down";
    s.backoff       = 96;
    s.backoff_new   = 8;
    run_scenario(s);

    // The same writes 32 samples before a window ends, after the gap behind it was named:
    // the next window keeps its position and the one after takes the new backoff.
    s.name           = "backoff_write_named";
    s.frames         = 10;
    s.backoff        = 0;
    s.backoff_new    = 48;
    s.backoff_at_end = 32;
    run_scenario(s);
    s.name           = "backoff_write_named_down";
    s.backoff        = 96;
    s.backoff_new    = 8;
    run_scenario(s);

    // 1K, GI 1/128: from frame 5 a detection 40 samples early takes the capture
    // and decodes weak while the real preamble finds the banks busy. Only strong
    // decodes are measured, so no arrival block takes it and no window moves.
    s                  = base("false_early_1k");
    s.log2             = 10;
    s.guard            = 8;
    s.nsym             = 2;
    s.np2              = 1;
    s.backoff          = 0;
    s.search           = 0;
    s.avg_shift        = 0;
    s.frames           = 12;
    s.false_early_from = 5;
    run_scenario(s);

    // warm frames whose adoption waits for a bank still in use: the warm windows
    // completed before it are unread, the later ones read out
    s                 = base("warm_bank_busy_1k");
    s.log2            = 10;
    s.guard           = 32;
    s.nsym            = 3;
    s.np2             = 1;
    s.search          = 0;
    s.frames          = 14;
    s.sig_lat         = 1500;
    s.warm_frames     = 4;
    s.bank_busy_frame = 6;
    s.bank_busy_until = 3900;
    run_scenario(s);

    // 1K, GI 1/128: a strong preamble 3,000 samples early. The two windows
    // completed behind it are taken back at its report, and tracking ends at
    // its decode with the held windows discarded.
    s           = base("early_1k");
    s.log2      = 10;
    s.guard     = 8;
    s.nsym      = 4;
    s.np2       = 1;
    s.backoff   = 0;
    s.search    = 0;
    s.frames    = 10;
    s.ending    = END_MISS;
    s.end_frame = 8;
    s.early     = 3000;
    run_scenario(s);

    // the same detection decoded weak: the windows behind it are taken back,
    // those completed until its decode held, and tracking goes on
    s                 = base("far_false_1k");
    s.log2            = 10;
    s.guard           = 8;
    s.nsym            = 4;
    s.np2             = 1;
    s.backoff         = 0;
    s.search          = 0;
    s.frames          = 10;
    s.far_false_frame = 7;
    s.far_false_lead  = 3000;
    run_scenario(s);

    // the same detection with no decode: the hold ends at its deadline
    s.name             = "far_false_silent_1k";
    s.far_false_silent = 1;
    run_scenario(s);

    // 1K, GI 1/128: symbol peaks 6 samples late leave the grid 5 samples late
    // at lock, which comes just after a frame start. The seed's move waits for
    // the next frame start while that frame's preamble is measured, so the
    // preamble measures the timing with the waiting move in, and the windows
    // move once.
    s            = base("lock_after_start_1k");
    s.log2       = 10;
    s.guard      = 8;
    s.nsym       = 5;
    s.np2        = 2;
    s.backoff    = 0;
    s.search     = 0;
    s.lock_count = 5;
    s.gi_bias    = 6;
    s.avg_shift  = 2;
    s.frames     = 10;
    run_scenario(s);

    // the same with TRACK.TOLERANCE below the waiting move, which is no timing miss
    s.name      = "lock_after_start_1k_tight";
    s.track_tol = 4;
    run_scenario(s);

    // 1K, GI 1/128, one symbol a frame and decodes 1,200 samples after the peak:
    // each move waits for the second frame start, and the next preamble is
    // detected before it is made and decoded after it
    s            = base("late_decode_1k");
    s.log2       = 10;
    s.guard      = 8;
    s.nsym       = 1;
    s.np2        = 1;
    s.backoff    = 0;
    s.search     = 0;
    s.avg_shift  = 0;
    s.sig_lat    = 1200;
    s.frames     = 16;
    s.jump_frame = 9;
    s.jump       = 3;
    run_scenario(s);

    // A second jump of 3 in the next frame, with TRACK.TOLERANCE 4. That preamble
    // lies 6 samples from the grid and 3 from the timing with the waiting move,
    // so it is inside its window and measured.
    s.name        = "late_decode_1k_jumps";
    s.track_tol   = 4;
    s.jump2_frame = 10;
    s.jump2       = 3;
    run_scenario(s);

    // a loss of lock in the cycle of a software reset, or of ENABLE cleared,
    // is cancelled with it and leaves LOCK_CAUSE as it was
    s               = base("reset_loss");
    hard_reset_next = 1;
    run_scenario(s);
    reset_loss("reset_loss", 1);
    s.name          = "reset_loss_enable";
    hard_reset_next = 1;
    run_scenario(s);
    reset_loss("reset_loss_enable", 6);

    $display("tb_sync: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_sync failed");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_sync: watchdog expired");
  end

endmodule
