  // PREAMBLE START JITTER
  localparam int JITTER_POLL = 256;  // cycles between PRE_INDEX reads
  localparam int JITTER_WINDOW = 32;  // a decode this close to a preamble sent belongs to it
  localparam int JITTER_NO_NOISE = 200;  // SNR in dB that stands for no noise

  int jitter_pos[$];  // input sample of every decode seen through PRE_INDEX

  // The sample index counts front-end samples, so the lag is kept up with RATE_WORD at every poll, as the
  // monitor does only where the plan has a clock offset.
  task automatic jitter_watch();
    int unsigned last = 0, idx, rate;
    forever begin
      repeat (JITTER_POLL) @(negedge clk);
      if (env.done) break;
      env.apb.read(A_RATE_WORD, rate);
      env.mon.fe_advance(rate);
      env.apb.read(A_PRE_INDEX, idx);
      if (idx == last) continue;
      last = idx;
      jitter_pos.push_back(int'(idx) + env.mon.index_base + int'(env.mon.fe_lag));
    end
  endtask

  // Short frames at one size, guard, split, channel, SNR and carrier offset. Every decode is taken against the
  // first path of the preamble sent nearest to it, and each offset (reported less sent) must lie within
  // -JITTER_EARLY to +JITTER_LATE samples. Every preamble whose decode is due before the input ends must be
  // seen, less 1 % at 10 dB and below.
  //   +LG=n  +GI_FRAC=g (x 4096)  +CHANNEL=flat|twelve|long  +SNR=none|dB  +CFO_FRAC=m (thousandths of a
  //   carrier, drawn from the seed if not given)  +CFO_INT=k  +NSYM=n  +PREAMBLES=n  +JITTER_EARLY=e  +JITTER_LATE=l
  //   +PRE_LC=n (PRE_LEN's Lc, with Lb the rest of 1,024, written while the core is disabled and sent alike)
  task automatic t_pre_jitter();
    dln_cfg c;
    dln_cfg list[$];
    int lg = 10, nsym = 2, count = 150, early, late, cfo_int = 0, cfo_frac, lc = 542;
    string channel = "flat", snr = "30";
    int unsigned state;
    int first, snr_db, lead, due = 0, seen = 0, allowed, stray = 0, lo = 1 << 30, hi = -(1 << 30);
    int offsets[$], hist[int];
    string first_miss = "", first_out = "", line = "";

    void'($value$plusargs("LG=%d", lg));
    void'($value$plusargs("NSYM=%d", nsym));
    void'($value$plusargs("PREAMBLES=%d", count));
    void'($value$plusargs("CHANNEL=%s", channel));
    void'($value$plusargs("SNR=%s", snr));
    void'($value$plusargs("CFO_INT=%d", cfo_int));
    if (!$value$plusargs("JITTER_EARLY=%d", early) || !$value$plusargs("JITTER_LATE=%d", late))
      $fatal(1, "pre_jitter: +JITTER_EARLY and +JITTER_LATE must both be given");
    snr_db = (snr == "none") ? JITTER_NO_NOISE : snr.atoi();

    c = flat_cfg(lg);
    if (!$test$plusargs("GI_FRAC=")) c.gi_frac = FULL_GI_1_32;
    // the Dx grid holds 4,864 carriers
    if (lg == 15) begin
      c.dx = 6;
      c.dy = 2;
    end
    c.nsym = nsym;
    c.snr_db = snr_db;
    c.cfo_int = cfo_int;
    if (channel == "flat") c.channel = CH_FLAT;
    else if (channel == "twelve") c.channel = CH_TWELVE;
    else if (channel == "long") c.channel = CH_LONG_ECHO;
    else $fatal(1, "pre_jitter: unknown channel %s", channel);
    if (!$value$plusargs("CFO_FRAC=%d", cfo_frac)) cfo_frac = env.rng.range(-500, 500);
    c.cfo_frac_milli = cfo_frac;
    list = '{c};
    env.setup(list, 1);
    lc = split_from_plusarg();
    if (lg >= 13) long_prbs();
    env.mer_margin = 0.5;
    // the bring-up and the software reset take up to 1,600 samples at 32K
    env.tx.add_idle(SPLIT_NOISE + ((lg >= 14) ? 3000 : 1500));
    add_frames(c, count);
    env.tx.add_frame(c, -1, 1);
    run_plan();

    // PRE_INDEX counts from the sample in the first cycle after a software reset, which write_first finds
    // exactly, unlike the return of the enabling write
    env.write_first(A_CTRL, 32'h3, state, first);
    tb_check(state[2:0] == ST_SEARCH && state[4] == 0, $sformatf("first access after the software reset: STATE 0x%08x",
                                                                  state));
    env.mon.track_break(first);
    env.mon.prev_state = ST_SEARCH;
    env.mon.prev_known = 0;
    env.mon.acq_word = 0;
    env.mon.index_base = first;
    env.mon.fe_restart();
    env.mon.index_valid = 1;
    fork
      jitter_watch();
    join_none
    lead = env.mon.frame_rx_start[0] - first;
    $display("jitter: 2^%0d, GI %0d/4096, %0d symbols a frame, Lc %0d, %s channel, SNR %s, offset %0.3f carriers, first preamble %0d samples after the reset",
             lg, c.gi_frac, nsym, lc, channel, snr, cfo_int + cfo_frac / 1000.0, lead);
    tb_check(lead >= SPLIT_NOISE, $sformatf("test design: the first preamble only %0d samples after the reset", lead));
    env.wait_done();

    // every decode against the nearest preamble sent
    foreach (jitter_pos[i]) begin
      int best = 1 << 30;
      foreach (env.mon.frame_rx_start[f]) begin
        int d = jitter_pos[i] - env.mon.frame_rx_start[f];
        if ((d < 0 ? -d : d) < (best < 0 ? -best : best)) best = d;
      end
      if (best < -JITTER_WINDOW || best > JITTER_WINDOW) begin
        stray++;
        $display("jitter: decode at input sample %0d is %0d samples from the nearest preamble sent", jitter_pos[i], best);
        continue;
      end
      offsets.push_back(best);
      hist[best]++;
      if (best < lo) lo = best;
      if (best > hi) hi = best;
      if ((best < -early || best > late) && first_out == "")
        first_out = $sformatf("decode at input sample %0d, %0d samples from the preamble sent", jitter_pos[i], best);
    end

    // every preamble whose decode is due before the input ends
    foreach (env.mon.frame_rx_start[f]) begin
      int p = env.mon.frame_rx_start[f];
      bit found = 0;
      if (p + env.mon.decode_end_max(f) + 200 > env.drv.sent) continue;
      due++;
      foreach (jitter_pos[i]) if (jitter_pos[i] >= p - JITTER_WINDOW && jitter_pos[i] <= p + JITTER_WINDOW) found = 1;
      if (found) seen++;
      else begin
        $display("jitter: no decode of the preamble of frame %0d at input sample %0d", f, p);
        if (first_miss == "") first_miss = $sformatf("frame %0d at input sample %0d", f, p);
      end
    end
    allowed = (snr_db <= 10) ? due / 100 : 0;

    foreach (hist[d]) begin
      $display("jitter: offset %0d samples: %0d decodes", d, hist[d]);
      line = {line, $sformatf(" %0d:%0d", d, hist[d])};
    end
    $display("jitter: %0d of %0d preambles seen (%0d misses allowed), %0d decodes off every preamble, front end %0.2f samples behind the input",
             seen, due, allowed, stray, env.mon.fe_lag);
    if (offsets.size() > 0)
      $display("jitter summary: 2^%0d GI %0d/4096 NSYM %0d Lc %0d %s SNR %s offset %0.3f: %0d decodes, min %0d max %0d, histogram%s",
               lg, c.gi_frac, nsym, lc, channel, snr, cfo_int + cfo_frac / 1000.0, offsets.size(), lo, hi, line);

    tb_check(offsets.size() > 0, "pre_jitter: no preamble seen", "jitter");
    tb_check(first_out == "", $sformatf("pre_jitter: offsets from %0d to %0d samples, bounds -%0d to %0d; first outside: %s",
                                        lo, hi, early, late, first_out), "jitter");
    tb_check(due > 0 && seen >= due - allowed, $sformatf(
             "pre_jitter: %0d of %0d preambles seen, %0d misses allowed; first miss %s", seen, due, allowed, first_miss),
             "jitter");

    // a preamble that is not seen is counted once, as weak, busy or missing
    if (allowed > 0) begin
      env.weak_max = due - seen;
      env.busy_max = due - seen;
      env.pre_miss_extra = due - seen;
    end
  endtask
