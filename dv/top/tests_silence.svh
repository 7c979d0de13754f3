  // SILENCE IN PLACE OF A PREAMBLE
  localparam int SILENCE_FRAME = 5;  // the first frame start in TRACK
  localparam int SILENCE_FRAMES = 10;

  // 1K, GI 1/128, six symbols a frame, flat channel at 30 dB, and frame SILENCE_FRAME sent with 2,048 zeros
  // in place of its preamble. PRE_LEN is written with the core disabled, at its reset split unless +PRE_LC
  // gives Lc. +QUIET also zeroes the input over those samples, noise included.
  // No preamble may be reported on the symbols after the silence. The frame start is confirmed without one,
  // with CNT_PRE_MISS, and every symbol of that frame and of the frames after it is output, with no drop and
  // no weak decode.
  task automatic t_silence_pre();
    dln_cfg c = out_cfg();
    dln_cfg list[$] = '{c};
    int miss = SILENCE_FRAME;
    int lc = 542;
    int lo, hi, first, frames_lo, frames_hi, miss_lo, miss_hi, late = 0;
    int unsigned status, drop_sym, drop_cell, mismatch, pre_miss, lock_lost, weak_count;
    bit quiet = $test$plusargs("QUIET");
    string noise = "on";
    void'($value$plusargs("PRE_LC=%d", lc));
    if (lc < 64 || lc > 960) $fatal(1, "PRE_LC %0d leaves a part shorter than 64 samples", lc);
    c.gi_frac = 32;
    env.setup(list, 1);
    env.fw.pre_lc = lc;
    env.tx.pre_lc = lc;
    env.tx.add_idle(700);
    add_frames(c, SILENCE_FRAMES);
    env.tx.add_frame(c, -1, 1);

    lo = env.tx.frame_start[miss];
    hi = lo + 2048;
    for (int n = lo; n < hi; n++) begin
      env.tx.s_re[n] = 0.0;
      env.tx.s_im[n] = 0.0;
    end
    if (quiet) begin
      noise = "off";
      env.silent_lo.push_back(lo);
      env.silent_hi.push_back(hi);
    end
    env.pre_absent[miss] = 1;
    run_plan();
    $display("silence: Lc %0d, Lb %0d, frame %0d from input sample %0d with %0d zeros (noise %s), frames %0d and %0d from %0d and %0d",
             lc, 1024 - lc, miss, env.mon.frame_rx_start[miss], hi - lo, noise, miss - 1, miss + 1,
             env.mon.frame_rx_start[miss-1], env.mon.frame_rx_start[miss+1]);
    env.wait_done();

    // no decode on the symbols after the silence
    foreach (env.mon.pre_pos[i]) begin
      int d = env.mon.pre_pos[i] - env.mon.frame_rx_start[miss];
      if (d > 32 && env.mon.pre_pos[i] < env.mon.frame_rx_start[miss+1] - 32) begin
        late++;
        $display("silence: preamble reported at input sample %0d, %0d samples after the silence began", env.mon.pre_pos[i], d);
      end
    end
    tb_check(late == 0, $sformatf("silence: %0d preambles reported between frame %0d and frame %0d", late, miss, miss + 1),
             "state");

    env.expected_frames(frames_lo, frames_hi, miss_lo, miss_hi);
    tb_check(miss_lo == 1, $sformatf("silence: frame %0d was not surely in TRACK (%0d to %0d misses)", miss, miss_lo,
                                     miss_hi));
    tb_check(env.mon.in_track && env.mon.track_out_lo.size() == 0, "silence: tracking did not hold to the end");
    first = bank_first_frame();
    tb_check(first <= miss, $sformatf("silence: output starts at frame %0d, after frame %0d", first, miss));
    tb_check(out_frames_whole("silence", first, env.tx.frame_cfg.size() - 2) == 0, "silence: symbols not output");

    out_counters(status, drop_sym, drop_cell, mismatch);
    env.apb.read(A_CNT_PRE_MISS, pre_miss);
    env.apb.read(A_CNT_LOCK_LOST, lock_lost);
    env.apb.read(A_CNT_WEAK, weak_count);
    $display("silence: output from frame %0d, CNT_PRE_MISS %0d CNT_WEAK %0d CNT_LOCK_LOST %0d CNT_DROP_SYM %0d CNT_DROP_CELL %0d IRQ_STATUS 0x%03x",
             first, pre_miss, weak_count, lock_lost, drop_sym, drop_cell, status);
    tb_check(pre_miss == 1 && lock_lost == 0 && !status[IRQ_LOCK_LOST], $sformatf(
             "silence: CNT_PRE_MISS %0d CNT_LOCK_LOST %0d LOCK_LOST %0d, expected 1, 0, 0", pre_miss, lock_lost,
             status[IRQ_LOCK_LOST]), "counter");
    tb_check(weak_count == 0, $sformatf("silence: CNT_WEAK %0d, expected 0", weak_count), "counter");
    tb_check(drop_sym == 0 && drop_cell == 0 && !status[IRQ_OUT_DROP] && mismatch == 0, $sformatf(
             "silence: CNT_DROP_SYM %0d CNT_DROP_CELL %0d CNT_MISMATCH %0d IRQ_STATUS 0x%03x, expected no drop",
             drop_sym, drop_cell, mismatch, status), "counter");
  endtask
