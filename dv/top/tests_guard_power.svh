  // GUARD VOTES BEHIND STRONG P2 SYMBOLS
  localparam int GUARD_POWER_LEAD = 4500;  // noise samples ahead of the first preamble
  localparam int GUARD_POWER_POLL = 128;  // cycles between STATE reads
  localparam int GUARD_POWER_REPORT = 64;  // samples from a plateau's end to its report, at most
  // Below 16K a distance across a preamble votes for the guard plus 2,048 samples, and with few symbols a frame
  // those votes can hold the adoption back by a frame or two.
  localparam int GUARD_POWER_SLACK_SMALL = 2;
  // INIT's size as the firmware model writes it. A decode of that size is no new size, so the correlator may
  // have run at it from ENABLE on.
  localparam int GUARD_POWER_INIT_LOG2 = 11;

  int guard_power_first;  // input sample of the first preamble

  function automatic int guard_power_shortest(int n);
    int w = 1 << 30;
    for (int i = 0; i < gi_count; i++) if ((GI_LIST[i] * n) / 4096 < w) w = (GI_LIST[i] * n) / 4096;
    return w;
  endfunction

  function automatic int guard_power_frame_start(dln_cfg c, int f);
    return guard_power_first + f * c.l_frame;
  endfunction

  // Plateau distances inside the frames from f_size on that end before frame f's decode. The correlator starts
  // at the size's decode, between start_lo and start_hi. With sure set, a plateau counts only when its guard
  // arrives a whole delay line after the latest start and its report lands before the earliest decode; without
  // it, whenever the shortest guard's window can see it and it ends before the latest decode.
  function automatic int guard_power_distances(dln_cfg c, int f_size, int start_lo, int start_hi, int f, bit sure);
    int w = guard_power_shortest(c.n);
    int p = guard_power_frame_start(c, f);
    int decode = p + (sure ? DECODE_END_MIN : env.mon.decode_end_max(0));
    int count = 0;
    for (int fr = f_size; fr < f; fr++)
      for (int l = 1; l < c.nsym; l++) begin
        int prev = guard_power_frame_start(c, fr) + 2048 + (l - 1) * (c.n + c.g) + c.g;
        int cur = prev + c.n + c.g;
        bit seen = sure ? (prev - c.g >= start_hi + c.n + GUARD_POWER_REPORT) : (prev - w >= start_lo);
        bit ended = sure ? (cur + c.n + GUARD_POWER_REPORT <= decode) : (cur + c.n <= decode);
        if (seen && ended) count++;
      end
    return count;
  endfunction

  // Decodes at which the guard may be adopted: from the first that can follow two estimates to the first that
  // surely does, with the slack of the smaller sizes on top
  function automatic void guard_power_due(dln_cfg c, int f_size, int start_lo, int start_hi, output int early,
                                          output int late);
    early = -1;
    late = -1;
    for (int f = f_size + 1; f <= f_size + 64; f++) begin
      if (early < 0 && guard_power_distances(c, f_size, start_lo, start_hi, f, 0) >= 2) early = f;
      if (late < 0 && guard_power_distances(c, f_size, start_lo, start_hi, f, 1) >= 2) late = f;
    end
    if (c.fft_log2 < 14) late += GUARD_POWER_SLACK_SMALL;
  endfunction

  // latest frame whose decode can have ended by input sample hi, or -1 if none can lie between lo and hi
  function automatic int guard_power_decoded(int lo, int hi);
    int f = -1;
    foreach (env.mon.frame_rx_start[i]) if (env.mon.frame_rx_start[i] + DECODE_END_MIN <= hi) f = i;
    if (f >= 0 && env.mon.frame_rx_start[f] + env.mon.decode_end_max(f) < lo) return -1;
    return f;
  endfunction

  // last echo of the bench's profiles, which holds a region open after its symbol ends
  function automatic int guard_power_spread(int channel);
    return (channel == CH_LONG_ECHO) ? 137 : (channel == CH_TWELVE) ? 49 : 0;
  endfunction

  // input sample at which symbol l of frame f ends, its plateau
  function automatic int guard_power_plateau(dln_cfg c, int f, int l);
    return guard_power_frame_start(c, f) + 2048 + (l + 1) * (c.n + c.g);
  endfunction

  // Size, guard list, P2 symbols and boosts from plusargs, or drawn from the seed with +DRAW:
  //   +LG=n  +GI_FRAC=g (x 4096)  +GI_COUNT=e  +NSYM=n  +NP2=n  +DP2=d  +P2_BOOST=b (thousandths)
  //   +BOOST_MIN=b +BOOST_MAX=b (the other boosts, thousandths)  +LOCK_COUNT=n  +SNR=dB  +FRAMES=n  +LEAD=n
  //   +SEARCH=0 (TRK.SEARCH_ENABLE clear, so that the lock goes straight to TRACK)
  //   +CHANNEL=c (1 long echo, 2 twelve taps; the guard must cover the echoes)
  //   +GUARD_FRAME=f +TRACK_FRAME=f (the frames of a filed case, checked against the controller's order too)
  // The guard must be adopted at a decode that the order allows, the symbol count at the next one, the lock on
  // the symbol peaks after it, and every cell of the frames after lock must be output right.
  task automatic t_guard_power();
    dln_cfg c = flat_cfg(13);
    dln_cfg list[$];
    bit draw = $test$plusargs("DRAW");
    int p2_milli = 2500, boost_min = 1200, boost_max = 2500, lead = GUARD_POWER_LEAD;
    int pin_guard = -1, pin_track = -1;
    int plan_frames, early, late, nominal_late;
    int f_size, f_guard, f_count, lock_first, lock_last;
    int plateaus[$];
    string what;

    c.gi_frac = FULL_GI_1_128;
    c.nsym = 2;
    c.np2 = 1;
    c.dp2 = 2;
    c.sync_lock_count = 2;
    if (draw) begin
      c.fft_log2 = env.rng.range(10, (BUILD_LOG2 < 14) ? BUILD_LOG2 : 14);
      c.gi_frac = env.rng.range(0, 1) ? FULL_GI_1_32 : FULL_GI_1_128;
      c.np2 = env.rng.range(1, 3);
      c.nsym = c.np2 + env.rng.range(1, 2);
      p2_milli = env.rng.range(1500, 2500);
    end
    void'($value$plusargs("LG=%d", c.fft_log2));
    void'($value$plusargs("GI_FRAC=%d", c.gi_frac));
    void'($value$plusargs("NSYM=%d", c.nsym));
    void'($value$plusargs("NP2=%d", c.np2));
    void'($value$plusargs("DP2=%d", c.dp2));
    void'($value$plusargs("P2_BOOST=%d", p2_milli));
    void'($value$plusargs("BOOST_MIN=%d", boost_min));
    void'($value$plusargs("BOOST_MAX=%d", boost_max));
    void'($value$plusargs("LOCK_COUNT=%d", c.sync_lock_count));
    void'($value$plusargs("SNR=%d", c.snr_db));
    void'($value$plusargs("CHANNEL=%d", c.channel));
    void'($value$plusargs("LEAD=%d", lead));
    if ($test$plusargs("SEARCH=0")) c.trk_search = 0;
    void'($value$plusargs("GUARD_FRAME=%d", pin_guard));
    void'($value$plusargs("TRACK_FRAME=%d", pin_track));
    // a drawn 1K frame keeps its decode inside the frame
    if (draw && !$test$plusargs("NSYM="))
      while (2048 + c.nsym * ((1 << c.fft_log2) * (4096 + c.gi_frac) / 4096) < 6000) c.nsym++;
    if (c.nsym <= c.np2) $fatal(1, "guard_power: %0d symbols a frame leave no data symbol after %0d P2 symbols", c.nsym,
                                c.np2);

    // boosts as register values, the P2 pilots' first
    c.boost_val[3] = int'($floor(65536000.0 / p2_milli + 0.5));
    for (int t = 0; t < 3; t++)
      c.boost_val[t] = int'($floor(65536000.0 / env.rng.range(boost_min, boost_max) + 0.5));
    list = '{c};
    env.setup(list, 1);
    long_prbs();
    // the P2 symbols carry up to three times the data symbols' power, so the reference takes the core's input
    env.ref_from_input = 1;
    env.mer_margin = 0.5;
    env.check_out_start = 1;
    env.mon.period = GUARD_POWER_POLL;
    env.tx.add_idle(lead);
    add_frames(c, 1);
    guard_power_first = env.tx.frame_start[0];

    // Frames for the nominal case: size at frame 0, the guard at the latest decode allowed, the count at the next
    // one, and LOCK at a peak that can end that frame. The integer search then takes the next frame's first two
    // symbols, so TRACK can begin a frame later still, and one whole frame must follow it.
    guard_power_due(c, 0, guard_power_first + DECODE_END_MIN, guard_power_first + env.mon.decode_end_max(0), early,
                    nominal_late);
    plan_frames = (pin_track >= 0) ? pin_track + 2 : nominal_late + (c.trk_search ? 5 : 4);
    begin
      int needed = plan_frames;
      void'($value$plusargs("FRAMES=%d", plan_frames));
      if (plan_frames < needed)
        $fatal(1, "guard_power: test design: %0d frames, the latest adoption allowed needs %0d", plan_frames, needed);
    end
    add_frames(c, plan_frames - 1);
    env.tx.add_frame(c, -1, 1);
    what = $sformatf("guard_power 2^%0d G %0d L %0d NP2 %0d Dp2 %0d", c.fft_log2, c.g, c.nsym, c.np2, c.dp2);
    $display("%s: P2 boost %0.3f (BOOST23[31:16] %0d), boosts SP %0.3f CP %0.3f edge %0.3f, LOCK_COUNT %0d, SNR %0d, channel %0d, lead %0d, %0d frames of %0d samples and a tail frame; nominal guard due by frame %0d",
             what, c.boost[3], c.boost_val[3], c.boost[0], c.boost[1], c.boost[2], c.sync_lock_count, c.snr_db,
             c.channel, lead, plan_frames, c.l_frame, nominal_late);
    run_plan();
    env.wait_done();

    // SIZE
    if (!env.mon.guard_seen) begin
      tb_check(0, $sformatf("%s: STATE never left SEARCH (history%s)", what, env.mon.history), "guard_order");
      return;
    end
    f_size = guard_power_decoded(env.mon.guard_lo, env.mon.guard_hi);
    $display("%s: size adopted between input samples %0d and %0d, frame %0d's decode", what, env.mon.guard_lo,
             env.mon.guard_hi, f_size);
    if (f_size < 0) begin
      tb_check(0, $sformatf("%s: size adopted between input samples %0d and %0d, at no preamble's decode", what,
                            env.mon.guard_lo, env.mon.guard_hi), "guard_order");
      return;
    end

    // GUARD
    guard_power_due(c, f_size, (c.fft_log2 == GUARD_POWER_INIT_LOG2) ? env.mon.acq_lo : env.mon.guard_lo,
                    env.mon.guard_hi, early, late);
    if (pin_guard >= 0 && (pin_guard < early || pin_guard > late))
      $fatal(1, "%s: test design: the case names frame %0d for the guard, the controller's order frames %0d to %0d",
             what, pin_guard, early, late);
    if (pin_guard >= 0) begin
      early = pin_guard;
      late = pin_guard;
    end
    if (env.mon.frame_in_lo.size() == 0) begin
      tb_check(0, $sformatf("%s: the guard was never adopted (STATE GUARD to the end, history%s), expected at the decode of frame %0d to %0d (frame %0d at input sample %0d)",
                            what, env.mon.history, early, late, early, guard_power_frame_start(c, early)),
               "guard_order");
      return;
    end
    f_guard = guard_power_decoded(env.mon.frame_in_lo[0], env.mon.frame_in_hi[0]);
    $display("%s: guard adopted between input samples %0d and %0d, frame %0d's decode; the order allows frames %0d to %0d",
             what, env.mon.frame_in_lo[0], env.mon.frame_in_hi[0], f_guard, early, late);
    tb_check(f_guard >= early && f_guard <= late, $sformatf(
             "%s: guard adopted between input samples %0d and %0d (frame %0d's decode), expected at the decode of frame %0d to %0d (frame %0d at input sample %0d)",
             what, env.mon.frame_in_lo[0], env.mon.frame_in_hi[0], f_guard, early, late, early,
             guard_power_frame_start(c, early)), "guard_order");
    tb_check(env.mon.frame_in_guard[0] == c.gi_entry(), $sformatf(
             "%s: guard entry %0d adopted (%0d samples), expected entry %0d (%0d samples)", what,
             env.mon.frame_in_guard[0], (GI_LIST[env.mon.frame_in_guard[0]] * c.n) / 4096, c.gi_entry(), c.g),
             "guard_order");
    if (f_guard < 0 || env.mon.frame_in_guard[0] != c.gi_entry()) return;

    // COUNT AND LOCK
    if (env.mon.sync_in_lo.size() == 0) begin
      tb_check(0, $sformatf("%s: the symbol count was never adopted (history%s), expected at frame %0d's decode", what,
                            env.mon.history, f_guard + 1), "guard_order");
      return;
    end
    f_count = guard_power_decoded(env.mon.sync_in_lo[0], env.mon.sync_in_hi[0]);
    $display("%s: count adopted between input samples %0d and %0d, frame %0d's decode", what, env.mon.sync_in_lo[0],
             env.mon.sync_in_hi[0], f_count);
    tb_check(f_count == f_guard + 1, $sformatf(
             "%s: symbol count adopted between input samples %0d and %0d (frame %0d's decode), expected at frame %0d's decode",
             what, env.mon.sync_in_lo[0], env.mon.sync_in_hi[0], f_count, f_guard + 1), "guard_order");
    if (env.mon.track_in_lo.size() == 0) begin
      tb_check(0, $sformatf("%s: STATE never reached TRACK (history%s)", what, env.mon.history), "guard_order");
      return;
    end

    // The lock comes at the LOCK_COUNT-th symbol peak after the count's decode, or one later if the first
    // measurement starts the run again.
    for (int f = f_count; f < env.tx.frame_cfg.size(); f++)
      for (int l = 0; l < c.nsym; l++) plateaus.push_back(guard_power_plateau(c, f, l));
    lock_first = -1;
    lock_last = -1;
    begin
      int k = 0;
      foreach (plateaus[i]) begin
        if (plateaus[i] > env.mon.sync_in_lo[0] && k < c.sync_lock_count) begin
          k++;
          if (k == c.sync_lock_count) lock_first = plateaus[i];
        end
      end
      k = 0;
      foreach (plateaus[i]) begin
        if (plateaus[i] > env.mon.sync_in_hi[0] && k <= c.sync_lock_count) begin
          k++;
          if (k == c.sync_lock_count + 1)
            lock_last = plateaus[i] + GUARD_POWER_REPORT + guard_power_spread(c.channel);
        end
      end
    end
    $display("%s: LOCK rose between input samples %0d and %0d, expected from %0d to %0d; TRACK from %0d to %0d", what,
             env.mon.lock_lo, env.mon.lock_hi, lock_first, lock_last, env.mon.track_in_lo[0], env.mon.track_in_hi[0]);
    tb_check(lock_first >= 0 && lock_last >= 0 && env.mon.lock_hi >= lock_first && env.mon.lock_lo <= lock_last,
             $sformatf("%s: LOCK rose between input samples %0d and %0d, expected from %0d to %0d", what,
                       env.mon.lock_lo, env.mon.lock_hi, lock_first, lock_last), "guard_order");
    // the integer search takes at most two symbols, and its window may wait behind a preamble
    tb_check(env.mon.track_in_lo[0] <= env.mon.lock_hi + 3 * (c.n + c.g) + 2048, $sformatf(
             "%s: TRACK from input sample %0d, LOCK by %0d", what, env.mon.track_in_lo[0], env.mon.lock_hi),
             "guard_order");
    if (pin_track >= 0)
      tb_check(env.mon.track_in_lo[0] >= guard_power_frame_start(c, pin_track) &&
               env.mon.track_in_hi[0] < guard_power_frame_start(c, pin_track + 1), $sformatf(
               "%s: TRACK began between input samples %0d and %0d, expected in frame %0d (input samples %0d to %0d)", what,
               env.mon.track_in_lo[0], env.mon.track_in_hi[0], pin_track, guard_power_frame_start(c, pin_track),
               guard_power_frame_start(c, pin_track + 1) - 1), "guard_order");
    tb_check(env.mon.track_start_sent.size() == 1 && env.mon.in_track, $sformatf(
             "%s: tracking started %0d times and %s at the end", what, env.mon.track_start_sent.size(),
             env.mon.in_track ? "held" : "had ended"), "guard_order");
    tb_check(env.sb.first_seq >= 0 && env.tx.syms[env.sb.first_seq].frame < plan_frames, $sformatf(
             "%s: no frame before the tail was output", what), "guard_order");
  endtask
