  // PREAMBLE SPLIT AFTER SILENCE AND AT LOW SNR
  localparam int GAP_FRAME = 5;  // a silent gap comes before this frame
  localparam int SPLIT_POLL = 256;  // cycles between PRE_INDEX reads

  // Every decode seen through PRE_INDEX, with SIG_RESULT and SIG_OFFSET read right after it, and FREQ_WORD
  // as read one poll earlier. The loops are off, so the word moves only at acquisition steps. While the word
  // is within half a preamble carrier of 0 or of the channel's offset, the integer offset of a decode must be
  // what the word leaves; a word off by whole carriers fails the words check, and the search range decides.
  int split_pos[$];
  int unsigned split_result[$], split_offset[$], split_word[$];

  task automatic split_watch();
    int unsigned last = 0, idx, res, off, word = 0, word_before;
    forever begin
      repeat (SPLIT_POLL) @(negedge clk);
      if (env.done) break;
      word_before = word;
      env.apb.read(A_FREQ_WORD, word);
      env.apb.read(A_PRE_INDEX, idx);
      if (idx == last) continue;
      last = idx;
      env.apb.read(A_SIG_RESULT, res);
      env.apb.read(A_SIG_OFFSET, off);
      split_pos.push_back(int'(idx) + env.mon.index_base + int'(env.mon.fe_lag));
      split_result.push_back(res);
      split_offset.push_back(off);
      split_word.push_back(word_before);
    end
  endtask

  // PRE_LEN written with the core disabled, PRE_THR at reset. +SILENCE=s puts s samples of zeros after ENABLE
  // before the first preamble, +GAP=s puts s samples of zeros between frames GAP_FRAME - 1 and GAP_FRAME once
  // the core tracks, and +SNR sets the SNR. Every preamble due before the input ends must decode strong with
  // the signature, size and offset sent, or +DECODED_PERCENT of them.
  task automatic t_split(int lg);
    dln_cfg c = (lg == 11) ? flat_cfg_2k() : flat_cfg(10);
    dln_cfg list[$] = '{c};
    int lc = 542, silence = 0, gap = 0, snr = 30, percent = 100;
    int lead, frame_len, gap_start = 0, due = 0, decoded = 0;
    int expected_seq[$];
    bit same;
    string first_miss = "";
    int unsigned cause;
    void'($value$plusargs("PRE_LC=%d", lc));
    void'($value$plusargs("SILENCE=%d", silence));
    void'($value$plusargs("GAP=%d", gap));
    void'($value$plusargs("SNR=%d", snr));
    void'($value$plusargs("DECODED_PERCENT=%d", percent));
    if (lc < 64 || lc > 960) $fatal(1, "PRE_LC %0d leaves a part shorter than 64 samples", lc);
    c.snr_db = snr;
    env.setup(list, 1);
    env.fw.pre_lc = lc;
    env.tx.pre_lc = lc;
    env.mer_margin = 0.5;
    frame_len = 2048 + c.nsym * (c.n + c.g);

    // the bring-up takes about 330 samples before ENABLE, silent too
    if (silence > 0) begin
      env.tx.add_idle(silence + 1500);
      env.silent_lo.push_back(0);
      env.silent_hi.push_back(silence + 1500);
    end else env.tx.add_idle(SPLIT_NOISE + 1500);

    // The core goes on expecting frames through the gap, confirms their starts without a preamble and outputs
    // their windows. The preamble after the gap is a timing miss, so its frame is never output.
    if (gap > 0) begin
      add_frames(c, GAP_FRAME);
      gap_start = env.tx.s_re.size();
      env.tx.add_idle(gap);
      env.silent_lo.push_back(gap_start);
      env.silent_hi.push_back(gap_start + gap);
      for (int e = gap_start; e < gap_start + gap - frame_len / 2; e += frame_len) env.phantom_start.push_back(e);
      env.pre_absent[GAP_FRAME] = 1;
      env.sb.restart_frame.push_back(GAP_FRAME);
      env.sb.silent_from.push_back(gap_start);
      env.sb.silent_to.push_back(gap_start + gap + 2 * frame_len);
      env.lock_lost_min = 1;
      env.lock_lost_max = 1;
    end
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    if (gap > 0) foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == GAP_FRAME) env.tx.syms[i].forbid = 1;
    run_plan();
    fork
      split_watch();
    join_none

    lead = env.mon.frame_rx_start[0] - env.mon.index_base;
    $display("split: Lc %0d, Lb %0d, %0d dB, first preamble %0d samples after ENABLE%s", lc, 1024 - lc, snr, lead,
             (silence > 0) ? " (silence before it)" : "");
    tb_check(lead >= ((silence > 0) ? silence : SPLIT_NOISE), $sformatf(
             "test design: the first preamble only %0d samples after ENABLE", lead));
    if (gap > 0) begin
      while (env.drv.sent < gap_start) @(negedge clk);
      tb_check(env.mon.in_track, $sformatf("Lc %0d: not in TRACK when the silent gap starts at input sample %0d (state history%s)",
                                           lc, gap_start, env.mon.history), "state");
    end
    env.wait_done();

    // every preamble whose decode is due before the input ends
    foreach (env.mon.frame_rx_start[f]) begin
      int p = env.mon.frame_rx_start[f];
      bit good = 0;
      string got = "no decode within 32 samples of its start";
      if (p + env.mon.decode_end_max(f) + 200 > env.drv.sent) continue;
      due++;
      foreach (split_pos[i]) begin
        int unsigned res = split_result[i], off = split_offset[i];
        logic signed [6:0] integer_offset = off[6:0];
        real word = $signed(split_word[i]) / 4194304.0;
        real residual = (c.cfo_int + c.cfo_frac_milli / 1000.0) * 1024.0 / c.n - word;
        int expected_offset = int'(residual);
        bit offset_known = rabs(word) < 0.5 || rabs(residual) < 0.5;
        if (split_pos[i] < p - 32 || split_pos[i] > p + 32) continue;
        got = $sformatf("decode at input sample %0d, S1 %0d S2 %0d d1 %0d d2 %0d, strong %0d, size valid %0d log2 %0d, offset %0d%s",
                        split_pos[i], res[2:0], res[7:4], res[14:8], res[24:16], off[20], off[21], off[19:16],
                        integer_offset, offset_known ? $sformatf(" (%0d expected)", expected_offset) :
                        " (not checked, FREQ_WORD off by whole carriers)");
        if (off[20] && off[21] && off[19:16] == c.fft_log2 && res[2:0] == c.s1_index && res[7:4] == c.s2_index &&
            (!offset_known || integer_offset == expected_offset))
          good = 1;
      end
      if (good) decoded++;
      else begin
        $display("split: preamble of frame %0d at input sample %0d: %s", f, p, got);
        if (first_miss == "") first_miss = $sformatf("frame %0d at input sample %0d: %s", f, p, got);
      end
    end
    $display("split: %0d of %0d preambles decoded with the signature, size and offset sent (%0.1f %%), %0d needed",
             decoded, due, 100.0 * decoded / due, percent);
    tb_check(due > 0 && decoded * 100 >= percent * due, $sformatf(
             "Lc %0d at %0d dB: %0d of %0d preambles decoded, %0d %% needed; first miss %s", lc, snr, decoded, due,
             percent, first_miss));

    // Below 100 %, a preamble that is not decoded is counted once, as weak, busy or missing.
    if (percent < 100) begin
      env.weak_max = due - decoded;
      env.busy_max = due - decoded;
      env.pre_miss_extra = due - decoded;
    end

    // state sequence, acquired again after the gap
    repeat ((gap > 0) ? 2 : 1) begin
      if (expected_seq.size() == 0) expected_seq.push_back(ST_SEARCH);
      for (int st = ST_GUARD; st <= ST_TRACK; st++) expected_seq.push_back(st);
    end
    same = (env.mon.state_seq.size() == expected_seq.size());
    foreach (expected_seq[i]) if (same && env.mon.state_seq[i] != expected_seq[i]) same = 0;
    tb_check(same && env.mon.in_track, $sformatf(
             "Lc %0d: state history%s, in TRACK at the end %0d", lc, env.mon.history, env.mon.in_track), "state");
    if (gap > 0) begin
      env.apb.read(A_LOCK_CAUSE, cause);
      tb_check(cause[2:0] == 1, $sformatf("LOCK_CAUSE %0d after the silent gap, expected 1 (timing miss)", cause[2:0]));
      $display("split: %0d symbols output from the silent gap", env.sb.silent_syms);
    end
    if (env.sb.first_seq >= 0)
      $display("split: Lc %0d, output from frame %0d l %0d to frame %0d l %0d", lc,
               env.tx.syms[env.sb.first_seq].frame, env.tx.syms[env.sb.first_seq].l,
               env.tx.syms[env.sb.last_seq].frame, env.tx.syms[env.sb.last_seq].l);
  endtask
