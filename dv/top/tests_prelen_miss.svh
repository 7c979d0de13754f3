  // PREAMBLES MISSED IN TRACKING
  localparam int MISS_LEAD = 4500;  // sample index of the first preamble
  localparam int MISS_POLL = 256;  // cycles between register polls
  localparam int MISS_CONFIRM = 2048 + 640;  // preamble length and detection latency
  localparam int MISS_ENABLE_SAMPLE = 323;  // input samples of the bring-up before ENABLE

  // every decode seen through PRE_INDEX, with SIG_RESULT and SIG_OFFSET read right after it
  int miss_pos[$];
  int unsigned miss_result[$], miss_offset[$];
  // FREQ_WORD at every poll, with the input count by which it was read
  int miss_word_sent[$];
  int unsigned miss_word[$];
  // every step of CNT_PRE_MISS, CNT_WEAK and CNT_PRE_BUSY, with the input count by which it was read
  localparam int MISS_COUNTERS = 3;
  int miss_counter_addr[MISS_COUNTERS] = '{A_CNT_PRE_MISS, A_CNT_WEAK, A_CNT_PRE_BUSY};
  string miss_counter_name[MISS_COUNTERS] = '{"CNT_PRE_MISS", "CNT_WEAK", "CNT_PRE_BUSY"};
  int miss_step_sent[$];
  int miss_step_counter[$];
  int unsigned miss_step_value[$];

  task automatic miss_watch();
    int unsigned last_index = 0, idx, res, off, count, word;
    int unsigned last_count[MISS_COUNTERS] = '{default: 0};
    forever begin
      repeat (MISS_POLL) @(negedge clk);
      if (env.done) break;
      env.apb.read(A_FREQ_WORD, word);
      miss_word_sent.push_back(env.drv.sent);
      miss_word.push_back(word);
      env.apb.read(A_PRE_INDEX, idx);
      if (idx != last_index) begin
        last_index = idx;
        env.apb.read(A_SIG_RESULT, res);
        env.apb.read(A_SIG_OFFSET, off);
        miss_pos.push_back(int'(idx) + env.mon.index_base + int'(env.mon.fe_lag));
        miss_result.push_back(res);
        miss_offset.push_back(off);
      end
      for (int k = 0; k < MISS_COUNTERS; k++) begin
        env.apb.read(miss_counter_addr[k], count);
        if (count != last_count[k]) begin
          last_count[k] = count;
          miss_step_sent.push_back(env.drv.sent);
          miss_step_counter.push_back(k);
          miss_step_value.push_back(count);
        end
      end
    end
  endtask

  // 1K or 2K, GI 1/128, six symbols a frame, flat channel with no offset, PRE_LEN written with the core
  // disabled and PRE_THR at reset. The first preamble starts at sample index MISS_LEAD, after noise or, with
  // +SILENCE, after zeros. +PRE_LC gives Lc (Lb is the rest of 1,024), +SNR the SNR, and +DECODED_PERCENT the
  // share of the preambles after the first that must decode strong with the signature and size sent.
  task automatic t_prelen_miss(int lg);
    dln_cfg c = flat_cfg(lg);
    dln_cfg list[$] = '{c};
    int lc = 112, snr = 30, percent = 100;
    bit silence = $test$plusargs("SILENCE");
    int idle, lead, due = 0, decoded = 0, missed = 0;
    string first_miss = "";
    c.gi_frac = 32;
    c.nsym = 6;
    c.np2 = 1;
    void'($value$plusargs("SNR=%d", snr));
    void'($value$plusargs("DECODED_PERCENT=%d", percent));
    c.snr_db = snr;
    env.setup(list, 1);
    lc = split_from_plusarg(lc);
    env.mer_margin = 0.5;

    idle = MISS_LEAD + MISS_ENABLE_SAMPLE;
    env.tx.add_idle(idle);
    if (silence) begin
      env.silent_lo.push_back(0);
      env.silent_hi.push_back(idle);
    end
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    run_plan();
    fork
      miss_watch();
    join_none

    lead = env.mon.frame_rx_start[0] - env.mon.index_base;
    $display("prelen miss: 2^%0d, Lc %0d, Lb %0d, %0d dB, frames of %0d samples, first preamble at sample index %0d after %s",
             lg, lc, 1024 - lc, snr, 2048 + c.nsym * (c.n + c.g), lead, silence ? "silence" : "noise");
    tb_check(lead >= MISS_LEAD - 64 && lead <= MISS_LEAD + 64, $sformatf(
             "test design: the first preamble at sample index %0d, not %0d", lead, MISS_LEAD));
    env.wait_done();

    // every preamble whose decode is due before the input ends
    foreach (env.mon.frame_rx_start[f]) begin
      int p = env.mon.frame_rx_start[f];
      int index = p - env.mon.index_base;
      bit good = 0, tracking = 0;
      string got = "no decode within 32 samples of its start";
      if (p + env.mon.decode_end_max(f) + 200 > env.drv.sent) continue;
      foreach (miss_pos[i]) begin
        int unsigned res = miss_result[i], off = miss_offset[i];
        logic signed [6:0] integer_offset = off[6:0];
        bit offset_good = 0;
        string expected = "";
        if (miss_pos[i] < p - 32 || miss_pos[i] > p + 32) continue;

        // The channel has no offset, so the decode must find the whole preamble carriers that the word leaves.
        // Any word that the preamble may have been received with counts: the last one read before it and every
        // one read during it.
        foreach (miss_word_sent[k]) begin
          bit latest = (k + 1 < miss_word_sent.size()) ? (miss_word_sent[k+1] > p) : 1;
          int expected_offset = int'(-$signed(miss_word[k]) / 4194304.0);
          if (miss_word_sent[k] > p + 2048 || !(latest || miss_word_sent[k] >= p)) continue;
          expected = $sformatf("%s %0d", expected, expected_offset);
          if (integer_offset == expected_offset) offset_good = 1;
        end
        got = $sformatf("decode at input sample %0d, S1 %0d S2 %0d d1 %0d d2 %0d, strong %0d, size valid %0d log2 %0d, offset %0d (expected%s)",
                        miss_pos[i], res[2:0], res[7:4], res[14:8], res[24:16], off[20], off[21], off[19:16],
                        integer_offset, expected);
        if (off[20] && off[21] && off[19:16] == c.fft_log2 && res[2:0] == c.s1_index && res[7:4] == c.s2_index &&
            offset_good)
          good = 1;
      end

      // A missing preamble steps CNT_PRE_MISS after its window's deadline, a weak or busy one steps its counter
      // after its start. A step is taken for the latest frame that it can follow.
      foreach (miss_step_sent[i]) begin
        int after = (miss_step_counter[i] == 0) ? MISS_CONFIRM : 2048;
        int next = (f + 1 < env.mon.frame_rx_start.size()) ? env.mon.frame_rx_start[f+1] : 32'h7FFF_FFFF;
        if (miss_step_sent[i] >= p + after && miss_step_sent[i] < next + after)
          got = $sformatf("%s, %s %0d by input sample %0d", got, miss_counter_name[miss_step_counter[i]],
                          miss_step_value[i], miss_step_sent[i]);
      end
      foreach (env.mon.track_in_hi[i]) if (env.mon.track_in_hi[i] < p) tracking = 1;
      $display("prelen miss: frame %0d preamble at input sample %0d (sample index %0d)%s: %s", f, p, index,
               tracking ? " in TRACK" : "", good ? "decoded" : got);
      if (!good) missed++;
      if (f == 0) continue;
      due++;
      if (good) decoded++;
      else if (first_miss == "")
        first_miss = $sformatf("frame %0d at input sample %0d (sample index %0d)%s: %s", f, p, index,
                               tracking ? " in TRACK" : "", got);
      if (percent >= 100)
        tb_check(good, $sformatf("Lc %0d at %0d dB: the preamble of frame %0d sent at sample index %0d%s was not decoded: %s",
                                 lc, snr, f, index, tracking ? " in TRACK" : "", got), "preamble");
    end
    $display("prelen miss: %0d of %0d preambles after the first decoded (%0.1f %%), %0d %% needed", decoded, due,
             (due > 0) ? 100.0 * decoded / due : 0.0, percent);
    tb_check(due > 0 && (percent >= 100 || decoded * 100 >= percent * due), $sformatf(
             "Lc %0d at %0d dB: %0d of %0d preambles after the first decoded, %0d %% needed; first miss %s", lc, snr,
             decoded, due, percent, first_miss), "preamble");
    tb_check(env.mon.track_start_sent.size() > 0, $sformatf("Lc %0d: TRACK never reached (state history%s)", lc,
                                                           env.mon.history), "state");

    // Below 100 %, a preamble that is not decoded is counted once, as weak, busy or missing.
    if (percent < 100) begin
      env.weak_max = missed;
      env.busy_max = missed;
      env.pre_miss_extra = missed;
    end
  endtask
