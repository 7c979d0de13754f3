// dln_gi on OFDM sample streams from the NumPy frame model, with a delay-line model
module tb_gi;

  localparam integer FFT_MAX_LOG2 = 15;
  localparam integer DL_WORDS = 2 << FFT_MAX_LOG2;
  localparam integer DL_LAT = 3;
  localparam integer CASES = 17;
  localparam integer MAX_SAMPLES = 850000;
  localparam integer MAX_EVENTS = 16;
  localparam integer MAX_STARTS = 256;
  localparam integer MAX_STRAYS = 8;
  localparam integer MAX_WEAK = 32;
  localparam integer CHECK_DELAY = 150;  // samples from an event to its state check
  localparam integer PEAK_TOLERANCE = 4;  // samples, plus a sixteenth of the guard
  localparam integer WATCHDOG = 40000000;
  localparam integer TRACK_END_WAIT = 100;  // cycles for the estimate at the start of tracking

  localparam integer KIND_DECODE = 0;
  localparam integer KIND_TRACK_ON = 1;
  localparam integer KIND_TRACK_OFF = 2;
  localparam string GENERATOR = "python3 dv/py/gi_cases.py --out ";

  string case_names[CASES] = '{
      "list4_sixteenth_1k",
      "list7_19_128_1k",
      "list2_quarter_2k",
      "list7_short_frames_1k",
      "shortest_guard_8_1k",
      "shortest_guard_16_2k",
      "short_frames_32k",
      "clock_offset_32k",
      "clock_slow_50ppm_32k",
      "clock_fast_50ppm_32k",
      "long_echo_slow_50ppm_32k",
      "long_echo_fast_50ppm_32k",
      "long_echo_broad_32k",
      "preamble_span_16k",
      "preamble_strays_1k",
      "weak_after_strong_2k",
      "weak_after_strong_8k"
  };

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  logic sw_rst = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [511:0] cfg_acq = '0;
  logic fe_valid = 1'b0;
  logic [11:0] fe_i = '0;
  logic [11:0] fe_q = '0;
  logic [31:0] fe_index = '0;
  logic sig_done = 1'b0;
  logic sig_strong = 1'b0;
  logic sig_size_ok = 1'b0;
  logic [3:0] sig_size_log2 = '0;
  logic [31:0] sig_index = '0;
  logic sync_tracking = 1'b0;
  logic sync_stop = 1'b0;
  wire gi_dl_en;
  wire gi_dl_we;
  wire [15:0] gi_dl_addr;
  wire [23:0] gi_dl_wdata;
  logic [23:0] fft_dl_rdata;
  wire fft_dl_ready;
  wire gi_peak;
  wire [31:0] gi_peak_index;
  wire gi_frac_valid;
  wire [31:0] gi_frac_word;
  wire [15:0] gi_centroid;
  wire [3:0] gi_fft_log2;
  wire [2:0] gi_guard_entry;
  wire [14:0] gi_guard_len;
  wire [11:0] gi_nsym;
  wire [2:0] gi_known;
  wire gi_param_change;

  dln_gi #(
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
      .sig_done       (sig_done),
      .sig_strong     (sig_strong),
      .sig_size_ok    (sig_size_ok),
      .sig_size_log2  (sig_size_log2),
      .sig_index      (sig_index),
      .sync_tracking  (sync_tracking),
      .sync_stop      (sync_stop),
      .gi_dl_en       (gi_dl_en),
      .gi_dl_we       (gi_dl_we),
      .gi_dl_addr     (gi_dl_addr),
      .gi_dl_wdata    (gi_dl_wdata),
      .fft_dl_rdata   (fft_dl_rdata),
      .fft_dl_ready   (fft_dl_ready),
      .gi_peak        (gi_peak),
      .gi_peak_index  (gi_peak_index),
      .gi_frac_valid  (gi_frac_valid),
      .gi_frac_word   (gi_frac_word),
      .gi_centroid    (gi_centroid),
      .gi_fft_log2    (gi_fft_log2),
      .gi_guard_entry (gi_guard_entry),
      .gi_guard_len   (gi_guard_len),
      .gi_nsym        (gi_nsym),
      .gi_known       (gi_known),
      .gi_param_change(gi_param_change)
  );

  // DELAY-LINE MODEL
  // Read data is valid exactly DL_LAT cycles after the enable and is noise otherwise.
  // After tracking ends the buffers drain for a while, and accesses then
  // return zero and write nothing, as the transform engine does.
  logic [23:0] dl_mem[0:DL_WORDS-1];
  logic [23:0] dl_pipe[1:DL_LAT];
  logic [DL_LAT:1] dl_valid_pipe = '0;
  integer errors = 0;
  integer drain_left = 0;

  always @(posedge clk) begin
    if (sync_stop) begin
      drain_left <= $urandom_range(2000, 40000);
    end else if (drain_left > 0) begin
      drain_left <= drain_left - 1;
    end
    if (drain_left > 0) begin
      dl_pipe[1] <= 24'd0;
      dl_valid_pipe[1] <= 1'b1;
    end else begin
      if (gi_dl_en && gi_dl_we) begin
        dl_mem[gi_dl_addr] <= gi_dl_wdata;
      end
      dl_pipe[1] <= (gi_dl_en && !gi_dl_we) ? dl_mem[gi_dl_addr] : 24'($urandom);
      dl_valid_pipe[1] <= gi_dl_en && !gi_dl_we;
    end
    for (int k = 2; k <= DL_LAT; k++) begin
      dl_pipe[k] <= dl_pipe[k-1];
      dl_valid_pipe[k] <= dl_valid_pipe[k-1];
    end
    if (gi_dl_en && sync_tracking) begin
      $error("delay line accessed while tracking");
      errors++;
    end
    if (!rst_n && (gi_dl_en || gi_peak || gi_frac_valid || gi_param_change)) begin
      $error("outputs active in reset");
      errors++;
    end
  end

  assign fft_dl_rdata = dl_valid_pipe[DL_LAT] ? dl_pipe[DL_LAT] : 24'h5A5A5A;

  // the buffers are handed over one cycle after tracking starts and come back when drained
  logic tracking_q = 1'b0;
  always @(posedge clk) tracking_q <= sync_tracking;
  assign fft_dl_ready = !tracking_q && (drain_left == 0);

  // WATCHDOG
  integer cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no progress after %0d cycles", WATCHDOG);
    end
  end

  // CASE DATA
  logic [31:0] config_words[0:17];
  logic [23:0] samples[0:MAX_SAMPLES-1];
  logic [31:0] event_words[0:8*MAX_EVENTS-1];
  logic [31:0] starts[0:MAX_STARTS-1];
  logic [31:0] strays[0:MAX_STRAYS-1];  // useful starts of the regions placed inside preambles
  logic [31:0] weak_starts[0:MAX_WEAK-1];  // useful starts of symbols weaker than the one before
  bit weak_found[MAX_WEAK];
  integer start_count;
  integer stray_count = 0;
  integer weak_count = 0;
  integer eps_word;
  integer estimate_word;  // clock estimate of sync, -ppm * 2^32 / 10^6
  integer centroid_expected;
  integer case_log2;
  logic [10:0] fractions[0:7];

  // PEAK AND FRACTIONAL CHECKS
  integer peaks_checked = 0;
  integer stray_peaks = 0;
  integer peaks_missed = 0;
  integer peaks_while_tracking = 0;
  integer frac_count = 0;
  integer frac_tolerance;
  integer peak_tolerance = PEAK_TOLERANCE;
  integer peak_error_max = 0;
  // signed distance of each peak from its symbol start, for the cases that bound their spread
  integer peak_low = 0;
  integer peak_high = 0;
  bit peak_any = 0;
  integer tracking_quiet = 0;
  integer peaks_seen = 0;
  integer tone_peaks = 0;
  integer tone_start = 1 << 30;

  function automatic bit on_stray(input logic [31:0] index);
    for (int k = 0; k < stray_count; k++) begin
      integer distance;
      distance = $signed(index - strays[k]);
      if ((distance < 0 ? -distance : distance) <= peak_tolerance) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (sync_tracking) begin
      tracking_quiet <= tracking_quiet + 1;
    end else begin
      tracking_quiet <= 0;
    end
    if (gi_peak) begin
      peaks_seen++;
      if (gi_peak_index + 32'd1023 >= 32'(tone_start)) tone_peaks++;
      for (int k = 0; k < weak_count; k++) begin
        integer distance;
        distance = $signed(gi_peak_index - weak_starts[k]);
        if ((distance < 0 ? -distance : distance) <= peak_tolerance) weak_found[k] = 1'b1;
      end
    end
    if (gi_peak && tracking_quiet > 40) begin
      peaks_while_tracking++;
    end
    if (gi_peak && gi_known[1] && !sync_tracking && on_stray(gi_peak_index)) begin
      stray_peaks++;
      $display("peak at %h on a region inside a preamble", gi_peak_index);
    end else if (gi_peak && gi_known[1] && !sync_tracking) begin
      integer best;
      best = 1 << 30;
      for (int s = 0; s < start_count; s++) begin
        integer distance;
        distance = $signed(gi_peak_index - starts[s]);
        if ((distance < 0 ? -distance : distance) < (best < 0 ? -best : best)) best = distance;
      end
      if (config_words[15] != 0) $display("symbol peak %0d samples from its start", best);
      if (!peak_any || best < peak_low) peak_low = best;
      if (!peak_any || best > peak_high) peak_high = best;
      peak_any = 1;
      if (best < 0) best = -best;
      peaks_checked++;
      if (best > peak_error_max) peak_error_max = best;
      if (best > peak_tolerance) begin
        peaks_missed++;
        $display("peak at %h is %0d samples from a symbol start", gi_peak_index, best);
      end
    end
    if (gi_frac_valid) begin
      integer error_word;
      integer centroid_error;
      integer centroid_limit;
      longint clock_term;
      integer corrected_error;
      frac_count++;
      error_word = $signed(gi_frac_word) - eps_word;
      if (error_word < 0) error_word = -error_word;
      // the clock term as the tracking unit adds it, from this centroid
      clock_term = (longint'(estimate_word) * longint'($signed(gi_centroid))) >>> 16;
      corrected_error = $signed(gi_frac_word) + int'(clock_term) - eps_word;
      if (corrected_error < 0) corrected_error = -corrected_error;
      centroid_error = $signed(gi_centroid) - centroid_expected;
      if (centroid_error < 0) centroid_error = -centroid_error;
      $display("fractional offset word %0d, expected %0d, error %0.5f carrier, %0.5f with the clock term",
               $signed(gi_frac_word), eps_word, real'(error_word) / real'(64'd1 << (32 - case_log2)),
               real'(corrected_error) / real'(64'd1 << (32 - case_log2)));
      $display("centroid %0d, expected %0d", $signed(gi_centroid), centroid_expected);
      if (estimate_word == 0 && error_word > frac_tolerance) begin
        $error("fractional offset %0d off by %0d words", $signed(gi_frac_word), error_word);
        errors++;
      end
      if (estimate_word != 0 && corrected_error > frac_tolerance / 2) begin
        $error("fractional offset %0d with the clock term %0d off by %0d words", $signed(gi_frac_word),
               clock_term, corrected_error);
        errors++;
      end
      // below 16K the unfiltered band leaves the centroid too noisy to compare
      centroid_limit = (centroid_expected < 0 ? -centroid_expected : centroid_expected) / 16;
      if (centroid_limit < 16) centroid_limit = 16;
      if (case_log2 >= 15 && centroid_error > centroid_limit) begin
        $error("centroid %0d, expected %0d", $signed(gi_centroid), centroid_expected);
        errors++;
      end
      if (!gi_known[1]) begin
        $error("fractional offset before the guard is known");
        errors++;
      end
    end
  end

  // STATE CHECK
  task automatic check_state(input string name, input integer event_number,
                             input logic [31:0] known, input logic [31:0] size,
                             input logic [31:0] entry, input logic [31:0] nsym);
    integer guard;
    guard = (32'(fractions[entry[2:0]]) << size[3:0]) >> 12;
    if (gi_known !== known[2:0] || gi_fft_log2 !== size[3:0] || gi_guard_entry !== entry[2:0] ||
        gi_nsym !== nsym[11:0] || gi_guard_len !== 15'(guard)) begin
      $error(
          "%s event %0d: known %b size %0d entry %0d nsym %0d len %0d, expected %b %0d %0d %0d %0d",
          name, event_number, gi_known, gi_fft_log2, gi_guard_entry, gi_nsym, gi_guard_len,
          known[2:0], size, entry, nsym, guard);
      errors++;
    end else begin
      $display("%s event %0d: known %b size %0d entry %0d guard %0d nsym %0d", name, event_number,
               gi_known, gi_fft_log2, gi_guard_entry, gi_guard_len, gi_nsym);
    end
  endtask

  // CASES
  // written at start-up from the committed generator
  string case_dir = "build/cases/gi/";

  task automatic make_cases();
    int status;
    void'($value$plusargs("GI_CASES=%s", case_dir));
    status = $system({GENERATOR, case_dir});
    if (status != 0) $fatal(1, "case generator failed with status %0d", status);
  endtask

  // ONE CASE
  task automatic run_case(input string name);
    integer sample_count;
    integer event_count;
    integer next_event;
    integer pending_check;
    integer check_at;
    integer guard_adoptions;
    integer frac_expected;
    integer frac_before;
    logic [31:0] index_base;
    logic [2:0] known_before;

    $readmemh({case_dir, name, "/config.hex"}, config_words);
    sample_count = config_words[5];
    event_count = config_words[6];
    start_count = config_words[7];
    stray_count = config_words[16];
    weak_count = config_words[17];
    stray_peaks = 0;
    index_base = config_words[8];
    eps_word = $signed(config_words[9]);
    case_log2 = config_words[10];
    estimate_word = $signed(config_words[12]);
    centroid_expected = $signed(config_words[13]);
    frac_tolerance = 32'd1 << (32 - case_log2 - 5);  // 1/32 carrier
    // a peak may sit anywhere within the spread of the echoes
    peak_tolerance = PEAK_TOLERANCE + (config_words[11] >> 4) + config_words[14];
    peak_error_max = 0;
    peak_any = 0;
    $readmemh({case_dir, name, "/samples.hex"}, samples, 0, sample_count - 1);
    $readmemh({case_dir, name, "/events.hex"}, event_words, 0, 8 * event_count - 1);
    $readmemh({case_dir, name, "/starts.hex"}, starts, 0, start_count - 1);
    if (stray_count > 0) $readmemh({case_dir, name, "/strays.hex"}, strays, 0, stray_count - 1);
    if (weak_count > MAX_WEAK) $fatal(1, "%s: %0d weak symbols, at most %0d", name, weak_count, MAX_WEAK);
    if (weak_count > 0) $readmemh({case_dir, name, "/weak.hex"}, weak_starts, 0, weak_count - 1);
    for (int k = 0; k < MAX_WEAK; k++) weak_found[k] = 1'b0;
    cfg_acq[31:0] = config_words[0];
    for (int w = 0; w < 4; w++) begin
      cfg_acq[32*(1+w)+:32] = config_words[1+w];
      fractions[2*w] = config_words[1+w][10:0];
      fractions[2*w+1] = config_words[1+w][26:16];
    end

    // software reset loads the initial parameters
    @(posedge clk);
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;
    repeat (3) @(posedge clk);
    check_state(name, -1, 0, 32'(config_words[0][3:0]), 32'(config_words[0][6:4]), 4095);

    next_event = 0;
    pending_check = -1;
    check_at = 0;
    guard_adoptions = 0;
    frac_expected = 0;
    frac_before = frac_count;
    known_before = gi_known;
    for (int s = 0; s < sample_count; s++) begin
      if (next_event < event_count && event_words[8*next_event] == s) begin
        integer kind;
        kind = event_words[8*next_event+1];
        if (kind == KIND_DECODE) begin
          sig_done      <= 1'b1;
          sig_index     <= event_words[8*next_event+2];
          sig_size_log2 <= event_words[8*next_event+3][3:0];
          sig_strong    <= event_words[8*next_event+3][4];
          sig_size_ok   <= event_words[8*next_event+3][5];
        end else if (kind == KIND_TRACK_ON) begin
          sync_tracking <= 1'b1;
          if (gi_known[1]) frac_expected++;
        end else begin
          sync_tracking <= 1'b0;
          sync_stop     <= 1'b1;
        end
        @(posedge clk);
        sig_done  <= 1'b0;
        sync_stop <= 1'b0;
        pending_check = next_event;
        check_at = s + CHECK_DELAY;
        next_event++;
      end
      if (pending_check >= 0 && s == check_at) begin
        check_state(name, pending_check, event_words[8*pending_check+4],
                    event_words[8*pending_check+5], event_words[8*pending_check+6],
                    event_words[8*pending_check+7]);
        if (!known_before[1] && gi_known[1]) guard_adoptions++;
        known_before  = gi_known;
        pending_check = -1;
      end
      fe_valid <= 1'b1;
      fe_i     <= samples[s][11:0];
      fe_q     <= samples[s][23:12];
      fe_index <= index_base + 32'(s);
      @(posedge clk);
      fe_valid <= 1'b0;
      repeat ($urandom_range(5, 7)) @(posedge clk);
    end
    if (next_event != event_count) begin
      $error("%s: %0d events not reached", name, event_count - next_event);
      errors++;
    end
    // tracking starts at the end of a case whose events leave the guard adopted
    if (!sync_tracking && gi_known[1]) begin
      sync_tracking <= 1'b1;
      frac_expected++;
      repeat (TRACK_END_WAIT) @(posedge clk);
      sync_tracking <= 1'b0;
      @(posedge clk);
    end
    // a region that is not reported tests nothing
    if (stray_peaks != stray_count) begin
      $error("%s: %0d of %0d regions inside preambles reported as symbol peaks", name, stray_peaks,
             stray_count);
      errors++;
    end
    // every plateau of a symbol weaker than the one before gives its peak
    for (int k = 0; k < weak_count; k++) begin
      if (!weak_found[k]) begin
        $error("%s: no symbol peak within %0d samples of the weaker symbol at %h", name, peak_tolerance,
               weak_starts[k]);
        errors++;
      end
    end
    if (frac_count - frac_before != frac_expected) begin
      $error("%s: %0d fractional estimates for %0d tracking starts with a guard", name,
             frac_count - frac_before, frac_expected);
      errors++;
    end
    $display("%s: %0d samples, %0d guard adoptions, largest peak error %0d samples (tolerance %0d), peaks from %0d to %0d samples off",
             name, sample_count, guard_adoptions, peak_error_max, peak_tolerance, peak_low, peak_high);
    if (config_words[15] != 0 && peak_high - peak_low > 2 * int'(config_words[15])) begin
      $error("%s: symbol peaks spread over %0d samples, from %0d to %0d, where %0d are allowed", name,
             peak_high - peak_low, peak_low, peak_high, 2 * config_words[15]);
      errors++;
    end
  endtask

  // RESETS IN MID-STREAM
  // Each reset lands between the write and the reads of a sample, and a sample
  // arrives in the first cycle after it; its write must follow at once.
  task automatic first_sample_after_reset(input string what, input logic [31:0] index);
    fe_valid <= 1'b1;
    fe_index <= index;
    @(posedge clk);
    fe_valid <= 1'b0;
    #1;
    if (!(gi_dl_en && gi_dl_we)) begin
      $error("%s: no delay-line write for the first sample after the reset", what);
      errors++;
    end
    repeat (6) @(posedge clk);
  endtask

  task automatic reset_checks();
    logic [31:0] index_base;
    index_base = 32'h1234_0000;
    cfg_acq[31:0] = 32'h0000_021A;  // 1K, entry 1, two entries
    for (int s = 0; s < 4000; s++) begin
      fe_valid <= 1'b1;
      fe_i     <= samples[s][11:0];
      fe_q     <= samples[s][23:12];
      fe_index <= index_base + 32'(s);
      @(posedge clk);
      fe_valid <= 1'b0;
      if (s == 1500) begin
        @(posedge clk);
        sig_done <= 1'b1;
        sig_strong <= 1'b1;
        sig_size_ok <= 1'b1;
        sig_size_log2 <= 4'd12;
        sig_index <= index_base;
        @(posedge clk);
        sig_done <= 1'b0;
        sw_rst   <= 1'b1;
        @(posedge clk);
        sw_rst <= 1'b0;
        first_sample_after_reset("software reset", index_base + 32'(s));
        check_state("software reset", 0, 0, 10, 1, 4095);
      end
      if (s == 3000) begin
        @(posedge clk);
        sig_done  <= 1'b1;
        sig_index <= index_base;
        @(posedge clk);
        sig_done <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        first_sample_after_reset("reset", index_base + 32'(s));
        check_state("reset", 0, 0, 11, 0, 4095);
      end
      repeat ($urandom_range(5, 7)) @(posedge clk);
    end
  endtask

  // NO SYMBOL STRUCTURE
  // Random full-scale corners, then tones of the same level: the correlation
  // steps up and stays above threshold for longer than a symbol, which must
  // give no peak once both correlated samples are tone (N + W samples after
  // the switch). Noise alone gives a false peak now and then, which is only
  // counted. The tones drive the correlator scaling into saturation, with the
  // correlation first on the positive and then on the negative real axis.
  function automatic logic [11:0] clip(input real value);
    if (value > 2047.0) return 12'h7FF;
    if (value < -2048.0) return 12'h800;
    return 12'($rtoi(value));
  endfunction

  task automatic tone_checks();
    localparam real TWO_PI = 6.283185307179586;
    integer noise_peaks;
    real phase;
    @(posedge clk);
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;
    tone_peaks = 0;
    noise_peaks = peaks_seen;
    tone_start = 9000 + 1024 + 128;
    phase = TWO_PI / 8.0;
    for (int s = 0; s < 16000; s++) begin
      if (s < 9000) begin
        fe_i <= ($urandom_range(0, 1) == 1) ? 12'h7FF : 12'h801;
        fe_q <= ($urandom_range(0, 1) == 1) ? 12'h7FF : 12'h801;
      end else if (s < 12500) begin
        fe_i <= (s % 4 == 0 || s % 4 == 3) ? 12'h7FF : 12'h801;
        fe_q <= (s % 4 < 2) ? 12'h7FF : 12'h801;
      end else begin
        fe_i <= clip(2895.0 * $cos(phase));
        fe_q <= clip(2895.0 * $sin(phase));
        phase = phase + TWO_PI * (0.25 + 1.0 / 2048.0);
      end
      fe_valid <= 1'b1;
      fe_index <= 32'(s);
      @(posedge clk);
      fe_valid <= 1'b0;
      repeat (6) @(posedge clk);
    end
    noise_peaks = peaks_seen - noise_peaks - tone_peaks;
    $display("noise and tones: %0d peaks on noise, %0d on tones", noise_peaks, tone_peaks);
    if (tone_peaks != 0) begin
      $error("%0d symbol peaks on tones", tone_peaks);
      errors++;
    end
  endtask

  // SEQUENCE
  initial begin
    make_cases();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = 0; c < CASES; c++) begin
      run_case(case_names[c]);
    end
    reset_checks();
    tone_checks();
    $display("peaks checked %0d, outside tolerance %0d, during tracking %0d", peaks_checked,
             peaks_missed, peaks_while_tracking);
    if (peaks_checked < 50) begin
      $error("only %0d symbol peaks checked", peaks_checked);
      errors++;
    end
    if (peaks_missed != 0 || peaks_while_tracking != 0) begin
      $error("symbol peaks misplaced");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
