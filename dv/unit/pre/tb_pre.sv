// Preamble unit: detection, coarse offset, capture, busy miss, plateau, silence, splits and reset
module tb_pre;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_32 = 4294967296.0;
  localparam integer LC = 542;
  localparam integer LB = 482;
  localparam integer TOL_INDEX = 8;  // samples, flat channel
  localparam real TOL_FRAC = 0.03;  // 1K carriers
  localparam integer TOL_CAPTURE = 4;  // LSB per component
  localparam integer WATCHDOG = 40_000_000;
  localparam integer BUSY_PREAMBLE = 3;  // banks held over the next preamble
  localparam integer RESET_PREAMBLE = 6;  // software reset in mid-capture
  localparam real RATE_MIN = 0.99;
  localparam int SPLITS[14] = '{64, 97, 155, 159, 208, 209, 277, 306, 433, 524, 652, 659, 913, 960};
  localparam int SILENCE_SPLITS[3] = '{64, 542, 960};
  localparam int FRAME_SPLITS[2] = '{97, 913};
  localparam int BLANK_SPLITS[5] = '{542, 112, 97, 913, 64};
  // frames of six 1K symbols at GI 1/128 from 4,500 samples of data at 30 dB, and preambles
  // between stretches of noise alone at 10 dB
  localparam string DITHER_CASES[3] = '{
      "pre_dither_first",
      "pre_dither_track",
      "pre_dither_silence"
  };
  localparam int DITHER_SPLITS[3] = '{112, 112, 64};
  localparam string DITHER_OPTIONS[3] = '{
      "--count 2 --seed 37 --snr 30 --lead 4500 --gap-min 6192 --gap-max 6193 --guard 8",
      "--count 24 --seed 53 --snr 30 --lead 4500 --gap-min 6192 --gap-max 6193 --guard 8",
      "--count 6 --seed 2064 --snr 10 --silent-gaps --gap-min 12000 --gap-max 13000"
  };
  // Preambles 3,448 samples apart, with 1K symbols at GI 1/32 between them, at 10 and 20 dB. The
  // mean left by the preamble before keeps each ramp a few percent under a threshold that
  // forgets at the full rate.
  localparam string RAMP_CASES[4] = '{
      "pre_ramp_97",
      "pre_ramp_960",
      "pre_ramp_64_10db",
      "pre_ramp_960_10db"
  };
  localparam int RAMP_SPLITS[4] = '{97, 960, 64, 960};
  localparam string RAMP_OPTIONS[4] = '{
      "--count 16 --seed 35 --snr 20 --lead 4224 --gap-min 1400 --gap-max 1401 --guard 32",
      "--count 16 --seed 32 --snr 20 --lead 4224 --gap-min 1400 --gap-max 1401 --guard 32",
      "--count 16 --seed 33 --snr 10 --lead 4224 --gap-min 1400 --gap-max 1401 --guard 32",
      "--count 16 --seed 36 --snr 10 --lead 4224 --gap-min 1400 --gap-max 1401 --guard 32"
  };
  localparam int START_EARLY = 3;  // samples, flat channel at 10 to 30 dB
  localparam int START_LATE = 2;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg          rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  reg          sw_rst = 1'b0;
  reg  [511:0] cfg_acq;
  reg          fe_valid = 1'b0;
  reg  [ 11:0] fe_i = 12'd0;
  reg  [ 11:0] fe_q = 12'd0;
  reg  [ 31:0] fe_index = 32'd0;
  reg  [  3:0] fft_cap_en = 4'd0;
  reg  [  3:0] fft_cap_we = 4'd0;
  reg  [ 31:0] fft_cap_addr = 32'd0;
  reg  [ 95:0] fft_cap_wdata = 96'd0;
  reg  [  3:0] sig_cap_en = 4'd0;
  reg  [ 31:0] sig_cap_addr = 32'd0;
  wire [ 95:0] cap_rdata;
  reg          fft_pre_active = 1'b0;
  reg          sig_cap_release = 1'b0;
  wire         pre_peak;
  wire [ 31:0] pre_peak_index;
  wire         pre_busy_miss;
  wire         pre_cap_ready;
  wire [ 31:0] pre_cap_index;
  wire [ 31:0] pre_cap_frac;

  dln_pre u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .fe_valid       (fe_valid),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .fe_index       (fe_index),
      .fft_cap_en     (fft_cap_en),
      .fft_cap_we     (fft_cap_we),
      .fft_cap_addr   (fft_cap_addr),
      .fft_cap_wdata  (fft_cap_wdata),
      .sig_cap_en     (sig_cap_en),
      .sig_cap_addr   (sig_cap_addr),
      .cap_rdata      (cap_rdata),
      .fft_pre_active (fft_pre_active),
      .sig_cap_release(sig_cap_release),
      .pre_peak       (pre_peak),
      .pre_peak_index (pre_peak_index),
      .pre_busy_miss  (pre_busy_miss),
      .pre_cap_ready  (pre_cap_ready),
      .pre_cap_index  (pre_cap_index),
      .pre_cap_frac   (pre_cap_frac)
  );

  // VECTORS
  logic [23:0] samples    [$];
  int          ev_start   [$];
  int          ev_frac    [$];
  int          ev_delay   [$];
  int          ev_hits    [$];
  int          ev_error   [$];
  int          errors = 0;
  int          cycle = 0;

  task automatic load(input string path);
    int fd, code;
    logic [23:0] word;
    int start, frac, integer_offset, delay;
    samples.delete();
    ev_start.delete();
    ev_frac.delete();
    ev_delay.delete();
    ev_hits.delete();
    ev_error.delete();
    fd = $fopen({path, ".samples"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s.samples", path);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h\n", word);
      if (code == 1) samples.push_back(word);
    end
    $fclose(fd);
    fd = $fopen({path, ".events"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s.events", path);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %d\n", start, frac, integer_offset, delay);
      if (code == 4) begin
        ev_start.push_back(start);
        ev_frac.push_back(frac);
        ev_delay.push_back(delay);
        ev_hits.push_back(0);
        ev_error.push_back(0);
      end
    end
    $fclose(fd);
    $display("%s: %0d samples, %0d preambles", path, samples.size(), ev_start.size());
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // SAMPLE DRIVER
  // fe_index counts from the last reset, as the front end's does.
  int position;  // next sample of the vector file
  int index_base;  // vector position of fe_index 0
  bit driving;

  initial begin
    driving = 1'b0;
    forever begin
      @(posedge clk);
      if (driving && position < samples.size()) begin
        fe_valid <= 1'b1;
        fe_i     <= samples[position][11:0];
        fe_q     <= samples[position][23:12];
        fe_index <= position - index_base;
        position++;
        @(posedge clk);
        fe_valid <= 1'b0;
        repeat ($urandom_range(7, 5)) @(posedge clk);
      end
    end
  end

  task automatic soft_reset();
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;
    index_base = position;
  endtask

  // A reset in mid-traffic, with the next sample in the first cycle after the reset ends
  task automatic reset_then_sample(input bit hard);
    driving = 1'b0;
    repeat (10) @(posedge clk);
    if (hard) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      sw_rst <= 1'b1;
      @(posedge clk);
      sw_rst <= 1'b0;
    end
    index_base = position;
    fe_valid <= 1'b1;
    fe_i     <= samples[position][11:0];
    fe_q     <= samples[position][23:12];
    fe_index <= 32'd0;
    position++;
    @(posedge clk);
    fe_valid <= 1'b0;
    repeat (6) @(posedge clk);
    driving = 1'b1;
  endtask

  // PEAK CHECKS
  // Each report must match exactly one preamble of the file; its coarse offset is the
  // fractional part of the total offset, compared on the circle.
  int misses = 0;
  int match_event;

  function automatic real frac_error(input int got, input int want);
    real diff;
    diff = real'(got - want) / 4194304.0;
    diff = diff - $floor(diff + 0.5);
    return (diff < 0.0) ? -diff : diff;
  endfunction

  always @(negedge clk) begin
    if (pre_peak) begin
      int found, start_abs, lo, hi;
      real ferr;
      found = -1;
      start_abs = int'(pre_peak_index) + index_base;
      for (int e = 0; e < ev_start.size(); e++) begin
        lo = ev_start[e] - TOL_INDEX;
        hi = ev_start[e] + ev_delay[e] + TOL_INDEX;
        if (start_abs >= lo && start_abs <= hi) found = e;
      end
      if (found < 0) begin
        $error("peak at %0d matches no preamble", start_abs);
        errors++;
      end else begin
        ev_hits[found]++;
        ev_error[found] = start_abs - ev_start[found];
        // a refused preamble has no capture, so its estimate is taken inside the unit
        ferr = frac_error(int'(pre_busy_miss ? u_dut.pre_det_frac : pre_cap_frac), ev_frac[found]);
        if (!pre_busy_miss && pre_cap_index != pre_peak_index) begin
          $error("capture index %0d differs from peak index %0d", pre_cap_index, pre_peak_index);
          errors++;
        end
        if (ev_hits[found] > 1) begin
          $error("preamble %0d reported %0d times", found, ev_hits[found]);
          errors++;
        end
        if (ferr > TOL_FRAC) begin
          $error("preamble %0d: coarse offset error %0.4f carriers", found, ferr);
          errors++;
        end
        $display("preamble %0d: index error %0d, offset error %0.4f carriers%s", found,
                 start_abs - ev_start[found], ferr, pre_busy_miss ? ", banks busy" : "");
      end
      if (pre_busy_miss) misses++;
      match_event = found;
    end
  end

  // CAPTURE CHECK
  // Expected part A comes from the input file, derotated in real arithmetic by the reported
  // estimate, and is read back through the sig port in the bank layout.
  function automatic int digit_bank(input int m);
    return (m % 4 + (m / 4) % 4 + (m / 16) % 4 + (m / 64) % 4 + (m / 256) % 4) % 4;
  endfunction

  int captures = 0;
  int lc_now = LC;

  task automatic set_split(input int lc);
    lc_now = lc;
    cfg_acq[32*5+:32] = {5'd0, 11'(1024 - lc), 5'd0, 11'(lc)};
  endtask

  task automatic check_capture();
    int a_start, worst, bank;
    real angle, x_re, x_im, e_re, e_im;
    logic [23:0] word;
    a_start = int'(pre_cap_index) + index_base + lc_now;
    worst   = 0;
    for (int m = 0; m < 1024; m++) begin
      bank = digit_bank(m);
      sig_cap_en   <= 4'b0001 << bank;
      sig_cap_addr <= 32'(m / 4) << (8 * bank);
      @(posedge clk);
      sig_cap_en <= 4'd0;
      @(posedge clk);
      word  = cap_rdata[24*bank+:24];
      x_re  = real'($signed(samples[a_start+m][11:0]));
      x_im  = real'($signed(samples[a_start+m][23:12]));
      angle = -TWO_PI * real'((longint'($signed(pre_cap_frac)) * m) & 64'hFFFF_FFFF) / TWO_32;
      e_re  = x_re * $cos(angle) - x_im * $sin(angle);
      e_im  = x_re * $sin(angle) + x_im * $cos(angle);
      worst = max_int(worst, $rtoi($floor(abs_real(real'($signed(word[11:0])) - e_re) + 0.5)));
      worst = max_int(worst, $rtoi($floor(abs_real(real'($signed(word[23:12])) - e_im) + 0.5)));
    end
    captures++;
    if (worst > TOL_CAPTURE) begin
      $error("capture at %0d: worst component error %0d LSB", a_start, worst);
      errors++;
    end else begin
      $display("capture at %0d: worst component error %0d LSB", a_start, worst);
    end
  endtask

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic real abs_real(input real a);
    return (a < 0.0) ? -a : a;
  endfunction

  // fft owns the bank ports while fft_pre_active is high; what it writes, sig then reads
  task automatic fft_exchange();
    logic [23:0] word;
    fft_pre_active <= 1'b1;
    @(posedge clk);
    for (int a = 0; a < 8; a++) begin
      fft_cap_en <= 4'hF;
      fft_cap_we <= 4'hF;
      fft_cap_addr <= {4{8'(a * 29)}};
      fft_cap_wdata <= {
        24'hA00000 | 24'(a), 24'hB00000 | 24'(a), 24'hC00000 | 24'(a), 24'hD00000 | 24'(a)
      };
      @(posedge clk);
    end
    fft_cap_en <= 4'h0;
    fft_cap_we <= 4'h0;
    for (int a = 0; a < 8; a++) begin
      fft_cap_en   <= 4'hF;
      fft_cap_addr <= {4{8'(a * 29)}};
      @(posedge clk);
      fft_cap_en <= 4'h0;
      @(posedge clk);
      if (cap_rdata != {24'hA00000 | 24'(a), 24'hB00000 | 24'(a), 24'hC00000 | 24'(a),
                        24'hD00000 | 24'(a)}) begin
        $error("fft read-back at %0d: %h", a * 29, cap_rdata);
        errors++;
      end
    end
    fft_pre_active <= 1'b0;
    @(posedge clk);
    for (int a = 0; a < 8; a++) begin
      sig_cap_en   <= 4'h1;
      sig_cap_addr <= {4{8'(a * 29)}};
      @(posedge clk);
      sig_cap_en <= 4'h0;
      @(posedge clk);
      if (cap_rdata[23:0] != (24'hD00000 | 24'(a))) begin
        $error("sig read of an fft word at %0d: %h", a * 29, cap_rdata[23:0]);
        errors++;
      end
    end
  endtask

  task automatic release_banks();
    sig_cap_release <= 1'b1;
    @(posedge clk);
    sig_cap_release <= 1'b0;
    @(posedge clk);
  endtask

  // SCENARIOS
  bit wrap_index = 1'b0;

  task automatic run_file(input string path, input bit with_events, input int hard_reset_at);
    load(path);
    position   = 0;
    index_base = 0;
    soft_reset();
    driving = 1'b1;
    // decisions are taken just after the falling edge, once the peak checker has matched
    while (position < samples.size()) begin
      @(negedge clk);
      #1;
      if (with_events && pre_peak && match_event == BUSY_PREAMBLE && !pre_busy_miss) begin
        // hold the banks until the next preamble has been seen and refused
        wait (pre_cap_ready);
        @(posedge clk);
        wait (pre_peak);
        @(negedge clk);
        #1;
        if (!pre_busy_miss) begin
          $error("preamble after %0d found the banks free", BUSY_PREAMBLE);
          errors++;
        end
        check_capture();
        release_banks();
      end else if (with_events && pre_peak && match_event == RESET_PREAMBLE) begin
        repeat (300) @(posedge clk);
        if (!u_dut.pre_capturing_q) begin
          $error("capture of preamble %0d not in progress", RESET_PREAMBLE);
          errors++;
        end
        reset_then_sample(1'b0);
        repeat (20000) @(posedge clk);
        if (pre_cap_ready) begin
          $error("banks ready after a software reset in mid-capture");
          errors++;
        end
      end else if (hard_reset_at >= 0 && pre_peak && match_event == hard_reset_at) begin
        repeat (300) @(posedge clk);
        reset_then_sample(1'b1);
        repeat (20000) @(posedge clk);
        if (pre_cap_ready) begin
          $error("banks ready after a reset in mid-capture");
          errors++;
        end
      end else if (pre_cap_ready) begin
        check_capture();
        if (captures == 1) fft_exchange();
        release_banks();
        // the next preamble then starts 2,000 samples after this one in index
        if (wrap_index && captures == 1) index_base += ev_start[1] - ev_start[0] - 2000;
      end
    end
    driving = 1'b0;
    repeat (500) @(posedge clk);
  endtask

  int detected;
  string vectors;
  string plateau;
  string far_echo;
  string silence[2];
  string bursts;

  // CASES
  // written at start-up from the committed generator
  string case_dir = "build/cases/pre/";

  task automatic make_split_case(input string name, input int lc, input string options);
    int status;
    status = $system($sformatf("python3 dv/py/pre_vectors.py --out %s%s --lc %0d %s", case_dir, name, lc, options));
    if (status != 0) $fatal(1, "case generator failed with status %0d", status);
  endtask

  task automatic make_cases();
    int status;
    void'($value$plusargs("PRE_CASES=%s", case_dir));
    status = $system({"python3 dv/py/pre_vectors.py --cases ", case_dir});
    if (status != 0) $fatal(1, "case generator failed with status %0d", status);
    foreach (DITHER_CASES[k]) make_split_case(DITHER_CASES[k], DITHER_SPLITS[k], DITHER_OPTIONS[k]);
    foreach (RAMP_CASES[k]) make_split_case(RAMP_CASES[k], RAMP_SPLITS[k], RAMP_OPTIONS[k]);
  endtask

  // Every preamble of the case is reported once within the start bounds and captured.
  task automatic run_bounded(input string name, input int lc);
    set_split(lc);
    captures = 0;
    misses   = 0;
    run_file({case_dir, name}, 1'b0, -1);
    detected = 0;
    foreach (ev_hits[e]) begin
      if (ev_hits[e] != 1) begin
        $error("%s: preamble %0d at %0d reported %0d times", name, e, ev_start[e], ev_hits[e]);
      end else if (ev_error[e] < -START_EARLY || ev_error[e] > START_LATE) begin
        $error("%s: preamble %0d at %0d reported with a start error of %0d", name, e, ev_start[e],
               ev_error[e]);
      end else begin
        detected++;
      end
    end
    $display("%s: %0d of %0d preambles reported once within the start bounds, %0d captures", name,
             detected, ev_hits.size(), captures);
    if (detected != ev_hits.size() || captures != ev_hits.size() || misses != 0) errors++;
  endtask

  initial begin
    make_cases();
    cfg_acq = '0;
    cfg_acq[32*5+:32] = 32'h01E2_021E;  // PRE_LEN reset value: Lc 542, Lb 482
    cfg_acq[32*6+:32] = 32'h0040_300A;  // PRE_THR reset value
    if (!$value$plusargs("vectors=%s", vectors)) vectors = {case_dir, "pre_flat_10db"};
    if (!$value$plusargs("plateau=%s", plateau)) plateau = {case_dir, "pre_echo_plateau"};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // flat channel at 10 dB with busy banks and a reset in mid-capture
    run_file(vectors, 1'b1, -1);
    detected = 0;
    foreach (ev_hits[e]) if (ev_hits[e] > 0) detected++;
    $display("flat 10 dB: %0d of %0d preambles detected, %0d busy misses, %0d captures checked",
             detected, ev_hits.size(), misses, captures);
    if (real'(detected) < RATE_MIN * real'(ev_hits.size())) begin
      $error("detection rate below %0.2f", RATE_MIN);
      errors++;
    end
    if (ev_hits.size() > BUSY_PREAMBLE + 1 && misses != 1) begin
      $error("expected exactly one busy miss, saw %0d", misses);
      errors++;
    end

    // echo close enough to flatten the peak: one report per preamble
    misses = 0;
    run_file(plateau, 1'b0, -1);
    foreach (ev_hits[e]) begin
      if (ev_hits[e] != 1) begin
        $error("plateau preamble %0d reported %0d times", e, ev_hits[e]);
        errors++;
      end
    end

    // An echo far enough for a second peak inside one preamble length: still one report.
    // A slow average keeps the threshold low, so that only the search's hold-off rejects it.
    if (!$value$plusargs("far_echo=%s", far_echo)) far_echo = {case_dir, "pre_echo_far"};
    cfg_acq[32*6+:5] = 5'd14;
    run_file(far_echo, 1'b0, -1);
    cfg_acq[32*6+:5] = 5'd10;
    foreach (ev_hits[e]) begin
      if (ev_hits[e] != 1) begin
        $error("far-echo preamble %0d reported %0d times", e, ev_hits[e]);
        errors++;
      end
    end

    // Preambles after silence, without noise and at 10 dB: the threshold is then the floor,
    // and part A correlates against unrelated samples of its own preamble before the peak.
    if (!$value$plusargs("silence_quiet=%s", silence[0]))
      silence[0] = {case_dir, "pre_silence_quiet"};
    if (!$value$plusargs("silence_noisy=%s", silence[1]))
      silence[1] = {case_dir, "pre_silence_10db"};
    foreach (silence[f]) begin
      captures = 0;
      run_file(silence[f], 1'b0, -1);
      foreach (ev_hits[e]) begin
        if (ev_hits[e] != 1) begin
          $error("preamble %0d after silence reported %0d times", e, ev_hits[e]);
          errors++;
        end
      end
      if (captures != ev_hits.size()) begin
        $error("%0d captures after silence for %0d preambles", captures, ev_hits.size());
        errors++;
      end
    end

    // The sample index wraps after 2^32 samples, so a preamble that long after the one
    // before meets its indices again. Setting the index back after the first capture
    // stands in for that silence.
    captures = 0;
    wrap_index = 1'b1;
    run_file(silence[0], 1'b0, -1);
    wrap_index = 1'b0;
    foreach (ev_hits[e]) begin
      if (ev_hits[e] != 1) begin
        $error("preamble %0d after an index wrap reported %0d times", e, ev_hits[e]);
        errors++;
      end
    end

    // A burst in each gap lifts the metric over the threshold for fewer than Lc/8 samples
    // before it falls: no report, so every peak is a preamble's and none is refused.
    if (!$value$plusargs("bursts=%s", bursts)) bursts = {case_dir, "pre_bursts"};
    captures = 0;
    misses = 0;
    run_file(bursts, 1'b0, -1);
    foreach (ev_hits[e]) begin
      if (ev_hits[e] != 1) begin
        $error("preamble %0d among bursts reported %0d times", e, ev_hits[e]);
        errors++;
      end
    end
    if (captures != ev_hits.size() || misses != 0) begin
      $error("%0d captures and %0d busy misses among bursts for %0d preambles", captures, misses,
             ev_hits.size());
      errors++;
    end

    // Every split of the preamble, after 4,500 samples of data at 30 dB: each preamble is
    // reported once and captured.
    foreach (SPLITS[k]) begin
      set_split(SPLITS[k]);
      captures = 0;
      misses   = 0;
      run_file($sformatf("%spre_split_%0d", case_dir, SPLITS[k]), 1'b0, -1);
      detected = 0;
      foreach (ev_hits[e]) if (ev_hits[e] == 1) detected++;
      $display("split Lc %0d, Lb %0d: %0d of %0d preambles reported once, %0d captures",
               SPLITS[k], 1024 - SPLITS[k], detected, ev_hits.size(), captures);
      if (detected != ev_hits.size() || captures != ev_hits.size() || misses != 0) begin
        $error("split Lc %0d: %0d of %0d preambles reported once, %0d captures", SPLITS[k],
               detected, ev_hits.size(), captures);
        errors++;
      end
    end

    // The two most uneven splits with a preamble every 1K frame of five symbols at GI 1/8 (7,808
    // samples apart): every preamble is reported once and captured.
    foreach (FRAME_SPLITS[k]) begin
      set_split(FRAME_SPLITS[k]);
      captures = 0;
      misses   = 0;
      run_file($sformatf("%spre_frames_%0d", case_dir, FRAME_SPLITS[k]), 1'b0, -1);
      detected = 0;
      foreach (ev_hits[e]) begin
        if (ev_hits[e] == 1) detected++;
        else $error("frames Lc %0d: preamble %0d at %0d reported %0d times", FRAME_SPLITS[k], e,
                    ev_start[e], ev_hits[e]);
      end
      $display("frames Lc %0d, Lb %0d: %0d of %0d preambles reported once, %0d captures",
               FRAME_SPLITS[k], 1024 - FRAME_SPLITS[k], detected, ev_hits.size(), captures);
      if (detected != ev_hits.size() || captures != ev_hits.size() || misses != 0) errors++;
    end

    // Data after silence, with no preamble, while the threshold is still the floor. The
    // C branch sees silence for 1,024 samples after the B branch sees data, so no split
    // may report a peak.
    foreach (SILENCE_SPLITS[k]) begin
      set_split(SILENCE_SPLITS[k]);
      captures = 0;
      run_file($sformatf("%spre_silence_data_%0d", case_dir, SILENCE_SPLITS[k]), 1'b0, -1);
      $display("data after silence, Lc %0d: %0d captures", SILENCE_SPLITS[k], captures);
      if (captures != 0) begin
        $error("data after silence, Lc %0d: %0d captures", SILENCE_SPLITS[k], captures);
        errors++;
      end
    end

    // Frames of symbols in which the first twelve preambles are sent as silence, after data
    // that has set the mean, and then two preambles that each follow 2,048 samples of
    // silence. Only the two preambles sent may be reported, and both must be captured.
    foreach (BLANK_SPLITS[k]) begin
      set_split(BLANK_SPLITS[k]);
      captures = 0;
      misses   = 0;
      run_file($sformatf("%spre_blank_%0d", case_dir, BLANK_SPLITS[k]), 1'b0, -1);
      detected = 0;
      foreach (ev_hits[e]) if (ev_hits[e] == 1) detected++;
      $display("silence for preambles, Lc %0d: %0d of %0d preambles reported once, %0d captures",
               BLANK_SPLITS[k], detected, ev_hits.size(), captures);
      if (detected != ev_hits.size() || captures != ev_hits.size() || misses != 0) begin
        $error("silence for preambles, Lc %0d: %0d of %0d preambles reported once, %0d captures",
               BLANK_SPLITS[k], detected, ev_hits.size(), captures);
        errors++;
      end
    end

    // In each case a preamble's metric crosses the threshold and falls back under it before
    // the longer branch passes its share: the first preamble and preamble 19 at Lc 112, and
    // preamble 2 after noise alone at Lc 64. Every preamble is reported once within the start
    // bounds and captured.
    foreach (DITHER_CASES[k]) run_bounded(DITHER_CASES[k], DITHER_SPLITS[k]);

    // The metric never crosses the threshold on these ramps unless the slow forgetting
    // starts before it does, and at Lc 64 and 960 the shorter branch's segment often carries
    // under the preamble's mean power.
    foreach (RAMP_CASES[k]) run_bounded(RAMP_CASES[k], RAMP_SPLITS[k]);
    set_split(LC);

    // reset in mid-capture of the first preamble: the two after it are found and captured
    captures = 0;
    run_file(plateau, 1'b0, 0);
    if (ev_hits[1] != 1 || ev_hits[2] != 1 || captures != 2) begin
      $error("after a reset: preambles reported %0d and %0d times, %0d captures", ev_hits[1],
             ev_hits[2], captures);
      errors++;
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
