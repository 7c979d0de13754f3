  // INTEGER CARRIER OFFSET ON THE TWELVE-TAP CHANNEL
  // The input takes each trial's offset only from the sample after its software reset, so no tracking
  // sees a change, and a trial ends with another reset at the first poll that finds TRACK.
  localparam int INTOFF_POLL = 256;  // cycles between polls
  localparam int INTOFF_FRAMES = 9;  // frames after a reset within which TRACK must come
  localparam int INTOFF_FRAMES_SENT = 6;  // frames sent per trial, plus INTOFF_FRAMES spare ones for the run
  localparam int INTOFF_FRAC_MILLI = 450;  // largest fraction drawn, thousandths of a carrier of N
  localparam real INTOFF_TOLERANCE = 0.1;  // carriers, the word at the entry into TRACK
  localparam real INTOFF_FRAC_KNOWN = 0.4;  // a residual this close to an integer fixes the search's result
  localparam int INTOFF_JUMP_DELAY = 24;  // samples after a symbol's start, within the profile's 49
  localparam int INTOFF_LEAD = 4500;  // samples from a reset to the next preamble, past the arming time

  // 1K with a guard of 128 and 8K and 32K with 256, all longer than the profile. The window backs off
  // by +BACKOFF samples, none unless set, and the integer search runs over its full range unless
  // +TRK_RANGE sets another.
  function automatic dln_cfg intoff_cfg(int lg);
    dln_cfg c = flat_cfg(lg);
    c.channel = CH_TWELVE;
    c.dx = (lg >= 15) ? 6 : 3;
    c.dy = 4;
    c.nsym = (lg == 10) ? 6 : 4;
    c.gi_frac = (lg == 10) ? 512 : (lg == 13) ? 128 : 32;
    void'($value$plusargs("BACKOFF=%d", c.backoff));
    c.trk_range = 32;
    c.trk_search = 1;
    return c;
  endfunction

  // Channel, noise and the 12-bit input. env.ref_re and env.ref_im keep the noisy received signal
  // without a carrier offset, from which every trial's input is turned.
  task automatic intoff_build(dln_cfg c);
    real mp_re[], mp_im[];
    real sigma;
    env.ch.set_profile(c.channel);
    env.lvl = c.level_rms / $sqrt(env.ch.power_sum);
    env.ch.multipath(env.tx.s_re, env.tx.s_im, mp_re, mp_im);
    sigma = c.level_rms / $sqrt(2.0 * (10.0 ** (c.snr_db / 10.0)));
    env.ref_re = new[mp_re.size()];
    env.ref_im = new[mp_re.size()];
    env.drv.si = new[mp_re.size()];
    env.drv.sq = new[mp_re.size()];
    foreach (mp_re[n]) begin
      env.ref_re[n] = mp_re[n] * env.lvl + sigma * env.rng.gauss();
      env.ref_im[n] = mp_im[n] * env.lvl + sigma * env.rng.gauss();
    end
    env.clipped = 0;
    intoff_retune(0, c.cfo_int + c.cfo_frac_milli / 1000.0);
    env.mon.frame_rx_start.delete();
    foreach (env.tx.frame_start[f]) env.mon.frame_rx_start.push_back(env.tx.frame_start[f]);
    env.max_cycles = 7 * longint'(env.drv.si.size()) * 13 / 10 + 400000;
    $display("plan: %0d frames, %0d input samples, %0d clipped; %s", env.tx.frame_cfg.size(), env.drv.si.size(),
             env.clipped, c.describe());
  endtask

  // input from sample 'from' on moved up by 'carriers' carriers of N, starting at 'turns'
  function automatic void intoff_retune(int from, real carriers, real turns = 0.0);
    real f = carriers / env.base.n;
    for (int n = from; n < env.drv.si.size(); n++) begin
      real ph = f * (n - from) + turns;
      real a = 2.0 * PI * (ph - $floor(ph));
      env.drv.si[n] = env.quantize(env.ref_re[n] * $cos(a) - env.ref_im[n] * $sin(a));
      env.drv.sq[n] = env.quantize(env.ref_re[n] * $sin(a) + env.ref_im[n] * $cos(a));
    end
  endfunction

  // software reset in the access cycle of the write; returns the input sample of the write
  task automatic intoff_soft_reset(output int at);
    int unsigned v;
    bit err;
    env.apb.acquire();
    env.apb.transfer(1, A_CTRL, 32'h3, 4'hF, v, err);
    at = env.drv.sent;
    env.sb.restart(0);
    env.mon.track_break(env.drv.sent);
    env.apb.transfer(0, A_STATE, 0, 0, v, err, 1);
    env.apb.busy = 0;
    tb_check(!err && v[2:0] == ST_SEARCH && v[4] == 0 && v[17:15] == 0, $sformatf(
             "first access after the software reset: STATE 0x%08x", v));
    env.mon.prev_state = ST_SEARCH;
    env.mon.prev_known = 0;
    // PRE_INDEX counts from the reset, so the monitor keeps checking it against the preambles sent
    env.mon.index_base = at;
    env.mon.fe_restart();
  endtask

  // A reset waits until INTOFF_LEAD samples before a preamble, so that no preamble is under way when
  // detection is armed.
  task automatic intoff_wait_reset_point();
    int target = -1;
    foreach (env.tx.frame_start[f])
      if (target < 0 && env.tx.frame_start[f] - INTOFF_LEAD > env.drv.sent) target = env.tx.frame_start[f] - INTOFF_LEAD;
    while (target >= 0 && env.drv.sent < target) @(negedge clk);
  endtask

  // nearest integer, halves away from zero
  function automatic int intoff_round(real x);
    return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
  endfunction

  function automatic int signed7(int unsigned v);
    return $signed(v[6:0]);
  endfunction

  task automatic t_intoff(int lg);
    dln_cfg c = intoff_cfg(lg);
    dln_cfg list[$] = '{c};
    int trials = (lg == 10) ? 8 : (lg == 13) ? 5 : 3;
    int per_pre = (1 << lg) / 1024;  // carriers of N per preamble carrier
    int span;
    int ints[$], millis[$], jumps[$];
    int jump_max = 0;
    int right = 0, aliases = 0, off_fraction = 0, no_track = 0;
    string alias_list = "";
    real cw = 4294967296.0 / (1 << lg);
    int reset_at;
    void'($value$plusargs("TRIALS=%d", trials));
    void'($value$plusargs("TRK_RANGE=%d", c.trk_range));
    env.setup(list, 1);
    if (lg >= 12) long_prbs();
    span = 32 * per_pre;

    // offsets: one per slice of the range in order, the fraction either way
    for (int t = 0; t < trials; t++) begin
      int lo = -span + ((2 * span + 1) * t) / trials;
      int hi = -span + ((2 * span + 1) * (t + 1)) / trials - 1;
      ints.push_back(env.rng.range(lo, hi));
      millis.push_back(env.rng.range(-INTOFF_FRAC_MILLI, INTOFF_FRAC_MILLI));
    end
    // +JUMP: a whole number of carriers of N, 1 to JUMP either way, added to each trial's offset when SYNC
    // starts, where no estimate but the integer search's can take it out (see the test plan)
    void'($value$plusargs("JUMP=%d", jump_max));
    for (int t = 0; t < trials; t++)
      jumps.push_back((jump_max > 0) ? (env.rng.range(0, 1) ? 1 : -1) * env.rng.range(1, jump_max) : 0);
    c.cfo_int = ints[0];
    c.cfo_frac_milli = millis[0];
    env.tx.add_idle(env.rng.range(300, 1500));
    add_frames(c, trials * INTOFF_FRAMES_SENT + INTOFF_FRAMES);
    env.tx.add_frame(c, -1, 1);
    intoff_build(c);

    // no cell is output, and the monitor's own word check would race with the resets
    env.min_cells = 0;
    env.mer_margin = -1.0;
    env.mon.words_on_track = 0;
    env.mon.rate_on_track = 0;
    // Whether a software reset in TRACK counts as a loss of lock is not stated. A weak decode or a busy
    // preamble only delays a trial, which must still reach TRACK in time.
    env.lock_lost_max = trials;
    env.weak_max = 2 * trials;
    env.busy_max = 2 * trials;
    env.start();
    env.bring_up();
    reset_at = env.drv.sent;

    for (int t = 0; t < trials; t++) begin
      real truth = ints[t] + millis[t] / 1000.0;
      real truth_start = truth;
      int deadline;
      int unsigned st, st2, pi, pi_seen, word, so, pf, to, gf;
      int unsigned w_offset, w_track, first_word, first_so, first_pf;
      bit decoded, weak_first, have_offset_word, tracked;
      int offset_polls, track_at, stop_at, retuned_at;
      bit jumped;
      st = 0;
      w_offset = 0;
      w_track = 0;
      first_word = 0;
      first_so = 0;
      first_pf = 0;
      decoded = 0;
      weak_first = 0;
      have_offset_word = 0;
      tracked = 0;
      offset_polls = 0;
      jumped = 0;
      retuned_at = 0;

      if (t > 0) begin
        intoff_wait_reset_point();
        intoff_soft_reset(reset_at);
        env.base.cfo_int = ints[t];
        env.base.cfo_frac_milli = millis[t];
        retuned_at = env.drv.sent;
        intoff_retune(retuned_at, truth);
      end
      deadline = reset_at + INTOFF_FRAMES * c.l_frame;
      $display("intoff: trial %0d from input sample %0d, carrier offset %0.3f (%0.4f preamble carriers)", t, reset_at,
               truth, truth / per_pre);
      env.apb.read(A_PRE_INDEX, pi_seen);

      while (env.drv.sent < deadline && env.drv.sent < env.drv.si.size()) begin
        repeat (INTOFF_POLL) @(negedge clk);
        env.apb.read(A_STATE, st);

        // The jump comes at the next symbol boundary, past the delay spread of its start, so that no
        // sample pair of the guard correlator spans it, and continues the phase.
        if (jumps[t] != 0 && !jumped && st[2:0] == ST_SYNC) begin
          int at = -1;
          real turns;
          foreach (env.tx.syms[i])
            if (at < 0 && env.tx.syms[i].start_tx - c.g + INTOFF_JUMP_DELAY > env.drv.sent + 16)
              at = env.tx.syms[i].start_tx - c.g + INTOFF_JUMP_DELAY;
          if (at >= 0) begin
            turns = truth / c.n * (at - retuned_at);
            jumped = 1;
            $display("intoff: trial %0d: %0d carriers more from input sample %0d", t, jumps[t], at);
            intoff_retune(at, truth + jumps[t], turns - $floor(turns));
            truth += jumps[t];
            env.base.cfo_int += jumps[t];
          end
        end

        // the first strong decode after the reset: SIG_OFFSET, PRE_FRAC and the word they make
        if (!decoded) begin
          env.apb.read(A_PRE_INDEX, pi);
          if (pi != pi_seen) begin
            pi_seen = pi;
            env.apb.read(A_SIG_OFFSET, so);
            env.apb.read(A_PRE_FRAC, pf);
            env.apb.read(A_FREQ_WORD, word);
            if (so[20]) begin
              decoded = 1;
              first_so = so;
              first_pf = pf;
              first_word = word;
            end else weak_first = 1;
          end
        end

        // the word before the integer search: at the second poll in OFFSET, so at least a poll after LOCK
        // rose and well before the search can end (the first window after lock is still being filled)
        if (st[2:0] == ST_OFFSET) begin
          offset_polls++;
          if (offset_polls == 2) begin
            env.apb.read(A_FREQ_WORD, word);
            env.apb.read(A_STATE, st2);
            if (st2[2:0] == ST_OFFSET) begin
              w_offset = word;
              have_offset_word = 1;
            end
          end
        end

        if (st[2:0] == ST_TRACK) begin
          env.apb.read(A_FREQ_WORD, w_track);
          env.apb.read(A_TRK_OFFSET, to);
          env.apb.read(A_GI_FRAC, gf);
          tracked = 1;
          track_at = env.drv.sent;
          // ends the tracking before the first output frame; the next trial resets again at its own point
          intoff_soft_reset(stop_at);
          break;
        end
      end

      if (!tracked) begin
        no_track++;
        tb_error($sformatf("intoff seed %0d %0dK trial %0d: true offset %0.3f carriers, no TRACK within %0d frames of the reset (STATE 0x%08x)",
                           seed, (1 << lg) / 1024, t, truth, INTOFF_FRAMES, st));
        continue;
      end

      begin
        real found = $signed(w_track) / cw;
        real err = found - truth;
        int trk = signed7(to);
        int whole = intoff_round(err);
        string sig_note = "no strong decode seen";
        string search_note = "not read";
        if (decoded) begin
          real pre_total = signed7(first_so) + $signed(first_pf) / 4194304.0;
          sig_note = $sformatf("first decode SIG_OFFSET %0d PRE_FRAC %0.3f (%0.3f preamble carriers off)", signed7(first_so),
                               $signed(first_pf) / 4194304.0, pre_total - truth_start / per_pre);
          // an estimate is added to the word, which the reset cleared
          if (!weak_first)
            tb_check(first_word == signed7(first_so) * 32'd4194304 + first_pf, $sformatf(
                     "intoff seed %0d %0dK trial %0d: FREQ_WORD %0d after the first decode, SIG_OFFSET %0d and PRE_FRAC %0d add up to %0d",
                     seed, (1 << lg) / 1024, t, $signed(first_word), signed7(first_so), $signed(first_pf),
                     $signed(signed7(first_so) * 32'd4194304 + first_pf)));
        end

        // the search adds its result to the word it started from, and that result is the residual's integer
        if (have_offset_word) begin
          real residual = truth - $signed(w_offset) / cw;
          int expected = intoff_round(residual);
          search_note = $sformatf("%0.3f carriers left before the search", residual);
          tb_check(w_track - w_offset == trk * int'(cw), $sformatf(
                   "intoff seed %0d %0dK trial %0d: FREQ_WORD moved by %0d over the search, TRK_OFFSET %0d is %0d",
                   seed, (1 << lg) / 1024, t, $signed(w_track - w_offset), trk, trk * int'(cw)));
          if (expected < -c.trk_range || expected > c.trk_range)
            tb_error($sformatf("intoff seed %0d %0dK trial %0d: true offset %0.3f carriers, %0.3f carriers left after the preamble and guard estimates, outside the search range of %0d (%s)",
                               seed, (1 << lg) / 1024, t, truth, residual, c.trk_range, sig_note));
          else if (rabs(residual - expected) < INTOFF_FRAC_KNOWN)
            tb_check(trk == expected, $sformatf(
                     "intoff seed %0d %0dK trial %0d: TRK_OFFSET %0d, expected %0d from %0.3f carriers left before the search",
                     seed, (1 << lg) / 1024, t, trk, expected, residual));
        end else $display("intoff: trial %0d: the word before the search was not read, OFFSET seen at %0d polls", t,
                          offset_polls);

        $display("intoff: trial %0d: TRACK at input sample %0d (%0d after the reset); %s; %s; TRK_OFFSET %0d; GI_FRAC %0.4f; FREQ_WORD %0.4f carriers, %0.4f off",
                 t, track_at, track_at - reset_at, sig_note, search_note, trk, $signed(gf) / cw, found, err);
        if (whole != 0) begin
          aliases++;
          alias_list = {alias_list, $sformatf(" %0.3f->%0.3f", truth, found)};
          tb_error($sformatf("intoff seed %0d %0dK trial %0d: ALIAS, true offset %0.3f carriers, found %0.3f (%0d carriers off), TRK_OFFSET %0d, %s",
                             seed, (1 << lg) / 1024, t, truth, found, whole, trk, sig_note));
        end else if (rabs(err) >= INTOFF_TOLERANCE) begin
          off_fraction++;
          tb_error($sformatf("intoff seed %0d %0dK trial %0d: true offset %0.3f carriers, found %0.3f, %0.3f off where %0.1f is allowed",
                             seed, (1 << lg) / 1024, t, truth, found, err, INTOFF_TOLERANCE));
        end else right++;
      end
    end

    // the input stops soon after the last trial
    if (env.drv.sent + 16 < env.drv.si.size()) begin
      env.drv.si = new[env.drv.sent + 16](env.drv.si);
      env.drv.sq = new[env.drv.sent + 16](env.drv.sq);
    end
    repeat (2000) @(negedge clk);
    $display("intoff: %0dK seed %0d: %0d of %0d trials on the right offset, %0d aliases%s, %0d off by a fraction, %0d without TRACK",
             (1 << lg) / 1024, seed, right, trials, aliases, alias_list, off_fraction, no_track);
    tb_check(right == trials, $sformatf("%0d of %0d trials on the right offset", right, trials));
  endtask
