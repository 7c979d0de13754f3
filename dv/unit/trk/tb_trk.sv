`timescale 1ns / 1ps

module tb_trk;

  parameter int FFT_MAX_LOG2 = 15;

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam int WATCHDOG = 48_000_000;  // the closed loops run in real symbol periods
  localparam real PI = 3.14159265358979;
  localparam int PILOT_AMP = 560;
  localparam int DATA_AMP = 400;
  localparam int NOISE_AMP = 40;
  // twelve-tap channel: cells of unit mean power at this amplitude, pilots boosted by 4/3
  localparam int CELL_AMP = 360;
  localparam int TAP_COUNT = 12;
  localparam int TAP_DELAY[TAP_COUNT] = '{0, 1, 3, 4, 5, 7, 8, 12, 17, 24, 29, 49};
  localparam real TAP_POWER[TAP_COUNT] = '{0.2478, 0.1287, 0.3088, 0.4252, 0.49, 0.0365, 0.1197, 0.1948,
                                           0.4187, 0.317, 0.2055, 0.1846};

  // DUT SIGNALS
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  logic                  sw_rst = 1'b0;
  logic [ DLN_ACQ_W-1:0] cfg_acq = '0;
  logic [ DLN_SYM_W-1:0] cfg_sym0 = '0;
  logic [ DLN_SYM_W-1:0] cfg_sym1 = '0;
  logic                  sig_done = 1'b0;
  logic                  sig_strong = 1'b0;
  logic                  sig_size_ok = 1'b0;
  logic [           6:0] sig_int_offset = '0;
  logic [          31:0] sig_frac_word = '0;
  logic                  gi_frac_valid = 1'b0;
  logic [          31:0] gi_frac_word = '0;
  logic [          15:0] gi_centroid = '0;
  logic                  sync_rate_valid = 1'b0;
  logic [          23:0] sync_rate_est = '0;
  logic [           2:0] sync_state = DLN_ST_SYNC;
  logic                  sync_tracking = 1'b0;
  logic                  fft_work_valid = 1'b0;
  logic [DLN_DESC_W-1:0] fft_work_desc = '0;
  logic [          23:0] fft_rd_data;
  logic                  trk_search_active;
  logic                  trk_rd_en;
  logic [          14:0] trk_rd_addr;
  logic                  trk_cp_en;
  logic [          10:0] trk_cp_addr;
  logic [          15:0] pmap_cp_data;
  logic                  trk_work_done;
  logic                  ch_tap_valid = 1'b0;
  logic [          14:0] ch_tap_carrier = '0;
  logic [          23:0] ch_tap_est = '0;
  logic                  ch_tap_first = 1'b0;
  logic                  ch_tap_last = 1'b0;
  logic [DLN_DESC_STREAM_W-1:0] ch_tap_desc = '0;
  logic                  ch_tap_loop = 1'b0;
  logic [          15:0] trk_mer;
  logic                  trk_mer_valid;
  logic                  trk_mer_loss;
  logic [          31:0] trk_freq_word;
  logic [          15:0] trk_phase_word;
  logic [          23:0] trk_rate_word;
  logic                  trk_search_done;
  logic                  trk_cp_no_pair;
  logic [           6:0] trk_int_offset;

  dln_trk #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sw_rst           (sw_rst),
      .cfg_acq          (cfg_acq),
      .cfg_sym0         (cfg_sym0),
      .cfg_sym1         (cfg_sym1),
      .sig_done         (sig_done),
      .sig_strong       (sig_strong),
      .sig_size_ok      (sig_size_ok),
      .sig_int_offset   (sig_int_offset),
      .sig_frac_word    (sig_frac_word),
      .gi_frac_valid    (gi_frac_valid),
      .gi_frac_word     (gi_frac_word),
      .gi_centroid      (gi_centroid),
      .sync_rate_valid  (sync_rate_valid),
      .sync_rate_est    (sync_rate_est),
      .sync_state       (sync_state),
      .sync_tracking    (sync_tracking),
      .fft_work_valid   (fft_work_valid),
      .fft_work_desc    (fft_work_desc),
      .fft_rd_data      (fft_rd_data),
      .trk_search_active(trk_search_active),
      .trk_rd_en        (trk_rd_en),
      .trk_rd_addr      (trk_rd_addr),
      .trk_cp_en        (trk_cp_en),
      .trk_cp_addr      (trk_cp_addr),
      .pmap_cp_data     (pmap_cp_data),
      .trk_work_done    (trk_work_done),
      .ch_tap_valid     (ch_tap_valid),
      .ch_tap_carrier   (ch_tap_carrier),
      .ch_tap_est       (ch_tap_est),
      .ch_tap_first     (ch_tap_first),
      .ch_tap_last      (ch_tap_last),
      .ch_tap_desc      (ch_tap_desc),
      .ch_tap_loop      (ch_tap_loop),
      .trk_freq_word    (trk_freq_word),
      .trk_phase_word   (trk_phase_word),
      .trk_rate_word    (trk_rate_word),
      .trk_search_done  (trk_search_done),
      .trk_cp_no_pair   (trk_cp_no_pair),
      .trk_int_offset   (trk_int_offset),
      .trk_mer          (trk_mer),
      .trk_mer_valid    (trk_mer_valid),
      .trk_mer_loss     (trk_mer_loss)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int checks = 0;
  logic [31:0] model_freq = '0;
  logic [23:0] model_rate = '0;
  logic [15:0] model_phase = '0;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // WORD CHECK
  task automatic check_words(input string where);
    if (trk_freq_word !== model_freq) begin
      fail($sformatf("%s: frequency word %h, expected %h", where, trk_freq_word, model_freq));
    end
    if (trk_rate_word !== model_rate) begin
      fail($sformatf("%s: rate word %h, expected %h", where, trk_rate_word, model_rate));
    end
    if (trk_phase_word !== model_phase) fail($sformatf("%s: phase word moved", where));
    checks++;
  endtask

  // one cycle of acquisition estimates, possibly several at once
  task automatic pulse_estimates(input bit do_sig, input bit is_strong, input bit size_ok,
                                 input bit do_gi, input bit do_rate);
    int sig_off;
    @(negedge clk);
    sig_off = $urandom_range(64, 0) - 32;
    sig_done = do_sig;
    sig_strong = is_strong;
    sig_size_ok = size_ok;
    sig_int_offset = 7'(sig_off);
    sig_frac_word = $urandom_range(32'h00400000, 0) - 32'h00200000;
    gi_frac_valid = do_gi;
    gi_frac_word = $urandom_range(32'h00100000, 0) - 32'h00080000;
    sync_rate_valid = do_rate;
    sync_rate_est = 24'($urandom_range(4000, 0) - 2000);
    // the preamble's fraction counts only until the guard is adopted
    if (do_sig && is_strong && size_ok && !sync_tracking) begin
      if (sync_state == DLN_ST_SEARCH || sync_state == DLN_ST_GUARD) model_freq = model_freq + sig_frac_word;
      model_freq = model_freq + (32'(signed'(sig_off)) <<< 22);
    end
    if (do_gi) model_freq = model_freq + gi_frac_word;
    if (do_rate) model_rate = model_rate + sync_rate_est;
    @(negedge clk);
    sig_done = 1'b0;
    gi_frac_valid = 1'b0;
    sync_rate_valid = 1'b0;
    @(negedge clk);
    check_words("estimate");
  endtask

  task automatic word_rules();
    // the preamble's estimates in every acquisition state
    for (int st = DLN_ST_SEARCH; st <= DLN_ST_OFFSET; st++) begin
      sync_state = 3'(st);
      pulse_estimates(1, 1, 1, 0, 0);
      pulse_estimates(1, 1, 1, 1, 0);
    end
    sync_state = DLN_ST_SYNC;
    // every kind alone, then together, then gated by strength, size and tracking
    pulse_estimates(1, 1, 1, 0, 0);
    pulse_estimates(1, 1, 1, 0, 0);
    pulse_estimates(0, 0, 0, 1, 0);
    pulse_estimates(0, 0, 0, 0, 1);
    pulse_estimates(1, 1, 1, 1, 1);
    pulse_estimates(1, 0, 1, 0, 0);
    pulse_estimates(1, 1, 0, 0, 0);
    sync_tracking = 1'b1;
    pulse_estimates(1, 1, 1, 0, 1);
    sync_tracking = 1'b0;
    for (int n = 0; n < 40; n++) begin
      pulse_estimates($urandom_range(1, 0), $urandom_range(3, 0) != 0, $urandom_range(3, 0) != 0,
                      $urandom_range(1, 0), $urandom_range(1, 0));
    end
  endtask

  // CLOCK TERM OF THE GUARD FRACTION
  // At the start of tracking the guard fraction and the clock estimate arrive in either order or
  // together, and the word takes floor(estimate * centroid / 2^16) once, besides both estimates.
  int clock_order = 0;
  task automatic clock_term_case(input int order);
    logic signed [15:0] centroid = 16'($urandom);
    logic signed [23:0] estimate = 24'($urandom_range(32'h000FFFFE, 0) - 32'h0007FFFF);
    logic [31:0] fraction = $urandom_range(32'h00100000, 0) - 32'h00080000;
    longint product;
    if (order == 3) begin
      centroid = 16'sh8000;
      estimate = -24'sd524287;
    end
    product = (longint'(estimate) * longint'(centroid)) >>> 16;
    sync_state = DLN_ST_SYNC;
    sync_tracking = 1'b0;
    @(negedge clk);
    sync_tracking = 1'b1;
    repeat ($urandom_range(3, 1)) @(negedge clk);
    for (int step = 0; step < 2; step++) begin
      bit send_gi = (order == 0 || order == 3) ? (step == 0) : (order == 1) ? (step == 1) : (step == 0);
      bit send_rate = (order == 0 || order == 3) ? (step == 1) : (order == 1) ? (step == 0) : (step == 0);
      gi_frac_valid = send_gi;
      gi_frac_word = fraction;
      gi_centroid = centroid;
      sync_rate_valid = send_rate;
      sync_rate_est = estimate;
      @(negedge clk);
      gi_frac_valid = 1'b0;
      sync_rate_valid = 1'b0;
      gi_centroid = 16'($urandom);
      sync_rate_est = 24'($urandom);
      repeat ($urandom_range(40, 1)) @(negedge clk);
    end
    model_freq = model_freq + fraction + 32'(product);
    model_rate = model_rate + estimate;
    repeat (30) @(negedge clk);
    check_words($sformatf("clock term, order %0d", order));
    // a later fraction in the same tracking takes no second term
    gi_centroid = 16'sd1000;
    pulse_estimates(0, 0, 0, 1, 0);
    sync_tracking = 1'b0;
    // outside tracking neither estimate brings the term
    gi_centroid = 16'sd1000;
    pulse_estimates(0, 0, 0, 1, 1);
    gi_centroid = '0;
    $display("clock term, order %0d: estimate %0d, centroid %0d, term %0d", order, estimate, centroid, product);
  endtask

  // SYNTHETIC SYMBOL
  logic [23:0] buffer    [0:(1<<15)-1];
  int          cp_entry  [          $];
  logic [15:0] cp_latency[        0:1];
  logic [23:0] rd_latency[        0:2];

  function automatic logic [11:0] to12(input real v);
    int r = $rtoi(v >= 0.0 ? v + 0.5 : v - 0.5);
    if (r > 2047) r = 2047;
    if (r < -2048) r = -2048;
    return 12'(r);
  endfunction

  function automatic real noise();
    return real'($urandom_range(2 * NOISE_AMP, 0)) - real'(NOISE_AMP);
  endfunction

  function automatic real uniform();
    return real'($urandom_range(999_999, 0)) / 1_000_000.0;
  endfunction

  // CP list off the scattered grid, and the bank registers
  task automatic make_cp_list(input int c, input int cp_count, output int list[$]);
    bit taken[int];
    list.delete();
    while (list.size() < cp_count) begin
      int k = $urandom_range(c - 2, 1);
      if (!taken.exists(k) && (k % 3 != 0)) begin
        taken[k] = 1'b1;
        list.push_back(k);
      end
    end
    list.sort();
  endtask

  task automatic set_bank(input int k0, input int c, input int cp_count);
    logic [DLN_SYM_W-1:0] w = '0;
    for (int i = 0; i < DLN_SYM_WORDS; i++) w[32*i+:32] = $urandom();
    w[32*DLN_S_CARRIERS+:32] = {1'b0, 15'(c), 1'b0, 15'(k0)};
    w[32*DLN_S_TABLES+:32] = {16'd0, 4'd0, 12'(cp_count)};
    cfg_sym1 = w;
    cfg_sym0 = ~w;
  endtask

  // Symbol through the twelve-tap profile with tap phases drawn once, seen through a window
  // that starts advance samples early and a timing up to six samples after the first path.
  // Carriers hold 16-QAM data, scattered pilots every 12 carriers and the continual pilots,
  // moved by offset bins; the guard bands hold noise only.
  task automatic build_twelve(input int log2n, input int k0, input int c, input int cp_count,
                              input int offset, input int advance);
    int n = 1 << log2n;
    int list[$];
    bit is_cp[int];
    real tap_re[TAP_COUNT], tap_im[TAP_COUNT];
    real power = 0.0;
    real lead = real'($urandom_range(6, 0));
    int sp_phase = 3 * $urandom_range(3, 0);
    bit pn = $urandom_range(1, 0);
    foreach (TAP_POWER[p]) power += TAP_POWER[p];
    foreach (TAP_POWER[p]) begin
      real turns = uniform();
      tap_re[p] = $sqrt(TAP_POWER[p] / power) * $cos(2.0 * PI * turns);
      tap_im[p] = $sqrt(TAP_POWER[p] / power) * $sin(2.0 * PI * turns);
    end
    make_cp_list(c, cp_count, list);
    cp_entry.delete();
    foreach (list[i]) begin
      bit wk = $urandom_range(1, 0);
      is_cp[list[i]] = wk ^ pn;
      cp_entry.push_back({wk, 15'(list[i])});
    end
    for (int b = 0; b < n; b++) buffer[b] = {to12(noise()), to12(noise())};
    for (int k = 0; k < c; k++) begin
      real xr, xi, hr = 0.0, hi = 0.0;
      if (is_cp.exists(k)) begin
        xr = is_cp[k] ? -4.0 / 3.0 : 4.0 / 3.0;
        xi = 0.0;
      end else if (k % 12 == sp_phase) begin
        xr = $urandom_range(1, 0) ? -4.0 / 3.0 : 4.0 / 3.0;
        xi = 0.0;
      end else begin
        xr = (2.0 * real'($urandom_range(3, 0)) - 3.0) / $sqrt(10.0);
        xi = (2.0 * real'($urandom_range(3, 0)) - 3.0) / $sqrt(10.0);
      end
      foreach (tap_re[p]) begin
        real a = -2.0 * PI * real'(k) * (real'(TAP_DELAY[p] + advance) - lead) / real'(n);
        hr += tap_re[p] * $cos(a) - tap_im[p] * $sin(a);
        hi += tap_re[p] * $sin(a) + tap_im[p] * $cos(a);
      end
      buffer[k0+k+offset] = {to12(CELL_AMP * (xr * hi + xi * hr) + noise()),
                             to12(CELL_AMP * (xr * hr - xi * hi) + noise())};
    end
    set_bank(k0, c, cp_count);
  endtask

  // CP list, symbol with its spectrum moved by offset bins, and the bank registers
  task automatic build_symbol(input int log2n, input int k0, input int c, input int cp_count,
                              input int offset, input real delay, input bit twelve = 1'b0,
                              input int advance = 0);
    int n = 1 << log2n;
    bit taken[int];
    int list[$];
    real phase0 = 2.0 * PI * real'($urandom_range(999, 0)) / 1000.0;
    bit pn = $urandom_range(1, 0);
    logic [DLN_SYM_W-1:0] w;
    for (int b = 0; b < (1 << 15); b++) buffer[b] = 24'hFFFFFF;
    if (twelve) begin
      build_twelve(log2n, k0, c, cp_count, offset, advance);
      return;
    end
    for (int b = 0; b < n; b++) begin
      real di = $urandom_range(1, 0) ? real'(DATA_AMP) : -real'(DATA_AMP);
      real dq = $urandom_range(1, 0) ? real'(DATA_AMP) : -real'(DATA_AMP);
      buffer[b] = {to12(dq + noise()), to12(di + noise())};
    end
    while (list.size() < cp_count) begin
      int k = $urandom_range(c - 1, 0);
      if (!taken.exists(k)) begin
        taken[k] = 1'b1;
        list.push_back(k);
      end
    end
    list.sort();
    cp_entry.delete();
    foreach (list[i]) begin
      bit  wk = $urandom_range(1, 0);
      real sign = (wk ^ pn) ? -1.0 : 1.0;
      real phi = phase0 - 2.0 * PI * delay * real'(list[i]) / real'(n);
      int  b = k0 + list[i] + offset;
      cp_entry.push_back({wk, 15'(list[i])});
      buffer[b] = {
        to12(sign * PILOT_AMP * $sin(phi) + noise()), to12(sign * PILOT_AMP * $cos(phi) + noise())
      };
    end
    w = '0;
    for (int i = 0; i < DLN_SYM_WORDS; i++) w[32*i+:32] = $urandom();
    w[32*DLN_S_CARRIERS+:32] = {1'b0, 15'(c), 1'b0, 15'(k0)};
    w[32*DLN_S_TABLES+:32] = {16'd0, 4'd0, 12'(cp_count)};
    cfg_sym1 = w;
    cfg_sym0 = ~w;
  endtask

  // mantissas of a buffer whose exponent is above the reference exponent 7
  function automatic logic [23:0] scaled(input logic [23:0] word);
    int shift = int'(fft_work_desc[DLN_DESC_EXP_LSB+:DLN_EXP_W]) - 7;
    logic signed [11:0] i_part = word[11:0];
    logic signed [11:0] q_part = word[23:12];
    return {12'(q_part >>> shift), 12'(i_part >>> shift)};
  endfunction

  // CP TABLE AND WORK BUFFER PORTS
  assign pmap_cp_data = cp_latency[1];
  assign fft_rd_data  = rd_latency[2];
  int reads = 0;
  int bad_reads = 0;

  always @(posedge clk) begin
    cp_latency[0] <= (trk_cp_en && trk_cp_addr < cp_entry.size()) ? 16'(cp_entry[trk_cp_addr]) :
                     16'hDEAD;
    cp_latency[1] <= cp_latency[0];
    rd_latency[0] <= trk_rd_en ? scaled(buffer[trk_rd_addr]) : 24'h000BAD;
    rd_latency[1] <= rd_latency[0];
    rd_latency[2] <= rd_latency[1];
    if (rst_n && trk_rd_en) begin
      reads <= reads + 1;
      if (!fft_work_valid || !trk_search_active) bad_reads <= bad_reads + 1;
      if (int'(trk_rd_addr) >= (1 << int'(fft_work_desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W]))) begin
        bad_reads <= bad_reads + 1;
      end
    end
  end

  // work buffers while the search runs; a buffer held past its symbol is taken back
  int buffers_given = 0;
  int buffers_taken = 0;
  int buffers_released = 0;
  int hold_limit = 0;
  bit feed_buffers = 1'b0;
  int feed_log2 = 10;
  int feed_shift = 0;  // window offset in each buffer's descriptor
  int take_early_at = -1;

  initial begin
    forever begin
      @(negedge clk);
      if (feed_buffers && !fft_work_valid) begin
        repeat (20) @(negedge clk);
        fft_work_desc = '0;
        fft_work_desc[DLN_DESC_BANK] = 1'b1;
        fft_work_desc[DLN_DESC_DISCARD] = 1'b1;
        fft_work_desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W] = 4'(feed_log2);
        fft_work_desc[DLN_DESC_EXP_LSB+:DLN_EXP_W] = 5'($urandom_range(8, 7));
        fft_work_desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W] = 15'(feed_shift);
        fft_work_valid = 1'b1;
        buffers_given++;
        for (int t = 0;; t++) begin
          @(negedge clk);
          if (trk_work_done) begin
            buffers_released++;
            @(posedge clk);
            #1;
            break;
          end
          if (t == hold_limit || t == take_early_at || !feed_buffers) begin
            if (t == hold_limit) fail("search held a buffer past its symbol");
            if (t == take_early_at) take_early_at = -1;
            buffers_taken++;
            break;
          end
        end
        fft_work_valid = 1'b0;
      end
    end
  end

  int done_count = 0;
  always @(posedge clk) if (rst_n && trk_search_done) done_count <= done_count + 1;

  // a CP list with no two entries within N / 32 carriers: no result, a configuration error after one pass
  int no_pair_count = 0;
  always @(posedge clk) if (rst_n && trk_cp_no_pair) no_pair_count <= no_pair_count + 1;

  task automatic no_pair_search(input int log2n, input int c, input int first, input int spacing,
                                input int entries, input bit expect_pair);
    int n = 1 << log2n;
    int k0 = (n - c) / 2;
    int start_done = done_count;
    int start_no_pair = no_pair_count;
    int start_released = buffers_released;
    int t = 0;
    logic [6:0] offset_before = trk_int_offset;
    build_symbol(log2n, k0, c, entries, 1, 0.0);
    cp_entry.delete();
    for (int i = 0; i < entries; i++) cp_entry.push_back({1'($urandom_range(1, 0)), 15'(first + i * spacing)});
    feed_shift = 0;
    cfg_acq[32*DLN_A_TRK+:32] = 32'd32 | (32'd1 << 8);
    feed_log2 = log2n;
    hold_limit = 5 * n;
    take_early_at = -1;
    @(negedge clk);
    sync_state   = DLN_ST_OFFSET;
    feed_buffers = 1'b1;
    while (done_count == start_done && no_pair_count == start_no_pair && t < 3_000_000) begin
      @(negedge clk);
      t++;
    end
    repeat (40) @(negedge clk);
    feed_buffers = 1'b0;
    if (expect_pair) begin
      if (done_count != start_done + 1 || no_pair_count != start_no_pair)
        fail($sformatf("%0dK list %0d apart: %0d results, %0d no-pair flags", n / 1024, spacing,
                       done_count - start_done, no_pair_count - start_no_pair));
      model_freq = model_freq + (32'(signed'(trk_int_offset)) << (32 - log2n));
    end else begin
      if (done_count != start_done || no_pair_count != start_no_pair + 1)
        fail($sformatf("%0dK list %0d apart: %0d results, %0d no-pair flags", n / 1024, spacing,
                       done_count - start_done, no_pair_count - start_no_pair));
      if (trk_int_offset != offset_before) fail("a search with no pair changed the offset");
      // one pass of 2 CP + 24 cycles after the buffer
      if (t > 20 + 2 * entries + 24 + 60) fail($sformatf("search with no pair took %0d cycles", t));
      if (buffers_released - start_released != 1) fail("search with no pair kept or lost its buffer");
    end
    if (trk_search_active) fail("search still active after its end");
    check_words("search with no pair");
    $display("%0dK, %0d CPs %0d apart: %0d results, %0d no-pair flags after %0d cycles", n / 1024, entries,
             spacing, done_count - start_done, no_pair_count - start_no_pair, t);
    sync_state = DLN_ST_SYNC;
    repeat (5) @(negedge clk);
  endtask

  // one integer search from the OFFSET state
  task automatic run_search(input int log2n, input int c, input int cp_count, input int range,
                            input int offset, input int take_early, input bit twelve = 1'b0,
                            input int advance = 0);
    int n = 1 << log2n;
    int k0 = (c < 0) ? 4 : (n - c) / 2;
    int start_done = done_count;
    int start_released = buffers_released;
    int t = 0;
    if (log2n > FFT_MAX_LOG2 || cp_count > DLN_CP_MAX) return;
    // a negative carrier count asks for the spectrum at the low edge of the buffer
    if (c < 0) c = -c;
    build_symbol(log2n, k0, c, cp_count, offset, real'($urandom_range(20, 0)) / 10.0, twelve,
                 advance);
    feed_shift = advance;
    cfg_acq[32*DLN_A_TRK+:32] = 32'(range) | (32'd1 << 8);
    feed_log2 = log2n;
    // the buffer comes back when the next fill completes, about five symbol lengths later
    hold_limit = 5 * n;
    take_early_at = take_early;
    @(negedge clk);
    sync_state   = DLN_ST_OFFSET;
    feed_buffers = 1'b1;
    while (done_count == start_done && t < 3_000_000) begin
      @(negedge clk);
      t++;
    end
    feed_buffers = 1'b0;
    if (done_count == start_done) fail("search never finished");
    model_freq = model_freq + (32'(signed'(offset)) << (32 - log2n));
    @(negedge clk);
    if ($signed(trk_int_offset) != offset) begin
      fail($sformatf(
           "%0dK search found %0d, true offset %0d", n / 1024, $signed(trk_int_offset), offset));
    end
    if (trk_search_active) fail("search still active after done");
    check_words("search");
    $display("%0dK%s, %0d CPs, range %0d, advance %0d: offset %0d found %0d in %0d cycles, %0d buffers",
             n / 1024, twelve ? " twelve taps" : "", cp_count, range, advance, offset,
             $signed(trk_int_offset), t,
             buffers_released - start_released + ((take_early >= 0) ? 1 : 0));
    // at most two symbols while a symbol's 4.5 N cycles hold range + 1 passes of 2 CP + 24 cycles
    if (take_early < 0 && (9 * n / 2) / (2 * cp_count + 24) >= range + 1 &&
        buffers_released - start_released > 2)
      fail($sformatf("%0dK search with %0d CPs and range %0d took %0d symbols", n / 1024, cp_count, range,
                     buffers_released - start_released));
    sync_state = DLN_ST_TRACK;
    sync_tracking = 1'b1;
    repeat (30) @(negedge clk);
    sync_tracking = 1'b0;
    sync_state = DLN_ST_SYNC;
    repeat (5) @(negedge clk);
  endtask

  // TRACKING LOOPS
  // Taps of consecutive symbols are made from known offsets; the expected
  // values come from those offsets and from real arithmetic on the taps sent.
  localparam real TWO32 = 4294967296.0;
  localparam int BASE_EXP = 8;

  int  lp_log2;
  int  lp_guard;
  int  lp_c;
  int  lp_carrier[$];  // every pilot tap of a symbol, increasing
  bit  lp_loop[$];
  real lp_gain_re[$];
  real lp_gain_im[$];
  int  lp_prev_re[$];  // loop taps of the last symbol sent, at the exponent BASE_EXP
  int  lp_prev_im[$];
  int  lp_cur_re[$];
  int  lp_cur_im[$];
  real lp_phase;  // turns
  real lp_tau;  // samples the window is early
  bit  lp_warm = 1'b0;  // symbols read out for the loops only
  int  evals = 0;

  int  losses = 0;

  always @(posedge clk) begin
    if (rst_n && dut.eval_valid) evals <= evals + 1;
    if (rst_n && trk_mer_loss) losses <= losses + 1;
  end

  function automatic real rabs(input real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom_range(1_000_000, 1))) / 1_000_001.0;
    real u2 = (real'($urandom_range(1_000_000, 0))) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // loop pilots spread over the carriers, other pilots on a grid of 12, edge pilot last
  task automatic loop_setup(input int log2n, input int guard, input int c, input int loops);
    bit used[int];
    int list[$];
    lp_log2 = log2n;
    lp_guard = guard;
    lp_c = c;
    for (int k = 0; k < c - 1; k += 12) used[k] = 1'b0;
    while (list.size() < loops) begin
      int k = $urandom_range(c - 2, 1);
      if (!used.exists(k)) begin
        used[k] = 1'b1;
        list.push_back(k);
      end
    end
    used[c-1] = 1'b0;
    lp_carrier.delete();
    lp_loop.delete();
    lp_gain_re.delete();
    lp_gain_im.delete();
    foreach (used[k]) begin
      real amp = 350.0 + real'($urandom_range(250, 0));
      real ang = 2.0 * PI * real'($urandom_range(999, 0)) / 1000.0;
      lp_carrier.push_back(k);
      lp_loop.push_back(used[k]);
      lp_gain_re.push_back(amp * $cos(ang));
      lp_gain_im.push_back(amp * $sin(ang));
    end
    lp_phase = 0.0;
    lp_tau = 0.0;
    lp_prev_re.delete();
    lp_prev_im.delete();
    cfg_sym0 = '0;
    cfg_sym0[32*DLN_S_CARRIERS+16+:15] = 15'(c);
    cfg_sym1 = cfg_sym0;
  endtask

  function automatic logic [11:0] sat12(input real v);
    int r = $rtoi(v >= 0.0 ? v + 0.5 : v - 0.5);
    if (r > 2047) r = 2047;
    if (r < -2047) r = -2047;
    return 12'(r);
  endfunction

  // one symbol of taps; the whole symbol is turned by lp_phase and delayed by lp_tau
  task automatic send_symbol(input int number, input bit p2, input bit pair, input bit bank,
                             input int expo, input real noise_sd, input bit cut_short);
    int n = 1 << lp_log2;
    int count = cut_short ? lp_carrier.size() / 2 : lp_carrier.size();
    real scale = 2.0 ** real'(BASE_EXP - expo);
    logic [DLN_DESC_STREAM_W-1:0] desc = '0;
    desc[DLN_DESC_SYM_LSB+:12] = 12'(number);
    desc[DLN_DESC_P2] = p2;
    desc[DLN_DESC_CPPAIR] = pair;
    desc[DLN_DESC_BANK] = bank;
    desc[DLN_DESC_LOG2_LSB+:4] = 4'(lp_log2);
    desc[DLN_DESC_EXP_LSB+:5] = 5'(expo);
    desc[DLN_DESC_DISCARD] = lp_warm;
    desc[DLN_DESC_WARM] = lp_warm;
    lp_cur_re.delete();
    lp_cur_im.delete();
    for (int i = 0; i < count; i++) begin
      // the delay turns each carrier by its frequency, bin K0 + k - N/2 with K0 = (N - C) / 2
      real ang = 2.0 * PI * (lp_phase - real'(lp_carrier[i] - lp_c / 2) * lp_tau / real'(n));
      real hr = lp_gain_re[i] * $cos(ang) - lp_gain_im[i] * $sin(ang) + noise_sd * gauss();
      real hi = lp_gain_re[i] * $sin(ang) + lp_gain_im[i] * $cos(ang) + noise_sd * gauss();
      logic [11:0] mi = sat12(hr * scale);
      logic [11:0] mq = sat12(hi * scale);
      @(negedge clk);
      ch_tap_valid = 1'b1;
      ch_tap_first = (i == 0);
      ch_tap_last = (i == lp_carrier.size() - 1);
      ch_tap_carrier = 15'(lp_carrier[i]);
      ch_tap_est = {mq, mi};
      ch_tap_loop = lp_loop[i];
      ch_tap_desc = desc;
      if (lp_loop[i]) begin
        // back to the base exponent for the expected MER
        lp_cur_re.push_back(int'($signed(mi)) * (1 << (expo - BASE_EXP + 2)) / 4);
        lp_cur_im.push_back(int'($signed(mq)) * (1 << (expo - BASE_EXP + 2)) / 4);
      end
      @(negedge clk);
      ch_tap_valid = 1'b0;
      if ($urandom_range(7, 0) == 0) repeat ($urandom_range(4, 1)) @(negedge clk);
    end
    repeat (150) @(negedge clk);
  endtask

  // pilot error over reference, from the taps sent, as the register scales it
  function automatic int expected_ratio();
    real zr = 0.0, zi = 0.0, pp = 0.0, pc = 0.0, r;
    foreach (lp_cur_re[i]) begin
      zr += real'(lp_prev_re[i]) * real'(lp_cur_re[i]) + real'(lp_prev_im[i]) * real'(lp_cur_im[i]);
      zi += real'(lp_prev_re[i]) * real'(lp_cur_im[i]) - real'(lp_prev_im[i]) * real'(lp_cur_re[i]);
      pp += real'(lp_prev_re[i]) ** 2 + real'(lp_prev_im[i]) ** 2;
      pc += real'(lp_cur_re[i]) ** 2 + real'(lp_cur_im[i]) ** 2;
    end
    r = (pp + pc - 2.0 * $sqrt(zr * zr + zi * zi)) / (pp + pc);
    return (r * 65536.0 > 65535.0) ? 65535 : $rtoi(r * 65536.0);
  endfunction

  // quarter ratio of the pair, from the taps sent, as the register scales it
  function automatic int expected_quarter_ratio();
    real zr[4], zi[4], pp = 0.0, pc = 0.0, mag = 0.0, r;
    int q1 = lp_c / 4, q2 = lp_c / 2;
    int j = 0;
    for (int b = 0; b < 4; b++) begin
      zr[b] = 0.0;
      zi[b] = 0.0;
    end
    foreach (lp_carrier[i]) begin
      if (lp_loop[i]) begin
        int k = lp_carrier[i];
        int b = (k < q1) ? 0 : (k < q2) ? 1 : (k < q1 + q2) ? 2 : 3;
        zr[b] += real'(lp_prev_re[j]) * real'(lp_cur_re[j]) + real'(lp_prev_im[j]) * real'(lp_cur_im[j]);
        zi[b] += real'(lp_prev_re[j]) * real'(lp_cur_im[j]) - real'(lp_prev_im[j]) * real'(lp_cur_re[j]);
        pp += real'(lp_prev_re[j]) ** 2 + real'(lp_prev_im[j]) ** 2;
        pc += real'(lp_cur_re[j]) ** 2 + real'(lp_cur_im[j]) ** 2;
        j++;
      end
    end
    for (int b = 0; b < 4; b++) mag += $sqrt(zr[b] * zr[b] + zi[b] * zi[b]);
    r = (pp + pc - 2.0 * mag) / (pp + pc);
    return (r * 65536.0 > 65535.0) ? 65535 : $rtoi(r * 65536.0);
  endfunction

  // arguments of the four quarter sums and of their total, from the taps sent
  task automatic expected_angles(output real theta, output real slope);
    real zr[4], zi[4], tr = 0.0, ti = 0.0, a[4];
    int q1 = lp_c / 4, q2 = lp_c / 2;
    int j = 0;
    for (int b = 0; b < 4; b++) begin
      zr[b] = 0.0;
      zi[b] = 0.0;
    end
    foreach (lp_carrier[i]) begin
      if (lp_loop[i]) begin
        int k = lp_carrier[i];
        int b = (k < q1) ? 0 : (k < q2) ? 1 : (k < q1 + q2) ? 2 : 3;
        zr[b] += real'(lp_prev_re[j]) * real'(lp_cur_re[j]) + real'(lp_prev_im[j]) * real'(lp_cur_im[j]);
        zi[b] += real'(lp_prev_re[j]) * real'(lp_cur_im[j]) - real'(lp_prev_im[j]) * real'(lp_cur_re[j]);
        j++;
      end
    end
    slope = 0.0;
    for (int b = 0; b < 4; b++) begin
      tr += zr[b];
      ti += zi[b];
      a[b] = $atan2(zi[b], zr[b]) / (2.0 * PI);
    end
    for (int b = 0; b < 3; b++) begin
      real d = a[b+1] - a[b];
      if (d >= 0.5) d -= 1.0;
      if (d < -0.5) d += 1.0;
      slope += d;
    end
    theta = $atan2(ti, tr) / (2.0 * PI);
    // with every quarter filled, the mean of the unwrapped quarter phases
    if (zr[0] != 0.0 && zr[1] != 0.0 && zr[2] != 0.0 && zr[3] != 0.0) begin
      real u = a[0], mean = a[0];
      for (int b = 0; b < 3; b++) begin
        real d = a[b+1] - a[b];
        if (d >= 0.5) d -= 1.0;
        if (d < -0.5) d += 1.0;
        u += d;
        mean += u;
      end
      theta = mean / 4.0;
      while (theta >= 0.5) theta -= 1.0;
      while (theta < -0.5) theta += 1.0;
    end
  endtask

  function automatic logic [31:0] trk_field(input int kpf, input int kif, input int kpr, input int kir,
                                            input int kc, input bit enable);
    return (32'(kc) << 28) | (32'(kir) << 24) | (32'(kpr) << 20) | (32'(kif) << 16) |
           (32'(kpf) << 12) | (32'(enable) << 9);
  endfunction

  // the recommended gains with the loops on
  localparam logic [31:0] LOOP_GAINS = (32'd3 << 28) | (32'd0 << 24) | (32'd1 << 20) | (32'd6 << 16) | (32'd2 << 12) |
      (32'd1 << 9);

  // one pair from known rotations; each path alone moves its word by the spec's formula
  task automatic discriminator_case(input int log2n, input int c, input real dphase, input real dtau);
    int n = 1 << log2n;
    int start;
    real theta, slope, exp_f, exp_r, exp_p, tol_f, tol_r;
    logic [31:0] f0;
    logic [23:0] r0;
    logic [15:0] p0;
    loop_setup(log2n, n / 4, c, 64);
    cfg_acq[32*DLN_A_TRK+:32] = trk_field(1, 0, 1, 0, 1, 1);
    send_symbol(5, 0, 0, 1'b0, BASE_EXP, 0.0, 0);
    lp_prev_re = lp_cur_re;
    lp_prev_im = lp_cur_im;
    lp_phase += dphase;
    lp_tau += dtau;
    f0 = trk_freq_word;
    r0 = trk_rate_word;
    p0 = trk_phase_word;
    start = evals;
    send_symbol(6, 0, 1, 1'b0, BASE_EXP, 0.0, 0);
    expected_angles(theta, slope);
    if (evals != start + 1) fail($sformatf("%0d evaluations for one pair", evals - start));
    exp_f = theta * TWO32 / real'(n) / 2.0;
    exp_r = -slope * TWO32 / real'(n) / 2.0;
    exp_p = theta * 65536.0 / 2.0;
    // the angle is good to a few units of 2^-16 turn
    tol_f = 4.0 * 65536.0 / real'(n);
    tol_r = 12.0 * 65536.0 / real'(n);
    if (rabs(real'($signed(32'(trk_freq_word - f0))) - exp_f) > tol_f)
      fail($sformatf("%0dK frequency step %0d, expected %0.1f", n / 1024, $signed(trk_freq_word - f0), exp_f));
    if (rabs(real'($signed(24'(trk_rate_word - r0))) - exp_r) > tol_r)
      fail($sformatf("%0dK rate step %0d, expected %0.1f", n / 1024, $signed(trk_rate_word - r0), exp_r));
    if (rabs(real'($signed(16'(trk_phase_word - p0))) - exp_p) > 4.0)
      fail($sformatf("%0dK phase step %0d, expected %0.1f", n / 1024, $signed(trk_phase_word - p0), exp_p));
    $display("%0dK pair: theta %0.5f slope %0.5f turns; steps %0d %0d %0d, expected %0.1f %0.1f %0.1f",
             n / 1024, theta, slope, $signed(32'(trk_freq_word - f0)), $signed(24'(trk_rate_word - r0)),
             $signed(16'(trk_phase_word - p0)), exp_f, exp_r, exp_p);
    checks++;
  endtask

  // closed loop: each symbol sees the words of two symbols before, as the front end would, and symbols
  // start one symbol period of 7 (N + G) cycles apart, because the frequency integral moves the word every cycle
  task automatic closed_loop(input int log2n, input int guard, input int c, input int loops,
                             input real offset, input real ppm, input real drift, input int frames,
                             input real noise_sd, output real freq_err, output real rate_err,
                             output real freq_mean);
    int n = 1 << log2n;
    real carrier = TWO32 / real'(n);
    logic [31:0] fw[$];
    logic [23:0] rw[$];
    logic [15:0] pw[$];
    real ferr_sum = 0.0, rerr_sum = 0.0, fmean_sum = 0.0;
    int tail = 0;
    int number = 0;
    int pairs = 0;
    int next_start;
    // the words start from 0, so the offsets are the residuals of acquisition
    @(negedge clk);
    sw_rst = 1'b1;
    @(negedge clk);
    sw_rst = 1'b0;
    loop_setup(log2n, guard, c, loops);
    cfg_acq[32*DLN_A_TRK+:32] = LOOP_GAINS;
    next_start = cycle;
    for (int f = 0; f < frames; f++) begin
      for (int l = 0; l < 20; l++) begin
        real resid, rate_resid;
        while (cycle < next_start) @(negedge clk);
        next_start += 7 * (n + guard);
        fw.push_back(trk_freq_word);
        rw.push_back(trk_rate_word);
        pw.push_back(trk_phase_word);
        if (fw.size() > 2) begin
          void'(fw.pop_front());
          void'(rw.pop_front());
        end
        offset += drift;
        resid = offset - real'($signed(fw[0])) / carrier;
        rate_resid = ppm * 1e-6 - real'($signed(rw[0])) / TWO32;
        lp_phase += resid * real'(n + guard) / real'(n);
        if (pw.size() > 3) begin
          lp_phase -= real'($signed(16'(pw[2] - pw[1]))) / 65536.0;
          void'(pw.pop_front());
        end
        lp_tau += rate_resid * real'(n + guard);
        send_symbol(l, l == 0, l > 1, 1'b0, BASE_EXP, noise_sd, 0);
        if ($test$plusargs("LOOP_TRACE"))
          $display("f%0d l%0d resid %0.4f rate %0.2f ppm phase %0.4f F %0.4f", f, l, resid, rate_resid * 1e6,
                   lp_phase, real'($signed(trk_freq_word)) / carrier);
        if (l > 1) pairs++;
        // settled 60 pairs after the start, as the specification gives
        if (l > 1 && pairs > 60) begin
          ferr_sum += (real'($signed(trk_freq_word)) / carrier - offset) ** 2;
          fmean_sum += real'($signed(trk_freq_word)) / carrier - offset;
          rerr_sum += (real'($signed(trk_rate_word)) / TWO32 * 1e6 - ppm) ** 2;
          tail++;
        end
        number++;
      end
    end
    freq_err = $sqrt(ferr_sum / real'(tail));
    rate_err = $sqrt(rerr_sum / real'(tail));
    freq_mean = fmean_sum / real'(tail);
    $display("%0dK closed loop, offset %0.3f carrier, %0.1f ppm, drift %0.4f: RMS error %0.5f carrier, %0.3f ppm, mean %0.6f carrier",
             n / 1024, offset, ppm, drift, freq_err, rate_err, freq_mean);
  endtask

  task automatic loop_tests();
    real fe, re, fm;
    int start, start_loss;
    sync_tracking = 1'b1;
    sync_state = DLN_ST_TRACK;
    cfg_acq[32*DLN_A_MER_CTRL+:32] = '0;

    // DISCRIMINATORS
    discriminator_case(10, 853, 0.0731, 0.0);
    discriminator_case(10, 853, -0.21, 0.05);
    discriminator_case(15, 27841, 0.013, 1.49);
    discriminator_case(15, 27841, -0.3, -1.49);
    discriminator_case(13, 6817, 0.4, 0.3);

    // SKIPPED PAIRS
    loop_setup(11, 512, 1705, 40);
    cfg_acq[32*DLN_A_TRK+:32] = LOOP_GAINS;
    start = evals;
    send_symbol(3, 0, 0, 1'b0, BASE_EXP, 2.0, 0);
    send_symbol(4, 0, 1, 1'b0, BASE_EXP, 2.0, 0);  // counts
    send_symbol(5, 0, 0, 1'b0, BASE_EXP, 2.0, 0);  // first data symbol of a frame
    send_symbol(7, 0, 1, 1'b0, BASE_EXP, 2.0, 0);  // symbol 6 lost
    send_symbol(8, 0, 1, 1'b0, BASE_EXP, 2.0, 1);  // cut short
    send_symbol(9, 0, 1, 1'b0, BASE_EXP, 2.0, 0);  // after a cut symbol
    send_symbol(10, 0, 1, 1'b1, BASE_EXP, 2.0, 0);  // other bank
    send_symbol(11, 0, 1, 1'b1, BASE_EXP + 3, 2.0, 0);  // exponent 3 apart
    send_symbol(12, 1, 1, 1'b1, BASE_EXP + 3, 2.0, 0);  // P2
    send_symbol(13, 0, 1, 1'b1, BASE_EXP + 3, 2.0, 0);  // counts
    send_symbol(14, 0, 1, 1'b1, BASE_EXP + 1, 2.0, 0);  // counts, exponent 2 apart
    sync_state = DLN_ST_OFFSET;
    send_symbol(15, 0, 1, 1'b1, BASE_EXP + 1, 2.0, 0);  // not in TRACK
    sync_state = DLN_ST_TRACK;
    sync_tracking = 1'b0;
    @(negedge clk);
    sync_tracking = 1'b1;
    send_symbol(16, 0, 1, 1'b1, BASE_EXP + 1, 2.0, 0);  // tracking restarted
    if (evals != start + 3) fail($sformatf("%0d pairs measured, expected 3", evals - start));
    checks++;

    // MER OF A BLOCK
    for (int avg = 0; avg <= 3; avg += 3) begin
      int sum = 0;
      real noise_sd = (avg == 0) ? 20.0 : 6.0;
      loop_setup(12, 128, 3409, 120);
      cfg_acq[32*DLN_A_MER_CTRL+:32] = 32'(avg);
      sync_tracking = 1'b0;
      @(negedge clk);
      sync_tracking = 1'b1;
      send_symbol(20, 0, 1, 1'b0, BASE_EXP, noise_sd, 0);
      for (int p = 0; p < (1 << avg); p++) begin
        lp_prev_re = lp_cur_re;
        lp_prev_im = lp_cur_im;
        lp_phase += 0.01;
        send_symbol(21 + p, 0, 1, 1'b0, (p == 1) ? BASE_EXP + 1 : BASE_EXP, noise_sd, 0);
        sum += expected_ratio();
        if (p < (1 << avg) - 1 && trk_mer_valid) fail("MER valid before its first block");
      end
      sum = sum >> avg;
      if (!trk_mer_valid) fail("MER not valid after a block");
      if (rabs(real'(trk_mer) - real'(sum)) > 2.0 + 0.02 * real'(sum))
        fail($sformatf("MER %0d over 2^%0d pairs, expected %0d", trk_mer, avg, sum));
      $display("MER over 2^%0d pairs: %0d (%0.2f dB), expected %0d", avg, trk_mer,
               10.0 * $log10(65536.0 / real'(trk_mer)), sum);
      checks++;
    end

    // LOSS OF LOCK ON MER
    for (int above = 0; above < 2; above++) begin
      int ratio;
      int moved;
      logic [23:0] r0;
      logic [15:0] p0;
      loop_setup(10, 256, 853, 48);
      send_symbol(30, 0, 1, 1'b0, BASE_EXP, 15.0, 0);
      lp_prev_re = lp_cur_re;
      lp_prev_im = lp_cur_im;
      send_symbol(31, 0, 1, 1'b0, BASE_EXP, 15.0, 0);
      ratio = expected_ratio();
      // threshold far on the chosen side of the measured ratio
      cfg_acq[32*DLN_A_MER_CTRL+:32] = (32'd4 << 24) | (32'(above ? ratio / 3 : ratio * 3) << 8);
      start_loss = losses;
      r0 = trk_rate_word;
      p0 = trk_phase_word;
      moved = 0;
      for (int p = 0; p < 6; p++) begin
        send_symbol(32 + p, 0, 1, 1'b0, BASE_EXP, 15.0, 0);
        if (above && losses != start_loss + ((p >= 3) ? 1 : 0))
          fail($sformatf("%0d losses after %0d pairs above the threshold", losses - start_loss, p + 1));
        if (trk_rate_word != r0 || trk_phase_word != p0) moved++;
      end
      if (!above && losses != start_loss) fail("loss of lock below the threshold");
      // pairs above the threshold leave the words, pairs below it move them
      if (above && moved != 0) fail($sformatf("rate or phase word moved after %0d pairs above the threshold", moved));
      if (!above && moved == 0) fail("no word moved over pairs below the threshold");
      checks++;
    end
    // a phase slope alone reads as a low MER, but the loops still take the pair and the loss count ignores it,
    // because the quarter ratio sees little of the slope
    begin
      logic [23:0] r0;
      loop_setup(15, 256, 27841, 400);
      cfg_acq[32*DLN_A_TRK+:32] = LOOP_GAINS;
      cfg_acq[32*DLN_A_MER_CTRL+:32] = (32'd4 << 24) | (32'd2072 << 8);
      sync_tracking = 1'b0;
      @(negedge clk);
      sync_tracking = 1'b1;
      send_symbol(50, 0, 1, 1'b0, BASE_EXP, 2.0, 0);
      lp_prev_re = lp_cur_re;
      lp_prev_im = lp_cur_im;
      lp_tau += 0.3;
      r0 = trk_rate_word;
      send_symbol(51, 0, 1, 1'b0, BASE_EXP, 2.0, 0);
      if (expected_ratio() <= 2072) fail($sformatf("slope pair ratio %0d, not above the threshold", expected_ratio()));
      if (trk_rate_word == r0) fail("a pair with only a phase slope left the rate word");
      $display("slope pair: ratio %0d above the threshold, rate step %0d", expected_ratio(),
               $signed(24'(trk_rate_word - r0)));
      // nor does the slope count towards the loss of lock
      start_loss = losses;
      for (int p = 0; p < 5; p++) begin
        lp_prev_re = lp_cur_re;
        lp_prev_im = lp_cur_im;
        lp_tau += 0.3;
        send_symbol(52 + p, 0, 1, 1'b0, BASE_EXP, 2.0, 0);
      end
      if (losses != start_loss) fail("loss of lock from pairs with a phase slope alone");
      checks++;
    end

    // with the loss check off, pairs of noise alone, as in a deep fade, leave the words
    begin
      logic [31:0] f0;
      logic [23:0] r0;
      logic [15:0] p0;
      int ratio;
      loop_setup(11, 512, 1705, 64);
      cfg_acq[32*DLN_A_TRK+:32] = LOOP_GAINS;
      cfg_acq[32*DLN_A_MER_CTRL+:32] = '0;
      sync_tracking = 1'b0;
      @(negedge clk);
      sync_tracking = 1'b1;
      send_symbol(60, 0, 1, 1'b0, BASE_EXP, 2000.0, 0);
      f0 = trk_freq_word;
      r0 = trk_rate_word;
      p0 = trk_phase_word;
      for (int p = 0; p < 3; p++) begin
        lp_prev_re = lp_cur_re;
        lp_prev_im = lp_cur_im;
        send_symbol(61 + p, 0, 1, 1'b0, BASE_EXP, 2000.0, 0);
        ratio = expected_ratio();
        if (ratio < 32768) fail($sformatf("noise pair ratio %0d, not at least 1/2", ratio));
      end
      if (trk_freq_word != f0 || trk_rate_word != r0 || trk_phase_word != p0)
        fail("a pair of noise alone moved the words");
      checks++;
    end

    // a count of 0 turns the check off, however low the threshold
    cfg_acq[32*DLN_A_MER_CTRL+:32] = 32'h0000_0000;
    start_loss = losses;
    for (int p = 0; p < 3; p++) send_symbol(40 + p, 0, 1, 1'b0, BASE_EXP, 15.0, 0);
    if (losses != start_loss) fail("loss of lock with the count at 0");
    cfg_acq[32*DLN_A_MER_CTRL+:32] = '0;

    // WARM PAIRS
    // 32K, 45 ppm left in the rate word: 1.49 samples of drift per symbol spread the phase inside each
    // quarter, so the quarter ratio is above a 15 dB threshold. Warm pairs still move the rate word by
    // the rate rule and leave the frequency and phase words and the loss count; the same pairs after
    // the warm frames move nothing and end tracking after MER_CTRL[31:24] pairs.
    for (int warm = 1; warm >= 0; warm--) begin
      int rate_moves = 0;
      int high = 0;
      loop_setup(15, 256, 27841, 400);
      cfg_acq[32*DLN_A_TRK+:32] = LOOP_GAINS;
      cfg_acq[32*DLN_A_MER_CTRL+:32] = (32'd4 << 24) | (32'd2072 << 8);
      lp_warm = warm;
      sync_tracking = 1'b0;
      @(negedge clk);
      sync_tracking = 1'b1;
      start_loss = losses;
      send_symbol(70, 0, 1, 1'b0, BASE_EXP, 2.0, 0);
      for (int p = 0; p < 6; p++) begin
        logic [31:0] f0 = trk_freq_word;
        logic [23:0] r0 = trk_rate_word;
        logic [15:0] p0 = trk_phase_word;
        real theta, slope, exp_r;
        lp_prev_re = lp_cur_re;
        lp_prev_im = lp_cur_im;
        lp_phase += 0.02;
        lp_tau += 1.49;
        send_symbol(71 + p, 0, 1, 1'b0, BASE_EXP, 2.0, 0);
        expected_angles(theta, slope);
        if (expected_quarter_ratio() > 2072) high++;
        // Kpr = 1, Kir = 0
        exp_r = -slope * TWO32 / 32768.0 / 2.0;
        if (trk_freq_word != f0 || trk_phase_word != p0)
          fail($sformatf("%s pair %0d held back by its quarter ratio moved the frequency or phase word",
                         warm ? "warm" : "output", p));
        if (warm && rabs(real'($signed(24'(trk_rate_word - r0))) - exp_r) > 12.0 * 2.0) begin
          fail($sformatf("warm pair %0d: rate step %0d, expected %0.1f", p, $signed(24'(trk_rate_word - r0)),
                         exp_r));
        end
        if (trk_rate_word != r0) rate_moves++;
        if (warm && losses != start_loss) fail($sformatf("loss of lock after %0d warm pairs", p + 1));
        if (!warm && losses != start_loss + ((p >= 3) ? 1 : 0))
          fail($sformatf("%0d losses after %0d output pairs above the threshold", losses - start_loss, p + 1));
      end
      if (high != 6) fail($sformatf("%0d of 6 pairs above the quarter threshold", high));
      if (warm && rate_moves != 6) fail($sformatf("rate word moved on %0d of 6 warm pairs", rate_moves));
      if (!warm && rate_moves != 0) fail($sformatf("rate word moved on %0d held-back output pairs", rate_moves));
      $display("%s pairs at 1.49 samples a symbol: %0d of 6 above the quarter threshold, rate moved on %0d",
               warm ? "warm" : "output", high, rate_moves);
      checks++;
    end
    // warm pairs below the threshold move every word, and none of them counts towards the loss
    begin
      logic [31:0] f0;
      logic [23:0] r0;
      logic [15:0] p0;
      loop_setup(11, 512, 1705, 64);
      cfg_acq[32*DLN_A_TRK+:32] = LOOP_GAINS;
      cfg_acq[32*DLN_A_MER_CTRL+:32] = (32'd1 << 24) | (32'd2072 << 8);
      lp_warm = 1'b1;
      sync_tracking = 1'b0;
      @(negedge clk);
      sync_tracking = 1'b1;
      start_loss = losses;
      send_symbol(80, 0, 1, 1'b0, BASE_EXP, 2.0, 0);
      f0 = trk_freq_word;
      r0 = trk_rate_word;
      p0 = trk_phase_word;
      for (int p = 0; p < 3; p++) begin
        lp_prev_re = lp_cur_re;
        lp_prev_im = lp_cur_im;
        lp_phase += 0.05;
        lp_tau += 0.1;
        send_symbol(81 + p, 0, 1, 1'b0, BASE_EXP, 2.0, 0);
        if (expected_quarter_ratio() > 2072) fail("warm pair of low noise above the quarter threshold");
      end
      if (trk_freq_word == f0 || trk_rate_word == r0 || trk_phase_word == p0)
        fail("warm pairs below the threshold left a word");
      // a warm pair of noise alone, with a loss count of one, does not end tracking
      lp_prev_re = lp_cur_re;
      lp_prev_im = lp_cur_im;
      send_symbol(84, 0, 1, 1'b0, BASE_EXP, 2000.0, 0);
      if (expected_quarter_ratio() <= 2072) fail("warm pair of noise below the quarter threshold");
      if (losses != start_loss) fail("loss of lock from warm pairs");
      lp_warm = 1'b0;
      checks++;
    end
    cfg_acq[32*DLN_A_MER_CTRL+:32] = '0;

    // CLOSED LOOPS
    // residuals at the edges of the pull-in ranges
    closed_loop(10, 256, 853, 48, 0.35, -50.0, 0.0, 5, 6.0, fe, re, fm);
    if (fe > 0.002 || re > 2.0) fail("1K loops missed the accuracy");
    closed_loop(11, 64, 1705, 64, -0.3, 50.0, 0.001, 5, 6.0, fe, re, fm);
    if (fe > 0.006 || re > 2.0) fail("2K loops missed the accuracy under drift");
    closed_loop(15, 256, 27841, 400, -0.35, 50.0, 0.0, 5, 6.0, fe, re, fm);
    if (fe > 0.002 || re > 2.0) fail("32K loops missed the accuracy");
    closed_loop(13, 2048, 6817, 160, 0.35, 45.0, 0.0, 5, 6.0, fe, re, fm);
    if (fe > 0.002 || re > 2.0) fail("8K loops missed the accuracy");
    // no standing offset once settled: truncating gains would leave about
    // 2^(Kif-1) word units, and a quarter of that is allowed
    closed_loop(13, 2048, 6817, 160, 0.01, 0.0, 0.0, 8, 6.0, fe, re, fm);
    if (rabs(fm) > 8.0 * 8192.0 / TWO32)
      fail($sformatf("8K loops settled %0.6f carrier off on average, %0.6f allowed", fm, 8.0 * 8192.0 / TWO32));
    checks++;

    // loops off: words stay
    begin
      logic [31:0] f0 = trk_freq_word;
      logic [23:0] r0 = trk_rate_word;
      logic [15:0] p0 = trk_phase_word;
      cfg_acq[32*DLN_A_TRK+:32] = LOOP_GAINS & ~(32'd1 << 9);
      lp_phase += 0.1;
      send_symbol(18, 0, 1, 1'b0, BASE_EXP, 6.0, 0);
      if (trk_freq_word != f0 || trk_rate_word != r0 || trk_phase_word != p0)
        fail("words moved with the loops off");
    end

    // back to the state of the word tests
    cfg_acq[32*DLN_A_TRK+:32] = '0;
    sync_tracking = 1'b0;
    sync_state = DLN_ST_SYNC;
    @(negedge clk);
    sw_rst = 1'b1;
    model_freq = '0;
    model_rate = '0;
    @(negedge clk);
    sw_rst = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // MAIN
  initial begin
    int off;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    check_words("reset");

    word_rules();

    // search disabled: done at once
    begin
      int start_done;
      start_done = done_count;
      cfg_acq[32*DLN_A_TRK+:32] = 32'd12;
      @(negedge clk);
      sync_state = DLN_ST_OFFSET;
      repeat (3) @(negedge clk);
      if (done_count != start_done + 1) fail("disabled search did not finish at once");
      if (trk_search_active) fail("disabled search became active");
      check_words("disabled search");
      sync_state = DLN_ST_TRACK;
      repeat (3) @(negedge clk);
      sync_state = DLN_ST_SYNC;
    end

    // the guard fraction's clock term
    for (int order = 0; order < 4; order++) clock_term_case(order);

    // searches at several sizes, offsets at and inside the range
    run_search(10, 853, 40, 12, $urandom_range(24, 0) - 12, -1);
    run_search(10, 853, 60, 32, 32, -1);
    run_search(11, 1705, 60, 32, -32, -1);
    run_search(12, 3409, 90, 20, $urandom_range(40, 0) - 20, -1);
    run_search(13, 6817, 180, 32, $urandom_range(64, 0) - 32, 700);
    run_search(14, 13633, 400, 32, $urandom_range(64, 0) - 32, -1);
    run_search(15, 27841, 2048, 32, $urandom_range(64, 0) - 32, -1);
    // low edge: candidates below the first bin are read as zero, never outside the buffer
    run_search(11, -1700, 60, 32, $urandom_range(20, 0), -1);
    word_rules();

    // lists that give the search no pair: 20 pilots 340 carriers apart at 8K, one entry, none; a
    // list whose only neighbours are exactly N / 32 apart still gives a result
    no_pair_search(13, 6817, 100, 340, 20, 1'b0);
    no_pair_search(13, 6817, 3000, 340, 1, 1'b0);
    no_pair_search(10, 853, 0, 0, 0, 1'b0);
    no_pair_search(13, 6817, 100, 256, 2, 1'b1);
    no_pair_search(10, 853, 10, 33, 25, 1'b0);

    // twelve-tap channel: offsets across the range, windows without and with a backoff
    begin
      int offsets_1k[8] = '{-32, -19, -6, 0, 6, 13, 27, 32};
      foreach (offsets_1k[i]) run_search(10, 853, 57, 32, offsets_1k[i], -1, 1'b1, (i % 2) ? 36 : 4);
      for (int i = 0; i < 4; i++) begin
        run_search(10, 853, 39, 32, $urandom_range(64, 0) - 32, -1, 1'b1, (i == 3) ? 31 : 36);
      end
      for (int i = 0; i < 4; i++) begin
        off = (i == 0) ? -32 : (i == 1) ? 32 : $urandom_range(64, 0) - 32;
        run_search(13, 6817, 284, 32, off, -1, 1'b1, (i % 2) ? 100 : 36);
      end
      for (int i = 0; i < 3; i++) begin
        off = (i == 0) ? 32 : $urandom_range(64, 0) - 32;
        run_search(15, 27841, 1160, 32, off, -1, 1'b1, (i % 2) ? 288 : 64);
      end
    end

    // leaving OFFSET in mid-search releases the buffer and reports nothing, in either cycle
    // of a table read
    for (int lag = 0; lag < 2; lag++) begin
      int start_done;
      start_done = done_count;
      build_symbol(12, 3409, 3409, 90, 3, 0.0);
      cfg_acq[32*DLN_A_TRK+:32] = 32'd32 | (32'd1 << 8);
      feed_log2 = 12;
      hold_limit = 5 << 12;
      @(negedge clk);
      sync_state   = DLN_ST_OFFSET;
      feed_buffers = 1'b1;
      repeat (3000 + lag) @(negedge clk);
      sync_state = DLN_ST_SYNC;
      repeat (10) @(negedge clk);
      feed_buffers = 1'b0;
      repeat (40) @(negedge clk);
      if (trk_search_active) fail("search active after the state left OFFSET");
      if (fft_work_valid) fail("buffer not released after the state left OFFSET");
      if (done_count != start_done) fail("search reported after the state left OFFSET");
      check_words("cancel");
    end

    // reset in mid-search: words and search state clear, the next search works
    begin
      logic [12:0] port_at_fall;
      build_symbol(12, 343, 3409, 90, 5, 0.0);
      cfg_acq[32*DLN_A_TRK+:32] = 32'd32 | (32'd1 << 8);
      feed_log2 = 12;
      hold_limit = 5 << 12;
      @(negedge clk);
      sync_state   = DLN_ST_OFFSET;
      feed_buffers = 1'b1;
      repeat (2500) @(negedge clk);
      // The outputs that reach pmap's CP table RAM hold from the fall of rst_n to the next
      // edge, so rst_n falls half a cycle before an edge while a table read is issued.
      for (int t = 0; t < 100 && !(trk_search_active && trk_cp_en); t++) @(negedge clk);
      if (!(trk_search_active && trk_cp_en)) fail("no table read of the search to cut");
      port_at_fall = {trk_search_active, trk_cp_en, trk_cp_addr};
      rst_n = 1'b0;
      feed_buffers = 1'b0;
      sync_state = DLN_ST_SYNC;
      model_freq = '0;
      model_rate = '0;
      #1;
      if ({trk_search_active, trk_cp_en, trk_cp_addr} !== port_at_fall) begin
        fail($sformatf("table port moved before the edge after rst_n fell: %h, was %h",
                       {trk_search_active, trk_cp_en, trk_cp_addr}, port_at_fall));
      end
      if (trk_rd_en) fail("cell read active in reset");
      @(posedge clk);
      #1;
      if (trk_search_active || trk_rd_en || trk_cp_en || trk_work_done) begin
        fail("search outputs active in reset");
      end
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      check_words("reset in mid-search");
      repeat (30) @(negedge clk);
    end
    run_search(10, 853, 30, 16, $urandom_range(32, 0) - 16, -1);

    // software reset in mid-search: words and search state clear, the next search works
    begin
      build_symbol(12, 343, 3409, 90, 5, 0.0);
      cfg_acq[32*DLN_A_TRK+:32] = 32'd32 | (32'd1 << 8);
      feed_log2 = 12;
      hold_limit = 5 << 12;
      @(negedge clk);
      sync_state   = DLN_ST_OFFSET;
      feed_buffers = 1'b1;
      repeat (2500) @(negedge clk);
      sw_rst = 1'b1;
      feed_buffers = 1'b0;
      sync_state = DLN_ST_SYNC;
      model_freq = '0;
      model_rate = '0;
      @(negedge clk);
      sw_rst = 1'b0;
      #1;
      if (trk_search_active || trk_rd_en || trk_cp_en || trk_work_done) begin
        fail("search outputs active after the software reset");
      end
      check_words("software reset in mid-search");
      repeat (30) @(negedge clk);
    end
    run_search(10, 853, 30, 16, $urandom_range(32, 0) - 16, -1);

    // tracking loops and MER on pilot taps with known offsets
    loop_tests();

    // software reset clears the words, and estimates in the first cycle after it add to 0
    pulse_estimates(1, 1, 1, 1, 1);
    @(negedge clk);
    sw_rst = 1'b1;
    model_freq = '0;
    model_rate = '0;
    fork
      begin
        @(negedge clk);
        sw_rst = 1'b0;
        #1;
        if (trk_freq_word !== '0 || trk_rate_word !== '0) begin
          fail($sformatf("software reset: words %h and %h", trk_freq_word, trk_rate_word));
        end
        checks++;
      end
      pulse_estimates(1, 1, 1, 1, 1);
    join

    if (bad_reads != 0) fail($sformatf("%0d cell reads outside an owned buffer", bad_reads));
    $display("word checks %0d, cell reads %0d, buffers %0d released, %0d taken back", checks,
             reads, buffers_released, buffers_taken);
    if (checks < 100 || reads < 10000) fail("too little checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
