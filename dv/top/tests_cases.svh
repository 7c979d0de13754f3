// Cases from the review of the changes after the full-size runs

localparam int CASE_MISS_EARLY = 3000;  // samples by which the CR-4 preamble comes early

// STIMULUS
// A preamble with a random S2, so that it decodes weak, added onto the stream from transmitter sample 'at'
function automatic void case_burst(dln_cfg c, int at, real gain);
  dln_tx scratch = new(env.rng);
  bit [255:0] kept = env.tab.s2[c.s2_index];
  bit [255:0] sent;
  for (int w = 0; w < 8; w++) sent[32*w+:32] = env.rng.bits32();
  env.tab.s2[c.s2_index] = sent;
  scratch.add_preamble(c, c.s2_index);
  env.tab.s2[c.s2_index] = kept;
  foreach (env.tab.s2[j])
    if ($countones(sent ^ env.tab.s2[j]) <= 100)
      $fatal(1, "model: the burst's S2 is %0d from S2 %0d", $countones(sent ^ env.tab.s2[j]), j);
  foreach (scratch.s_re[m]) begin
    env.tx.s_re[at+m] += gain * scratch.s_re[m];
    env.tx.s_im[at+m] += gain * scratch.s_im[m];
  end
  env.mon.burst_start.push_back(at);
  // symbols that share samples with the burst have wrong cells, and are compared without failing
  foreach (env.tx.syms[i]) begin
    dln_sym s = env.tx.syms[i];
    if (s.start_tx - s.cfg.g < at + 2048 && s.start_tx + s.cfg.n > at) s.suspect = 1;
  end
  $display("burst: preamble with a random S2 at %0.2f of the signal's amplitude from input sample %0d", gain, at);
endfunction

// window advance of a symbol, A + B limited to G
function automatic int case_lead(dln_cfg c);
  int advance = c.g / 4;
  if (advance > 32) advance = 32;
  return (advance + c.backoff > c.g) ? c.g : advance + c.backoff;
endfunction

// a decoded preamble start within 'slack' samples of an input sample
function automatic bit case_decoded_near(int at, int slack);
  foreach (env.mon.pre_pos[i]) if (env.mon.pre_pos[i] >= at - slack && env.mon.pre_pos[i] <= at + slack) return 1;
  return 0;
endfunction

// firmware writes frame f's banked values once frame f-1 has been received
task automatic case_registers_each_frame(int from);
  for (int f = from; f < env.tx.frame_cfg.size(); f++) begin
    while (!(env.drv.sent >= frame_end_rx(f - 1) + 20)) @(negedge clk);
    env.fw.load_banked(env.tx.frame_cfg[f]);
  end
endtask

// MER of the symbols windowed after an input sample against the 3(b) bound, over those symbols together
function automatic void case_mer_after(int from, dln_cfg c, string what);
  int symbols = 0;
  real v2 = 0.0, e_dut = 0.0, e_model = 0.0, worst = 99.0, mer_dut, mer_model;
  foreach (env.sb.done_v2[seq]) begin
    dln_sym s = env.tx.syms[seq];
    real md, mm;
    if (s.start_tx < from || s.suspect) continue;
    md = 10.0 * $log10(env.sb.done_v2[seq] / env.sb.done_e_dut[seq]);
    mm = 10.0 * $log10(env.sb.done_v2[seq] / env.sb.done_e_model[seq]);
    if (md - mm < worst) worst = md - mm;
    v2 += env.sb.done_v2[seq];
    e_dut += env.sb.done_e_dut[seq];
    e_model += env.sb.done_e_model[seq];
    symbols++;
  end
  mer_dut = (e_dut > 0.0) ? 10.0 * $log10(v2 / e_dut) : 0.0;
  mer_model = (e_model > 0.0) ? 10.0 * $log10(v2 / e_model) : 0.0;
  $display("%s: %0d symbols from input sample %0d, core %0.2f dB, reference receiver %0.2f dB, worst symbol %0.2f dB",
           what, symbols, from, mer_dut, mer_model, worst);
  tb_check(symbols >= 2 * c.nsym, $sformatf("%s: %0d symbols after the settling point, at least %0d needed", what,
                                            symbols, 2 * c.nsym));
  tb_check(mer_dut >= mer_model - 0.5, $sformatf(
           "%s: core MER %0.2f dB after settling, more than 0.5 dB below the reference %0.2f dB", what, mer_dut, mer_model),
           "run_mer");
endfunction

// DR-22
// 1K, GI 1/128, one symbol a frame and TRACK.TOLERANCE of 3,300 samples, longer than a frame, so that every
// preamble window overlaps the windows of both neighbouring frames. Two whole warm frames, and the banked
// values changed for every frame. Frames of one symbol give the guard correlator no estimate, so the plan
// acquires on two frames of two symbols, which leave the guard adopted at the third preamble, and the count
// of one symbol adopted at the fourth.
task automatic t_case_dr22_tolerance();
  localparam int TOLERANCE = 3300;
  dln_cfg a = flat_cfg(10);
  dln_cfg b = flat_cfg(10);
  dln_cfg acq;
  dln_cfg list[$];
  int total = 40;
  a.gi_frac = 32;
  b.gi_frac = 32;
  a.nsym = 1;
  b.nsym = 1;
  a.trk_search = 0;
  b.trk_search = 0;
  b.dx = 6;
  b.dy = 2;
  b.dp2 = 6;
  b.independent = 1;
  list = '{a, b};
  env.setup(list, 0);
  acq = new a;
  acq.nsym = 2;
  acq.l_frame = 2048 + 2 * (acq.n + acq.g);
  tb_check(a.l_frame < TOLERANCE, $sformatf("test design: frame of %0d samples, tolerance %0d", a.l_frame, TOLERANCE));
  env.tx.add_idle(6000);
  env.tx.add_frame(a);
  env.tx.add_frame(acq);
  env.tx.add_frame(acq);
  for (int f = 3; f < total; f++) env.tx.add_frame((f % 2 == 0) ? a : b, -1, f == total - 1);
  run_plan();
  env.fw.wr(A_TRACK, (2 << 20) | (2 << 16) | TOLERANCE);
  fork
    case_registers_each_frame(3);
  join_none
  env.wait_done();
  tb_check(env.mon.in_track, "DR-22: tracking did not last to the end");
  tb_check(env.sb.first_seq >= 0 && env.tx.syms[env.sb.first_seq].frame < total - 12, "DR-22: the output started late or never");
endtask

// 1K, GI 1/128, seven symbols a frame at +20 ppm, two whole warm frames by the recommendation, and the banked
// values changed for every frame. The first P2 window of each warm frame completes before its verdict and is
// discarded unread, so its bank must not stay in use.
task automatic t_case_dr22_warm();
  dln_cfg a = loop_cfg(10);
  dln_cfg b = loop_cfg(10);
  dln_cfg list[$];
  int warm, total;
  a.nsym = 7;
  b.nsym = 7;
  a.gi_frac = 32;
  b.gi_frac = 32;
  a.ppm_tenths = 200;
  b.ppm_tenths = 200;
  a.cfo_frac_milli = 120;
  b.cfo_frac_milli = 120;
  b.qam16 = 0;
  list = '{a, b};
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.mon.words_on_track = 0;
  warm = env.fw.warm_frames(a);
  tb_check(warm == 2, $sformatf("test design: %0d warm frames, the case needs 2", warm));
  total = frames + warm + 6;
  env.tx.add_idle(env.rng.range(300, 1500));
  for (int f = 0; f < total; f++) env.tx.add_frame((f % 2 == 0) ? a : b, -1, f == total - 1);
  run_plan();
  fork
    case_registers_each_frame(1);
  join_none
  env.wait_done();
  tb_check(env.mon.tracks_seen > 0 && env.mon.estimate_zero, "test design: the rate estimate at TRACK is not 0");
endtask

// DR-23
// 1K, GI 1/128, tracking: a burst with the preamble's structure and a random S2 starts 40 samples before the
// preamble of one frame, inside its window. It is detected and decoded weak, and must not move the timing:
// at GI 1/128 a window 40 samples early would take samples of the symbol before it.
task automatic t_case_dr23();
  dln_cfg c = flat_cfg(10);
  dln_cfg list[$] = '{c};
  int burst_frame = frames - 4;
  int at;
  real gain = 1.5;
  void'($value$plusargs("BURST_GAIN=%f", gain));
  c.gi_frac = 32;
  c.nsym = 6;
  env.setup(list, 1);
  env.tx.add_idle(700);
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  at = env.tx.frame_start[burst_frame] - 40;
  case_burst(c, at, gain);
  env.weak_max = 2;
  env.busy_max = 1;
  run_plan();
  env.wait_done();
  // A window moved 36 samples early loses about 5 dB, and every symbol from the burst's frame on is held to
  // 0.5 dB of the reference receiver.
  check_symbol_mer(env.tx.frame_start[burst_frame], 0.5, c.nsym, "DR-23");
  tb_check(case_decoded_near(at, 8), $sformatf(
           "test design: no preamble decoded at the burst's start, input sample %0d (the case needs the false detection)", at));
  tb_check(env.mon.in_track, "DR-23: tracking did not last to the end");
  foreach (env.tx.syms[i])
    if (env.tx.syms[i].frame >= burst_frame && env.tx.syms[i].frame < frames && !env.tx.syms[i].suspect)
      tb_check(env.sb.done_sent.exists(i), $sformatf("DR-23: symbol frame %0d l %0d, after the burst, not output whole",
                                                     env.tx.syms[i].frame, env.tx.syms[i].l));
endtask

// CR-4
// Windows of the old timing behind an early preamble at P (last sample at or after P) that may reach the output,
// with FDI.INDEPENDENT at 0 and the output not stalled: at 1K, GI 1/128, one that ends at most 2,240 samples after
// P and is the last of its frame or whose successor ends at most 2,490 samples after P; from 8K up none.
function automatic bit case_may_escape(dln_sym s, int p, int lead);
  int ends = s.start_tx + s.cfg.n - lead;
  int next_ends = ends + s.cfg.n + s.cfg.g;
  if (s.cfg.fft_log2 == 10 && s.cfg.gi_frac == 32)
    return ends - p <= 2240 && (s.l == s.cfg.nsym - 1 || next_ends - p <= 2490);
  if (s.cfg.fft_log2 >= 13) return 0;
  $fatal(1, "model: no escape rule for 2^%0d with guard fraction %0d", s.cfg.fft_log2, s.cfg.gi_frac);
  return 0;
endfunction

// Output stall of the CR-4 case: tready falls while a symbol is output, late enough that the elastic buffer
// fills only near the end of the exchange that writes the symbol two after it into the cell buffer, and
// rises once LOCK is seen again. That symbol, read out whole before the report, then completes its write
// after tracking has started again.
task automatic case_cr4_stall(int v_seq, int q_from);
  while (!(env.sb.in_sym && env.sb.cur != null && env.sb.cur.seq == v_seq && env.sb.q >= q_from)) @(negedge clk);
  env.sink.hold = 1;
  $display("CR-4 stall: tready low from cycle %0d, input sample %0d", tif.cycle, env.drv.sent);
  while (env.mon.track_end_sent.size() == 0) @(negedge clk);
  while (!env.mon.prev_lock) @(negedge clk);
  env.sink.hold = 0;
  $display("CR-4 stall: tready high from cycle %0d, input sample %0d", tif.cycle, env.drv.sent);
endtask

// Tracking, then the preamble of one frame 3,000 samples early: the stream loses the 3,000 samples before
// it, so the windows that the old timing places behind its start hold preamble samples. Tracking ends at its
// strong decode (a timing miss) and acquisition starts again. Of the windows behind the preamble only those
// that the specification lets escape may reach the output, and they are compared without failing; the frame
// behind the preamble outputs nothing, and nothing is counted as a drop. With stall set the output stalls
// from before the report until the lock after it (case_cr4_stall).
task automatic t_case_cr4(int lg, bit stall = 0);
  dln_cfg c = flat_cfg(lg);
  dln_cfg list[$] = '{c};
  int early_frame = 7;
  int total = early_frame + 9;
  int p, old_start, lead, escape_open = 0, escape_shut = 0, escaped = 0, behind_out = 0;
  int v_seq = -1, q_from = 0, tail = 6;
  int unsigned cause, drops;
  real kept_re[$], kept_im[$];
  c.gi_frac = 32;
  c.nsym = (lg == 10) ? 6 : 4;
  if (lg > 11) c.dx = 6;
  env.setup(list, 1);
  if (lg > 11) long_prbs();
  env.tx.add_idle(700);
  add_frames(c, total);
  env.tx.add_frame(c, -1, 1);

  // cut the samples before the early preamble
  old_start = env.tx.frame_start[early_frame];
  p = old_start - CASE_MISS_EARLY;
  for (int n = 0; n < env.tx.s_re.size(); n++) begin
    if (n >= p && n < old_start) continue;
    kept_re.push_back(env.tx.s_re[n]);
    kept_im.push_back(env.tx.s_im[n]);
  end
  env.tx.s_re = kept_re;
  env.tx.s_im = kept_im;
  for (int f = early_frame; f < env.tx.frame_start.size(); f++) env.tx.frame_start[f] -= CASE_MISS_EARLY;
  lead = case_lead(c);
  foreach (env.tx.syms[i]) begin
    dln_sym s = env.tx.syms[i];
    if (s.frame >= early_frame) begin
      s.start_tx -= CASE_MISS_EARLY;
      // held behind the ending preamble and discarded
      if (s.frame == early_frame) s.forbid = 1;
    end else if (s.start_tx + s.cfg.n - lead > p) begin
      // behind the early preamble on the old timing
      if (case_may_escape(s, p, lead)) begin
        s.suspect = 1;
        escape_open++;
      end else begin
        s.forbid = 1;
        escape_shut++;
      end
    end
  end
  $display("CR-4: preamble of frame %0d at input sample %0d, %0d samples early; of the windows behind it %0d may escape, %0d must not",
           early_frame, p, CASE_MISS_EARLY, escape_open, escape_shut);
  env.lock_lost_min = 1;
  env.lock_lost_max = 1;
  env.sb.accounting = 0;
  env.sb.restart_frame.push_back(early_frame);
  env.check_words = 0;
  if (stall) begin
    // Stalled from cell q_from of the data symbol l = nsym - 5, the elastic buffer of 1,024 cells fills with
    // the rest of it and the first cells of l = nsym - 4, so the exchange that writes l = nsym - 3, the first
    // window behind the preamble, stops with about its last tail cells unwritten. Its output cannot begin
    // before the report, so it is taken back.
    void'($value$plusargs("STALL_TAIL=%d", tail));
    foreach (env.tx.syms[i]) begin
      dln_sym s = env.tx.syms[i];
      if (s.frame != early_frame - 1) continue;
      if (s.l == c.nsym - 5) begin
        v_seq = i;
        q_from = 2 * s.cd - 1024 - tail;
      end
      if (s.l == c.nsym - 3 && s.suspect) begin
        s.suspect = 0;
        s.forbid = 1;
        escape_open--;
        escape_shut++;
      end
    end
    tb_check(v_seq >= 0 && q_from > 0 && q_from < env.tx.syms[v_seq].cd,
             $sformatf("CR-4 stall: no stall point (cell %0d)", q_from));
    $display("CR-4 stall: from cell %0d of frame %0d l %0d, %0d cells a symbol; %0d may escape, %0d must not",
             q_from, early_frame - 1, c.nsym - 5, env.tx.syms[v_seq].cd, escape_open, escape_shut);
    env.sb.max_lag_extra = 400000;
  end
  run_plan();
  if (stall) fork
    case_cr4_stall(v_seq, q_from);
  join_none
  env.wait_done();

  env.apb.read(A_LOCK_CAUSE, cause);
  env.apb.read(A_CNT_DROP_SYM, drops);
  tb_check(cause[2:0] == 1, $sformatf("CR-4: LOCK_CAUSE %0d, expected 1 (timing miss)", cause[2:0]));
  tb_check(drops == 0, $sformatf("CR-4: CNT_DROP_SYM %0d, expected none", drops));
  tb_check(env.mon.track_end_sent.size() > 0 && env.mon.track_end_sent[0] >= p,
           "CR-4: tracking did not end at the early preamble");
  foreach (env.tx.syms[i]) begin
    dln_sym s = env.tx.syms[i];
    if (s.frame == early_frame - 1 && s.suspect && env.sb.done_sent.exists(i)) escaped++;
    if (s.forbid && env.sb.done_sent.exists(i)) behind_out++;
    // every symbol of the frames between the first output and the early preamble is output whole
    if (env.sb.first_seq >= 0 && i >= env.sb.first_seq && s.frame < early_frame && !s.suspect && !s.forbid)
      tb_check(env.sb.done_sent.exists(i), $sformatf("CR-4: symbol frame %0d l %0d before the early preamble not output",
                                                     s.frame, s.l));
  end
  $display("CR-4: %0d windows behind the early preamble reached the output (at most %0d allowed), %0d that must not",
           escaped, escape_open, behind_out);
  tb_check(behind_out == 0, $sformatf("CR-4: %0d symbols behind the early preamble that cannot escape were output",
                                      behind_out));
  tb_check(env.mon.track_start_sent.size() >= 2, "CR-4: tracking did not start again");
  tb_check(env.sb.last_seq >= 0 && env.tx.syms[env.sb.last_seq].frame > early_frame,
           "CR-4: no symbol output after re-acquisition");
endtask

// DR-24
// 32K (or 16K), GI 1/128, three symbols a frame on the twelve-tap channel with the clock 45 ppm fast or 50 ppm
// slow and the loops on, MER_CTRL's loss of lock at 15 dB. One pair a frame, so the loops settle 60 frames
// after TRACK starts. Tracking must hold from the first TRACK, and the MER after the settling point must be
// within the 3(b) bound. At 32K the rule's span at lock (three frames) gives a nonzero estimate from about
// 26 ppm; at 16K the span is under 2^18 samples, so the estimate is 0.
task automatic t_case_dr24(int lg, int ppm_tenths);
  dln_cfg c = loop_cfg(lg);
  dln_cfg list[$] = '{c};
  int from;
  int unsigned cause;
  bit first_zero = 0;
  c.fft_log2 = lg;
  c.channel = CH_TWELVE;
  c.gi_frac = 32;
  c.dx = 6;
  c.dy = 4;
  c.nsym = 3;
  c.backoff = 32;
  c.ppm_tenths = ppm_tenths;
  c.cfo_frac_milli = 180;
  c.mer_ctrl = mer_loss_ctrl();
  env.setup(list, 1);
  long_prbs();
  env.mer_margin = -1.0;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  // frames beyond the loop tests' six for acquisition, which takes up to eight at 16K and nine at 32K
  add_frames(c, loop_frames(c) + ((lg == 15) ? 6 : 3));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  full_check_model();
  fork
    poll_words(7 * c.n / 4);
    mark_first_frame("DR-24");
    begin
      while (env.mon.tracks_seen == 0) @(negedge clk);
      first_zero = env.mon.estimate_zero;
    end
  join_none
  env.wait_done();
  full_check_acquired(c);
  $display("DR-24: acquisition rate estimate at the first TRACK %s", first_zero ? "0" : "nonzero");
  if (lg < 15) tb_check(first_zero, "test design: the rate estimate at the first TRACK is not 0");
  env.apb.read(A_LOCK_CAUSE, cause);
  tb_check(env.mon.tracks_seen == 1 && env.mon.track_end_sent.size() == 0, $sformatf(
           "DR-24: tracking ended, LOCK_CAUSE %0d (state history%s)", cause[2:0], env.mon.history));
  from = settle_point(LOOP_SETTLE_PAIRS);
  env.rate_from = from;
  check_word_steps(from, track_until(), "DR-24");
  case_mer_after(from, c, "DR-24");
endtask

// DR-13 at 32K, GI 1/16, twelve symbols a frame at +20 ppm: once the loops have settled, a 0.86-carrier jump at the
// bottom of a fade for MER_CTRL's 8 pairs ends tracking, and RATE_WORD must then still be within the tracking
// accuracy of the channel, because pairs held back by their quarter ratio move nothing
task automatic t_case_dr13_32k();
  localparam int LOSS_PAIRS = 8;
  dln_cfg c = loop_cfg(15);
  dln_cfg list[$] = '{c};
  int fade_frame = 11;
  int period, fade_sym, last_suspect, deadline, end_sent, threshold;
  int unsigned cause, rate_end = 0;
  real exp_rate, err_end;
  bit rate_read = 0;
  c.gi_frac = 256;
  c.dx = 6;
  c.ppm_tenths = 200;
  c.cfo_frac_milli = 100;
  threshold = int'(65536.0 / (10.0 ** (MER_LOSS_DB / 10.0)));
  c.mer_ctrl = MER_AVERAGE_LOG2 | (threshold << 8) | (LOSS_PAIRS << 24);
  env.setup(list, 1);
  long_prbs();
  env.mer_margin = 0.5;
  env.check_words = 0;
  env.mon.words_on_track = 0;
  env.sb.accounting = 0;
  env.lock_lost_min = 1;
  env.lock_lost_max = 1;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, fade_frame + 3);
  env.tx.add_frame(c, -1, 1);
  period = c.n + c.g;
  fade_sym = 0;
  foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == fade_frame && env.tx.syms[i].l == 4) fade_sym = i;
  env.ch.fade_at = env.tx.syms[fade_sym].start_tx - c.g;
  env.ch.fade_len = 2 * period;
  env.ch.fade_depth = 0.01;
  env.ch.jump_at = env.ch.fade_at + period;
  env.ch.jump = 0.86 / c.n;
  deadline = pair_end(env.ch.jump_at, LOSS_PAIRS) + 2 * period;
  last_suspect = fade_sym;
  foreach (env.tx.syms[i]) if (env.tx.syms[i].start_tx - c.g <= deadline) last_suspect = i;
  for (int i = fade_sym; i <= last_suspect; i++) env.tx.syms[i].suspect = 1;
  $display("DR-13 32K: fade from input sample %0d, jump of 0.86 carrier at %0d, loss due by %0d", env.ch.fade_at,
           env.ch.jump_at, deadline);
  run_plan();
  fork
    poll_words(7 * c.n / 4);
    begin
      while (env.mon.track_end_sent.size() == 0) @(negedge clk);
      env.apb.read(A_RATE_WORD, rate_end);
      rate_read = 1;
    end
  join_none
  env.wait_done();

  env.apb.read(A_LOCK_CAUSE, cause);
  tb_check(cause[2:0] == 4, $sformatf("DR-13 32K: LOCK_CAUSE %0d, expected 4 (low MER)", cause[2:0]));
  tb_check(settle_point(LOOP_SETTLE_PAIRS) < env.ch.fade_at, $sformatf(
           "test design: the loops settle at input sample %0d, after the fade at %0d", settle_point(LOOP_SETTLE_PAIRS),
           env.ch.fade_at));
  if (env.mon.track_end_sent.size() == 0 || !rate_read) begin
    tb_error("DR-13 32K: tracking never ended after the jump");
    return;
  end
  end_sent = env.mon.track_end_sent[0];
  tb_check(end_sent >= env.ch.fade_at && end_sent <= deadline, $sformatf(
           "DR-13 32K: tracking ended at input sample %0d, outside the fade at %0d to the deadline %0d", end_sent,
           env.ch.fade_at, deadline));
  check_trace(settle_point(LOOP_SETTLE_PAIRS), env.ch.fade_at, LOOP_FREQ_RMS, LOOP_RATE_RMS, 0.0, "DR-13 32K before the fade");
  exp_rate = c.ppm_tenths / 10.0 * 4294.967296;
  err_end = ($signed(rate_end) - exp_rate) / 4294.967296;
  $display("DR-13 32K: tracking ended at input sample %0d, RATE_WORD %0d then, %0.2f ppm off the channel", end_sent,
           $signed(rate_end), err_end);
  tb_check(rabs(err_end) <= LOOP_RATE_RMS, $sformatf(
           "DR-13 32K: RATE_WORD %0d when tracking ended is %0.2f ppm off the channel, at most %0.1f", $signed(rate_end),
           err_end, LOOP_RATE_RMS));
endtask

// DR-26
// 8K with a CP list of 20 entries 340 carriers apart, none within N/32 of another, so the integer search has no
// pair to measure. The carrier moves by one carrier at the fifth preamble, once the guard is adopted, where only
// a decode's integer offset (zero here) or the integer search could take it out. The core must report the list
// as CFG_ERR bit 6 and end the lock with LOCK_CAUSE 5 at every acquisition, never entering TRACK.
task automatic t_case_dr26();
  localparam int ENTRIES = 20;
  localparam int SPACING = 340;
  dln_cfg c = flat_cfg(13);
  dln_cfg list[$] = '{c};
  int unsigned cause, cfg_err, status, offset;
  int k, frame_at = -1;
  real cw, exp_freq;
  c.gi_frac = 128;
  c.nsym = 4;
  c.trk_range = 8;
  env.setup(list, 0);
  long_prbs();
  env.tab.cp_k.delete();
  k = 100;
  for (int i = 0; i < ENTRIES; i++) begin
    while ((k + c.ksp) % c.dx == 0) k++;
    foreach (env.tab.tr_k[j]) if (env.tab.tr_k[j] == k) $fatal(1, "model: CP %0d is a reserved tone", k);
    env.tab.cp_k.push_back(k);
    k += SPACING;
  end
  tb_check(env.tab.cp_k[ENTRIES-1] < c.c - 1, "test design: the CP list runs past the carriers");
  c.taps_even = 0;
  c.pn_len = 0;
  c.derive(env.rng);
  foreach (c.cd_phase[r])
    if (c.cd_phase[r] != c.cd_data) $fatal(1, "model: phase %0d has %0d data cells, phase 0 has %0d", r, c.cd_phase[r], c.cd_data);
  env.tx.add_idle(700);
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  foreach (env.tx.syms[i]) env.tx.syms[i].forbid = 1;
  env.ch.jump_at = env.tx.frame_start[4];
  env.ch.jump = 1.0 / c.n;
  env.mon.words_on_track = 0;
  env.check_words = 0;
  env.min_cells = 0;
  env.lock_lost_min = 1;
  env.lock_lost_max = 1000;
  env.cfg_err_allow = 32'h40;
  run_plan();
  cw = carrier_word(c);
  exp_freq = (c.cfo_int + c.cfo_frac_milli / 1000.0 + 1.0) * cw;
  fork
    begin
      while (env.mon.prev_state != ST_FRAME) @(negedge clk);
      frame_at = env.drv.sent;
    end
    forever begin
      int unsigned st, freq;
      while (!(env.mon.in_track)) @(negedge clk);
      env.apb.read(A_FREQ_WORD, freq);
      env.mon.check_once(rabs($signed(freq) - exp_freq) < 0.5 * cw, $sformatf(
                         "DR-26: TRACK entered with FREQ_WORD %0.3f carriers off the channel", ($signed(freq) - exp_freq) / cw));
      while (env.mon.in_track) @(negedge clk);
    end
  join_none
  env.wait_done();
  tb_check(frame_at >= 0 && frame_at < env.ch.jump_at, $sformatf(
           "test design: FRAME entered at input sample %0d, not before the carrier moves at %0d", frame_at, env.ch.jump_at));
  env.apb.read(A_LOCK_CAUSE, cause);
  env.apb.read(A_CFG_ERR, cfg_err);
  env.apb.read(A_IRQ_STATUS, status);
  env.apb.read(A_TRK_OFFSET, offset);
  $display("DR-26: LOCK_CAUSE %0d, CFG_ERR 0x%02x, IRQ_STATUS 0x%03x, TRK_OFFSET %0d, state history%s", cause[2:0],
           cfg_err, status, signed7(offset), env.mon.history);
  tb_check(cause[2:0] == 5, $sformatf("DR-26: LOCK_CAUSE %0d, expected 5 (continual-pilot list)", cause[2:0]));
  tb_check(cfg_err == 32'h40 && status[IRQ_CFG_ERR], $sformatf(
           "DR-26: CFG_ERR 0x%02x, IRQ_STATUS 0x%03x, expected CFG_ERR bit 6 (CP_PAIR) alone with its interrupt", cfg_err,
           status));
  tb_check(signed7(offset) == 0, $sformatf("DR-26: TRK_OFFSET %0d, the search gave a result", signed7(offset)));
  tb_check(env.mon.track_start_sent.size() == 0, $sformatf("DR-26: TRACK entered (state history%s)", env.mon.history));
  tb_check(env.sb.symbols == 0, $sformatf("DR-26: %0d symbols output with the offset unsearched", env.sb.symbols));
endtask

// GUARD FRACTION
// 32K, GI 1/128, long-echo profile, twelve symbols a frame with the loops on and the receiver clock 50 ppm fast or
// slow: the checks of the 32K 3(b) runs with the loops. FREQ_WORD at the start of TRACK, which the guard
// correlator's fraction decides, is held to the monitor's 0.1 carrier.
task automatic t_case_guard_frac(int ppm_tenths);
  dln_cfg c = full_cfg(15, CH_LONG_ECHO, FULL_GI_1_128, 12);
  dln_cfg list[$] = '{c};
  c.backoff = 32;
  c.trk_loops = TRK_LOOP_ENABLE | TRK_SHIFTS;
  c.ppm_tenths = ppm_tenths;
  c.cfo_frac_milli = 150;
  env.check_out_start = 1;
  env.ref_from_input = 1;
  env.setup(list, 1);
  env.mer_margin = -1.0;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  full_check_model();
  fork
    mark_first_frame("guard fraction");
  join_none
  env.wait_done();
  full_check_acquired(c);
  env.rate_from = settle_point(LOOP_SETTLE_PAIRS);
  case_mer_after(env.rate_from, c, "guard fraction");
endtask

// DR-17
// 16K, GI 1/32, three symbols a frame, tracking: a burst with the preamble's structure and a random S2 starts
// 2,500 samples before frame k's preamble, outside its window and past the detector's hold-off of one preamble
// length. Its capture comes while the frame's last symbol is transformed, so its decode waits for the engine and
// is still running when the real preamble is detected inside the window. The real preamble finds the capture banks
// busy: that confirms the frame start, adopts the values written for frame k, and ends the hold of frame k's
// symbols, which are output. At 1K and 8K a decode ends before a preamble past the hold-off is detected.
task automatic t_case_dr17_busy();
  dln_cfg a = hold_cfg(14);
  dln_cfg b = hold_cfg(14);
  dln_cfg list[$];
  int busy_frame = frames - 3;
  int lead = 2500;
  real gain = 1.0;
  void'($value$plusargs("BURST_LEAD=%d", lead));
  void'($value$plusargs("BURST_GAIN=%f", gain));
  b.dp2 = 6;
  b.qam16 = 0;
  list = '{a, b};
  env.setup(list, 1);
  long_prbs();
  env.tx.add_idle(700);
  add_frames(a, busy_frame);
  add_frames(b, 3);
  env.tx.add_frame(b, -1, 1);
  case_burst(a, env.tx.frame_start[busy_frame] - lead, gain);
  env.busy_min = 1;
  env.busy_max = 1;
  env.weak_max = 1;
  run_plan();
  fork
    begin
      while (!(env.drv.sent >= frame_end_rx(busy_frame - 1) + 20)) @(negedge clk);
      env.fw.load_banked(b);
    end
  join_none
  env.wait_done();
  tb_check(case_decoded_near(env.tx.frame_start[busy_frame] - lead, 8),
           "test design: the burst was not decoded, so it cannot have held the banks");
  tb_check(env.mon.in_track, "DR-17: tracking did not last to the end");
  foreach (env.tx.syms[i])
    if (env.tx.syms[i].frame == busy_frame)
      tb_check(env.sb.done_sent.exists(i), $sformatf(
               "DR-17: symbol l %0d of the frame whose preamble found the banks busy not output whole", env.tx.syms[i].l));
endtask
