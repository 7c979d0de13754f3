  // GUARD CORRELATOR REJECTION
  localparam int REJECT_POLL = 256;  // cycles between STATE reads
  localparam int REJECT_LEAD = 9000;  // input samples before the first preamble, past the arming time
  localparam int REJECT_CAPTURE = 2048;  // a decode follows the whole preamble

  // input sample of the poll before and of the poll at each first rise of KNOWN's bits and of LOCK
  int reject_size_lo = -1, reject_size_hi = -1;
  int reject_guard_lo = -1, reject_guard_hi = -1;
  int reject_count_lo = -1, reject_count_hi = -1;
  int reject_lock_lo = -1, reject_lock_hi = -1;
  int reject_guards[int];  // every guard entry read with KNOWN[1] set, and how often
  int reject_counts[int];  // every symbol count read with KNOWN[2] set

  function automatic dln_cfg reject_cfg(int lg, int gi_frac, int np2);
    dln_cfg c = flat_cfg(lg);
    c.gi_frac = gi_frac;
    c.np2 = np2;
    c.nsym = 5;
    void'($value$plusargs("NSYM=%d", c.nsym));
    return c;
  endfunction

  // P2 symbols at power times the data symbols' own
  function automatic void reject_boost_p2(real power);
    real a = $sqrt(power);
    foreach (env.tx.syms[i]) begin
      dln_sym s = env.tx.syms[i];
      if (!s.p2) continue;
      for (int m = s.start_tx - s.cfg.g; m < s.start_tx + s.cfg.n; m++) begin
        env.tx.s_re[m] *= a;
        env.tx.s_im[m] *= a;
      end
      s.scale *= a;
    end
  endfunction

  // The input over [lo, hi) is replaced after the build, so the replayed reference takes the same samples. An rms
  // of 0 gives zeros.
  function automatic void reject_fill(int lo, int hi, real rms);
    real sd = rms / $sqrt(2.0);
    if (hi > env.drv.si.size()) hi = env.drv.si.size();
    for (int n = lo; n < hi; n++) begin
      env.drv.si[n] = (rms > 0.0) ? env.quantize(sd * env.rng.gauss()) : 0;
      env.drv.sq[n] = (rms > 0.0) ? env.quantize(sd * env.rng.gauss()) : 0;
      dln_decisions::replay.in_re[n] = env.drv.si[n];
      dln_decisions::replay.in_im[n] = env.drv.sq[n];
    end
  endfunction

  // input gain over [lo, hi), noise included
  function automatic void reject_scale(int lo, int hi, real gain);
    if (hi > env.drv.si.size()) hi = env.drv.si.size();
    for (int n = lo; n < hi; n++) begin
      env.drv.si[n] = env.quantize(env.drv.si[n] * gain);
      env.drv.sq[n] = env.quantize(env.drv.sq[n] * gain);
      dln_decisions::replay.in_re[n] = env.drv.si[n];
      dln_decisions::replay.in_im[n] = env.drv.sq[n];
    end
  endfunction

  // end of frame f's last symbol, transmitter index
  function automatic int reject_frame_end_tx(int f);
    int e = 0;
    foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == f) e = env.tx.syms[i].start_tx + env.tx.syms[i].cfg.n;
    return e;
  endfunction

  // the frame whose preamble a decode seen at input sample at belongs to
  function automatic int reject_frame_of(int at);
    int f = -1;
    foreach (env.mon.frame_rx_start[i]) if (env.mon.frame_rx_start[i] + REJECT_CAPTURE <= at) f = i;
    return f;
  endfunction

  // STATE POLLS
  task automatic reject_watch();
    int unsigned v;
    int last_sent = 0;
    bit [2:0] known_before = 0;
    bit lock_before = 0;
    forever begin
      repeat (REJECT_POLL) @(negedge clk);
      if (env.done) break;
      if (env.apb.in_reset) continue;
      env.apb.read(A_STATE, v);
      if (v[15] && !known_before[0] && reject_size_hi < 0) begin
        reject_size_lo = last_sent;
        reject_size_hi = env.drv.sent;
      end
      if (v[16] && !known_before[1] && reject_guard_hi < 0) begin
        reject_guard_lo = last_sent;
        reject_guard_hi = env.drv.sent;
      end
      if (v[17] && !known_before[2] && reject_count_hi < 0) begin
        reject_count_lo = last_sent;
        reject_count_hi = env.drv.sent;
      end
      if (v[4] && !lock_before && reject_lock_hi < 0) begin
        reject_lock_lo = last_sent;
        reject_lock_hi = env.drv.sent;
      end
      if (v[16]) reject_guards[v[14:12]]++;
      if (v[17]) reject_counts[v[31:20]]++;
      known_before = v[17:15];
      lock_before = v[4];
      last_sent = env.drv.sent;
    end
  endtask

  // start after the input has been changed, since the driver sends from its first sample on
  task automatic reject_start();
    env.start();
    env.bring_up();
    fork
      reject_watch();
    join_none
  endtask

  // Symbols of frame f whose plateau, at the end of the symbol, comes after the correlator starts at input
  // sample at. Three of them give two regular distances, which weigh enough for the guard's adoption.
  function automatic int reject_plateaus_after(int f, int at, dln_cfg c);
    int count = 0;
    foreach (env.tx.syms[i])
      if (env.tx.syms[i].frame == f && env.tx.syms[i].start_tx + c.n > at + c.g + 16) count++;
    return count;
  endfunction

  // The sent guard and count, or none, each at the preamble that the controller's order allows: the size at the
  // first preamble, the guard at the next one where the first frame's symbols after the size adoption weigh
  // enough and at the one after it otherwise, the count at the preamble after the guard, the lock within two
  // frames of it, and tracking held to the end with every frame from the first output one on delivered whole.
  task automatic reject_checks(string what, dln_cfg c);
    int f_size, f_guard, f_count, f_lock, first, last, plateaus, guard_frames;
    int unsigned glen;
    $display("%s: size at input sample %0d to %0d, guard %0d to %0d, count %0d to %0d, lock %0d to %0d; frames start at %p",
             what, reject_size_lo, reject_size_hi, reject_guard_lo, reject_guard_hi, reject_count_lo,
             reject_count_hi, reject_lock_lo, reject_lock_hi, env.mon.frame_rx_start);
    foreach (reject_guards[e]) begin
      $display("%s: guard entry %0d read %0d times", what, e, reject_guards[e]);
      tb_check(e == c.gi_entry(), $sformatf("%s: guard entry %0d adopted, %0d (%0d samples) sent", what, e,
                                            c.gi_entry(), c.g), "guard");
    end
    foreach (reject_counts[n]) begin
      $display("%s: symbol count %0d read %0d times", what, n, reject_counts[n]);
      tb_check(n == c.nsym, $sformatf("%s: symbol count %0d adopted, %0d sent", what, n, c.nsym), "count");
    end
    tb_check(env.mon.armed_at < env.mon.frame_rx_start[0], $sformatf(
             "test design: detection armed at input sample %0d, after the first preamble at %0d", env.mon.armed_at,
             env.mon.frame_rx_start[0]));

    f_size = reject_frame_of(reject_size_hi);
    f_guard = reject_frame_of(reject_guard_hi);
    f_count = reject_frame_of(reject_count_hi);
    f_lock = reject_frame_of(reject_lock_hi);
    plateaus = (f_size >= 0) ? reject_plateaus_after(f_size, reject_size_hi, c) : 0;
    guard_frames = (plateaus >= 3) ? 1 : 2;
    $display("%s: %0d symbols of frame %0d end after the size adoption", what, plateaus, f_size);
    $display("%s: size adopted at the preamble of frame %0d, guard at %0d, count at %0d, lock in frame %0d", what, f_size,
             f_guard, f_count, f_lock);
    tb_check(reject_size_hi >= 0 && f_size == 0, $sformatf("%s: size adopted at frame %0d, expected the first preamble",
                                                           what, f_size), "order");
    tb_check(reject_guard_hi >= 0 && f_guard > f_size && f_guard <= f_size + guard_frames, $sformatf(
             "%s: guard adopted at frame %0d, expected frame %0d to %0d", what, f_guard, f_size + 1, f_size + guard_frames),
             "order");
    tb_check(reject_count_hi >= 0 && f_count == f_guard + 1, $sformatf(
             "%s: count adopted at frame %0d, expected the preamble after the guard's, frame %0d", what, f_count,
             f_guard + 1), "order");
    tb_check(reject_lock_hi >= 0 && f_lock >= f_count && f_lock <= f_count + 2, $sformatf(
             "%s: lock in frame %0d, expected frame %0d to %0d", what, f_lock, f_count, f_count + 2), "order");

    tb_check(env.mon.track_in_lo.size() == 1 && env.mon.in_track, $sformatf(
             "%s: tracking entered %0d times, held to the end %0d (state history%s)", what, env.mon.track_in_lo.size(),
             env.mon.in_track, env.mon.history), "state");
    env.apb.read(A_GUARD_LEN, glen);
    tb_check(glen == c.g, $sformatf("%s: GUARD_LEN %0d, %0d sent", what, glen, c.g), "register");
    if (env.sb.first_seq < 0) begin
      tb_error($sformatf("%s: no cell output", what), "cell_count");
      return;
    end
    first = env.tx.syms[env.sb.first_seq].frame;
    last = env.tx.frame_cfg.size() - 2;
    tb_check(out_frames_whole(what, first, last) == 0, $sformatf("%s: symbols of frames %0d to %0d not output", what,
                                                                 first, last), "drop");
  endtask

  // Noise, zeros or zeros with a little noise (gap_rms, complex rms in LSB) before the first frame and between
  // a burst of one frame and the rest, at 350 rms. The gap falls where the guard is being measured. +GAP_FRAMES
  // sets its length in frames.
  task automatic t_reject_gap(int lg, int gi_frac, real gap_rms);
    dln_cfg c = reject_cfg(lg, gi_frac, 1);
    dln_cfg list[$] = '{c};
    int gap_frames = 4;
    int lead, gap_lo, gap_hi;
    void'($value$plusargs("GAP_FRAMES=%d", gap_frames));
    env.setup(list, 1);
    if (lg > 11) long_prbs();
    env.mer_margin = 0.5;
    lead = (c.l_frame > REJECT_LEAD) ? c.l_frame : REJECT_LEAD;
    env.tx.add_idle(lead);
    add_frames(c, 1);
    env.tx.add_idle(gap_frames * c.l_frame);
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    env.build();
    reject_fill(0, env.tx.frame_start[0], gap_rms);
    gap_lo = reject_frame_end_tx(0);
    gap_hi = env.tx.frame_start[1];
    reject_fill(gap_lo, gap_hi, gap_rms);
    $display("gap: %s; rms %0.1f over input samples 0 to %0d and %0d to %0d", c.describe(), gap_rms,
             env.tx.frame_start[0], gap_lo, gap_hi);
    reject_start();
    env.wait_done();
    reject_checks("gap", c);
  endtask

  // A gain step in the middle of symbol 2 of frame step_frame, from level_before to level_after (rms in LSB). The
  // reference receiver takes the core's input, so a loud side that clips does so for both.
  task automatic t_reject_step(int lg, int gi_frac, int level_before, int level_after, int step_frame);
    dln_cfg c = reject_cfg(lg, gi_frac, 1);
    dln_cfg list[$] = '{c};
    real gain = real'(level_before) / level_after;
    int at = 0;
    c.level_rms = level_after;
    env.setup(list, 1);
    if (lg > 11) long_prbs();
    env.mer_margin = 0.5;
    env.ref_from_input = 1;
    env.tx.add_idle(REJECT_LEAD);
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == step_frame && env.tx.syms[i].l == 2)
      at = env.tx.syms[i].start_tx + c.n / 2;
    env.build();
    reject_scale(0, at, gain);
    $display("step: %s; %0d rms up to input sample %0d, %0d rms (%0.1f dB) from it on", c.describe(), level_before,
             at, level_after, 20.0 * $log10(1.0 / gain));
    reject_start();
    env.wait_done();
    reject_checks("step", c);
  endtask

  // NP2 symbols boosted to power times the data symbols' own, behind a lead of noise at the frames' level
  task automatic t_reject_boost(int lg, int gi_frac, int np2, real power);
    dln_cfg c = reject_cfg(lg, gi_frac, np2);
    dln_cfg list[$] = '{c};
    int lead;
    env.setup(list, 1);
    if (lg > 11) long_prbs();
    env.mer_margin = 0.5;
    lead = (c.l_frame > REJECT_LEAD) ? c.l_frame : REJECT_LEAD;
    env.tx.add_idle(lead);
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    reject_boost_p2(power);
    env.build();
    reject_fill(0, env.tx.frame_start[0], c.level_rms);
    $display("boost: %s; P2 power %0.2f times the data symbols', noise lead of %0d samples at %0d rms", c.describe(),
             power, env.tx.frame_start[0], c.level_rms);
    reject_start();
    env.wait_done();
    reject_checks("boost", c);
  endtask
