`timescale 1ns / 1ps

module tb_trk;

  parameter int FFT_MAX_LOG2 = 15;

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam int WATCHDOG = 4_000_000;
  localparam real PI = 3.14159265358979;
  localparam int PILOT_AMP = 560;
  localparam int DATA_AMP = 400;
  localparam int NOISE_AMP = 40;

  // DUT SIGNALS
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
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
  logic [DLN_DESC_W-1:0] ch_tap_desc = '0;
  logic [          31:0] trk_freq_word;
  logic [          15:0] trk_phase_word;
  logic [          23:0] trk_rate_word;
  logic                  trk_search_done;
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
      .trk_freq_word    (trk_freq_word),
      .trk_phase_word   (trk_phase_word),
      .trk_rate_word    (trk_rate_word),
      .trk_search_done  (trk_search_done),
      .trk_int_offset   (trk_int_offset)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int checks = 0;
  logic [31:0] model_freq = '0;
  logic [23:0] model_rate = '0;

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
    if (trk_phase_word !== 16'd0) fail($sformatf("%s: phase word moved", where));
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

  // CP list, symbol with its spectrum moved by offset bins, and the bank registers
  task automatic build_symbol(input int log2n, input int k0, input int c, input int cp_count,
                              input int offset, input real delay);
    int n = 1 << log2n;
    bit taken[int];
    int list[$];
    real phase0 = 2.0 * PI * real'($urandom_range(999, 0)) / 1000.0;
    bit pn = $urandom_range(1, 0);
    logic [DLN_SYM_W-1:0] w;
    for (int b = 0; b < (1 << 15); b++) buffer[b] = 24'hFFFFFF;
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

  // one integer search from the OFFSET state
  task automatic run_search(input int log2n, input int c, input int cp_count, input int range,
                            input int offset, input int take_early);
    int n = 1 << log2n;
    int k0 = (c < 0) ? 4 : (n - c) / 2;
    int start_done = done_count;
    int start_released = buffers_released;
    int t = 0;
    if (log2n > FFT_MAX_LOG2 || cp_count > DLN_CP_MAX) return;
    // a negative carrier count asks for the spectrum at the low edge of the buffer
    if (c < 0) c = -c;
    build_symbol(log2n, k0, c, cp_count, offset, real'($urandom_range(20, 0)) / 10.0);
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
    $display("%0dK, %0d CPs, range %0d: offset %0d found %0d in %0d cycles, %0d buffers", n / 1024,
             cp_count, range, offset, $signed(trk_int_offset), t,
             buffers_released - start_released + ((take_early >= 0) ? 1 : 0));
    sync_state = DLN_ST_TRACK;
    sync_tracking = 1'b1;
    repeat (30) @(negedge clk);
    sync_tracking = 1'b0;
    sync_state = DLN_ST_SYNC;
    repeat (5) @(negedge clk);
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

    // leaving OFFSET in mid-search releases the buffer and reports nothing
    begin
      int start_done;
      start_done = done_count;
      build_symbol(12, 3409, 3409, 90, 3, 0.0);
      cfg_acq[32*DLN_A_TRK+:32] = 32'd32 | (32'd1 << 8);
      feed_log2 = 12;
      hold_limit = 5 << 12;
      @(negedge clk);
      sync_state   = DLN_ST_OFFSET;
      feed_buffers = 1'b1;
      repeat (3000) @(negedge clk);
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
      build_symbol(12, 343, 3409, 90, 5, 0.0);
      cfg_acq[32*DLN_A_TRK+:32] = 32'd32 | (32'd1 << 8);
      feed_log2 = 12;
      hold_limit = 5 << 12;
      @(negedge clk);
      sync_state   = DLN_ST_OFFSET;
      feed_buffers = 1'b1;
      repeat (2500) @(negedge clk);
      rst_n = 1'b0;
      feed_buffers = 1'b0;
      sync_state = DLN_ST_SYNC;
      model_freq = '0;
      model_rate = '0;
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

    // previous-symbol tap store: every tap of the last symbol in arrival order
    for (int sym = 0; sym < 2; sym++) begin
      int taps;
      logic [23:0] est[$];
      logic [DLN_DESC_W-1:0] desc;
      int kept;
      taps = $urandom_range(60, 20) + sym * DLN_CP_MAX;
      desc = $urandom();
      est.delete();
      for (int i = 0; i < taps; i++) begin
        @(negedge clk);
        ch_tap_valid = 1'b1;
        ch_tap_first = (i == 0);
        ch_tap_last = (i == taps - 1);
        ch_tap_carrier = 15'(3 * i);
        ch_tap_est = $urandom();
        ch_tap_desc = desc;
        est.push_back(ch_tap_est);
        @(negedge clk);
        ch_tap_valid = 1'b0;
      end
      @(negedge clk);
      kept = (taps < DLN_CP_MAX) ? taps : DLN_CP_MAX;
      if (dut.tap_count_q != kept)
        fail($sformatf("tap count %0d, expected %0d", dut.tap_count_q, kept));
      if (dut.tap_desc_q != desc) fail("tap descriptor not kept");
      for (int i = 0; i < kept; i++) begin
        if (dut.u_tap_store.u_model.ram_mem_q[i] !== est[i]) begin
          fail($sformatf(
               "tap %0d stored %h, expected %h", i, dut.u_tap_store.u_model.ram_mem_q[i], est[i]));
        end
      end
      checks++;
    end

    // software reset clears the words
    pulse_estimates(1, 1, 1, 1, 1);
    @(negedge clk);
    sw_rst = 1'b1;
    model_freq = '0;
    model_rate = '0;
    @(negedge clk);
    sw_rst = 1'b0;
    @(negedge clk);
    check_words("software reset");
    pulse_estimates(1, 1, 1, 1, 1);

    if (bad_reads != 0) fail($sformatf("%0d cell reads outside an owned buffer", bad_reads));
    $display("word checks %0d, cell reads %0d, buffers %0d released, %0d taken back", checks,
             reads, buffers_released, buffers_taken);
    if (checks < 100 || reads < 10000) fail("too little checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
