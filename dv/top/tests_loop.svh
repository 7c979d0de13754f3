// Tests of the tracking loops, the channel estimator and the output under stalls

// LOOP SETTINGS
localparam real SAMPLE_RATE = 64.0e6 / 7.0;  // samples per second in an 8 MHz channel
localparam int unsigned TRK_LOOP_ENABLE = 32'h200;
localparam int unsigned TRK_SHIFTS = 32'h30162000;  // recommended Kpf 2, Kif 6, Kpr 1, Kir 0, Kc 3
localparam int LOOP_SETTLE_PAIRS = 60;
localparam real LOOP_FREQ_RMS = 0.002;  // carriers
localparam real LOOP_RATE_RMS = 2.0;  // ppm
localparam real LOOP_RAMP = 0.002;  // largest drift followed, carriers per symbol
localparam real LOOP_RAMP_LAG = 0.006;  // carriers
localparam int MER_AVERAGE_LOG2 = 1;
localparam int MER_LOSS_COUNT = 4;
localparam real MER_LOSS_DB = 15.0;

// WORD TRACE
// FREQ_WORD, RATE_WORD, PHASE_WORD and MER polled over APB while the plan runs
int unsigned trace_freq[$], trace_rate[$], trace_phase[$], trace_mer[$];
int trace_sent[$];

task automatic poll_words(int period);
  int unsigned f, r, p, m;
  forever begin
    repeat (period) @(negedge clk);
    if (env.apb.in_reset || !env.mon.enabled) continue;
    env.apb.read(A_FREQ_WORD, f);
    env.apb.read(A_RATE_WORD, r);
    env.apb.read(A_PHASE_WORD, p);
    if (env.base.mer_ctrl != 0) env.apb.read(A_MER, m);
    trace_freq.push_back(f);
    trace_rate.push_back(r);
    trace_phase.push_back(p);
    trace_mer.push_back(m);
    trace_sent.push_back(env.drv.sent);
  end
endtask

function automatic real carrier_word(dln_cfg c);
  return 4294967296.0 / c.n;
endfunction

// channel offset in frequency-word units at an input sample
function automatic real offset_word(int sent);
  real f0 = (env.base.cfo_int + env.base.cfo_frac_milli / 1000.0) / env.base.n;
  return env.ch.offset_at(f0, sent) * 4294967296.0;
endfunction

// pairs of consecutive data symbols of one frame whose windows follow an input sample
function automatic int pair_end(int from, int pairs);
  int count = 0;
  for (int i = 1; i < env.tx.syms.size(); i++) begin
    dln_sym s = env.tx.syms[i];
    dln_sym p = env.tx.syms[i-1];
    if (p.start_tx - p.cfg.g < from || p.frame != s.frame || s.l <= s.cfg.np2) continue;
    count++;
    if (count == pairs) return s.start_tx + s.cfg.n;
  end
  return 1 << 30;
endfunction

// input sample from which the loops must have settled: the stated pairs after TRACK starts, then the
// pair's readout and update, which take effect in the next guard interval
function automatic int settle_point(int pairs, int track = 0);
  if (env.mon.track_start_sent.size() <= track) return 1 << 30;
  return pair_end(env.mon.track_start_sent[track], pairs) + 2 * (env.base.n + env.base.g);
endfunction

// words after the settling point against the channel: RMS in carriers and ppm, and the largest frequency error
function automatic void check_trace(int from, int to_sent, real freq_rms, real rate_rms, real freq_max, string what);
  int n = 0;
  real worst_f = 0.0, worst_r = 0.0, sum_f = 0.0, sum_r = 0.0;
  real cw = carrier_word(env.base);
  real exp_rate = env.base.ppm_tenths / 10.0 * 4294.967296;
  foreach (trace_sent[i]) begin
    real df, dr;
    if (trace_sent[i] < from || trace_sent[i] >= to_sent) continue;
    df = ($signed(trace_freq[i]) - offset_word(trace_sent[i])) / cw;
    dr = ($signed(trace_rate[i]) - exp_rate) / 4294.967296;
    if (rabs(df) > rabs(worst_f)) worst_f = df;
    if (rabs(dr) > rabs(worst_r)) worst_r = dr;
    sum_f += df * df;
    sum_r += dr * dr;
    n++;
    if (freq_max > 0.0)
      tb_check(rabs(df) <= freq_max, $sformatf("%s: FREQ_WORD %0d at input sample %0d is %0.4f carriers off the channel",
                                               what, $signed(trace_freq[i]), trace_sent[i], df));
  end
  if (n == 0) begin
    tb_error($sformatf("%s: no word reading between input samples %0d and %0d", what, from, to_sent));
    return;
  end
  $display("%s: %0d word readings from input sample %0d, FREQ_WORD RMS %0.5f worst %0.5f carriers, RATE_WORD RMS %0.2f worst %0.2f ppm",
           what, n, from, $sqrt(sum_f / n), worst_f, $sqrt(sum_r / n), worst_r);
  tb_check($sqrt(sum_f / n) <= freq_rms, $sformatf("%s: FREQ_WORD RMS error %0.5f carriers after settling, at most %0.4f",
                                                   what, $sqrt(sum_f / n), freq_rms));
  tb_check($sqrt(sum_r / n) <= rate_rms, $sformatf("%s: RATE_WORD RMS error %0.2f ppm after settling, at most %0.1f", what,
                                                   $sqrt(sum_r / n), rate_rms));
  tb_check(n >= 8, $sformatf("%s: only %0d word readings after the settling point", what, n));
endfunction

// Steps of FREQ_WORD and RATE_WORD between consecutive readings after the settling point. A settled loop on a
// static channel moves its words by far less than the tracking accuracy from one pair to the next, so a step
// beyond that figure is a jump of the loop, whatever the channel.
function automatic void check_word_steps(int from, int to_sent, string what);
  int steps = 0;
  real worst_f = 0.0, worst_r = 0.0;
  real cw = carrier_word(env.base);
  for (int i = 1; i < trace_sent.size(); i++) begin
    real df, dr;
    if (trace_sent[i-1] < from || trace_sent[i] >= to_sent) continue;
    df = $signed(trace_freq[i] - trace_freq[i-1]) / cw;
    dr = ($signed(trace_rate[i]) - $signed(trace_rate[i-1])) / 4294.967296;
    if (rabs(df) > rabs(worst_f)) worst_f = df;
    if (rabs(dr) > rabs(worst_r)) worst_r = dr;
    steps++;
  end
  $display("%s: %0d word steps from input sample %0d, largest FREQ_WORD step %0.5f carrier, RATE_WORD step %0.3f ppm",
           what, steps, from, worst_f, worst_r);
  tb_check(steps >= 8, $sformatf("%s: only %0d word steps after the settling point", what, steps));
  tb_check(rabs(worst_f) <= LOOP_FREQ_RMS, $sformatf("%s: FREQ_WORD steps by %0.5f carrier after settling, more than %0.3f",
                                                     what, worst_f, LOOP_FREQ_RMS), "words");
  tb_check(rabs(worst_r) <= LOOP_RATE_RMS, $sformatf("%s: RATE_WORD steps by %0.3f ppm after settling, more than %0.1f",
                                                     what, worst_r, LOOP_RATE_RMS), "words");
endfunction

// end of tracking as the monitor saw it, or the end of the input
function automatic int track_until(int track = 0);
  return (env.mon.track_end_sent.size() > track) ? env.mon.track_end_sent[track] : env.drv.sent;
endfunction

// every symbol output whole after the settling point within the MER bound of the reference receiver on its cells
function automatic void check_symbol_mer(int from, real margin, int min_symbols, string what);
  int n = 0, bad = 0;
  real worst = 99.0;
  bit show = $test$plusargs("SHOW_MER");
  foreach (env.sb.done_v2[seq]) begin
    dln_sym s = env.tx.syms[seq];
    real md, mm;
    // a symbol's bound takes the reference receiver on the core's own window and words where the monitor saw them
    md = 10.0 * $log10(env.sb.done_v2[seq] / env.sb.done_e_dut[seq]);
    mm = 10.0 * $log10(env.sb.done_v2[seq] / (env.sb.done_e_dec.exists(seq) ? env.sb.done_e_dec[seq] :
                                              env.sb.done_e_model[seq]));
    if (show) $display("%s: symbol frame %0d l %0d at input sample %0d, MER %0.2f dB, reference %0.2f dB", what, s.frame, s.l,
                       s.start_tx, md, mm);
    if (s.start_tx < from) continue;
    n++;
    if (md - mm < worst) worst = md - mm;
    if (md < mm - margin) begin
      bad++;
      tb_error($sformatf("%s: symbol frame %0d l %0d MER %0.2f dB, reference receiver %0.2f dB", what, s.frame, s.l,
                         md, mm), "symbol_mer");
      env.sb.note_failure($sformatf("symbol frame %0d l %0d MER %0.2f dB against %0.2f dB", s.frame, s.l, md, mm));
    end
  end
  n_checks++;
  $display("%s: %0d symbols after input sample %0d, %0d outside %0.1f dB, worst %0.2f dB from the reference", what, n,
           from, bad, margin, worst);
  tb_check(n >= min_symbols, $sformatf("%s: %0d symbols after the settling point, at least %0d needed", what, n,
                                       min_symbols));
endfunction

// flat channel, 12 symbols a frame so that a frame holds 10 pairs, and a reference receiver that sees the
// core's own noise
function automatic dln_cfg loop_cfg(int lg);
  dln_cfg c = flat_cfg(lg);
  c.trk_loops = TRK_LOOP_ENABLE | TRK_SHIFTS;
  c.nsym = 12;
  void'($value$plusargs("LG=%d", c.fft_log2));
  env.ref_from_input = 1;
  env.check_out_start = 1;
  return c;
endfunction

// frames for acquisition, the settling pairs and three more frames
function automatic int loop_frames(dln_cfg c);
  int pairs = c.nsym - c.np2 - 1;
  return 6 + (LOOP_SETTLE_PAIRS + pairs - 1) / pairs + 3;
endfunction

// words and every symbol after the settling time; the acquisition check of the words is the monitor's
task automatic loop_finish(real freq_max, string what);
  int from = settle_point(LOOP_SETTLE_PAIRS);
  check_trace(from, track_until(), LOOP_FREQ_RMS, LOOP_RATE_RMS, freq_max, what);
  check_symbol_mer(from, 0.5, 2 * env.base.nsym, what);
endtask

// where sync's rate estimate at the first start of TRACK is 0, as the rule allows, the rate loop starts from the
// whole clock offset and the first output frame's cells may miss the MER figure, so they are compared but not
// failed; the output begins after the firmware's warm frames
task automatic mark_first_frame(string what);
  int first_frame = -1;
  while (env.mon.tracks_seen == 0) @(negedge clk);
  if (!env.mon.estimate_zero || env.base.ppm_tenths == 0) return;
  foreach (env.tx.syms[i])
    if (first_frame < 0 && env.tx.syms[i].l == 0 && env.tx.syms[i].start_tx > env.mon.track_start_sent[0])
      first_frame = env.tx.syms[i].frame + env.fw.warm_frames(env.base);
  foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == first_frame) env.tx.syms[i].suspect = 1;
  $display("%s: frame %0d, the first output, compared without failing", what, first_frame);
endtask

// MER loss of lock at MER_LOSS_DB for MER_LOSS_COUNT measured pairs
function automatic int unsigned mer_loss_ctrl();
  int threshold = int'(65536.0 / (10.0 ** (MER_LOSS_DB / 10.0)));
  return MER_AVERAGE_LOG2 | (threshold << 8) | (MER_LOSS_COUNT << 24);
endfunction

// SAMPLE CLOCK
// a receiver clock ppm_tenths / 10 ppm off the transmitter's
task automatic t_loop_ppm(int ppm_tenths);
  dln_cfg c = loop_cfg(13);
  dln_cfg list[$] = '{c};
  c.ppm_tenths = ppm_tenths;
  c.cfo_frac_milli = 180;
  env.setup(list, 1);
  // at 1K and 2K the rate word enters TRACK at 0 and the loop takes the whole offset
  if (c.fft_log2 <= 11) env.mon.words_on_track = 0;
  env.mer_margin = 0.5;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  fork
    poll_words(7 * c.n / 2);
    mark_first_frame($sformatf("%0.1f ppm", ppm_tenths / 10.0));
  join_none
  env.wait_done();
  loop_finish(0.0, $sformatf("%0.1f ppm", ppm_tenths / 10.0));
endtask

// WARM FRAMES
// 2K at +20 ppm, where the rate estimate is 0, with six symbols a frame: the firmware's whole warm frames output
// nothing, the output starts at the first P2 symbol after them, and every output frame is within the MER bound
task automatic t_warm_frames();
  dln_cfg c = loop_cfg(11);
  dln_cfg list[$] = '{c};
  c.nsym = 6;
  c.gi_frac = 256;
  c.ppm_tenths = 200;
  c.cfo_frac_milli = 120;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.mon.words_on_track = 0;
  tb_check(env.fw.warm_frames(c) >= 2, $sformatf("warm frames: %0d, the test needs at least 2",
                                                  env.fw.warm_frames(c)));
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames + env.fw.warm_frames(c));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  env.wait_done();
endtask

// 1K, GI 1/128, with six symbols a frame at +20 ppm, where the rate estimate is 0. The first P2 window of each
// warm frame completes before that frame's preamble is decoded, so it is discarded unread. After the warm frames a
// new register set is written for a later frame, whose start must adopt it: a shadow bank left in use by a
// discarded window would show as that frame's cells computed with the old set or as missing symbols.
task automatic t_warm_frames_1k();
  dln_cfg a = loop_cfg(10);
  dln_cfg b = loop_cfg(10);
  dln_cfg list[$];
  int warm, change_frame, first_frame;
  bit b_seen = 0;
  a.nsym = 6;
  b.nsym = 6;
  a.gi_frac = 32;
  b.gi_frac = 32;
  a.ppm_tenths = 200;
  b.ppm_tenths = 200;
  a.cfo_frac_milli = 120;
  b.cfo_frac_milli = 120;
  list = '{a, b};
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.mon.words_on_track = 0;
  warm = env.fw.warm_frames(a);
  tb_check(warm >= 2, $sformatf("warm frames: %0d, the test needs at least 2", warm));
  change_frame = frames + warm;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(a, change_frame);
  add_frames(b, 3);
  env.tx.add_frame(b, -1, 1);
  run_plan();
  fork
    begin
      while (!(env.drv.sent >= frame_end_rx(change_frame - 1) + 20)) @(negedge clk);
      $display("warm 1k: second register set written at input sample %0d for frame %0d", env.drv.sent, change_frame);
      env.fw.load_banked(b);
    end
  join_none
  env.wait_done();
  tb_check(env.mon.tracks_seen > 0 && env.mon.estimate_zero, "the rate estimate at the first TRACK is not 0");
  tb_check(env.sb.first_seq >= 0, "no symbol output");
  if (env.sb.first_seq >= 0) begin
    first_frame = env.tx.syms[env.sb.first_seq].frame;
    tb_check(first_frame < change_frame, $sformatf(
             "output starts with frame %0d, not before frame %0d of the second register set", first_frame,
             change_frame));
  end
  foreach (env.tx.syms[i])
    if (env.tx.syms[i].frame == change_frame && env.tx.syms[i].l == 0)
      b_seen = env.tx.syms[i].seq <= env.sb.last_seq;
  tb_check(b_seen, $sformatf("the first symbol of frame %0d, the first of the second register set, is not output",
                             change_frame));
endtask

// CARRIER RAMP
// the carrier drifts at the largest rate the loops follow, from the start of the input
task automatic t_loop_ramp();
  dln_cfg c = loop_cfg(13);
  dln_cfg list[$] = '{c};
  real ramp = LOOP_RAMP;
  void'($value$plusargs("RAMP=%f", ramp));
  c.cfo_frac_milli = -150;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.check_words = 0;
  env.mon.words_on_track = 0;
  env.ch.drift = ramp / c.n / (c.n + c.g);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  $display("ramp: %0.4f carriers per symbol period, %0.1f Hz/s", ramp, env.ch.drift * SAMPLE_RATE * SAMPLE_RATE);
  run_plan();
  fork
    poll_words(7 * c.n / 2);
  join_none
  env.wait_done();
  loop_finish(LOOP_RAMP_LAG, "ramp");
endtask

// DR-9
// 1K, GI 1/16, loops on: a carrier phase step at every preamble is seen only by the pair across the preamble
task automatic t_loop_dr9();
  dln_cfg c = loop_cfg(10);
  dln_cfg list[$] = '{c};
  int from, to_sent, checked, changes;
  real cw, worst_f, worst_p;
  c.gi_frac = 256;
  c.cfo_frac_milli = 220;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c) + 2);
  env.tx.add_frame(c, -1, 1);
  // steps of 0.3 to 0.45 turn, either sign, from the second frame on
  for (int f = 1; f < env.tx.frame_start.size(); f++) begin
    real t = 0.3 + 0.15 * env.rng.uniform();
    env.ch.step_at.push_back(env.tx.frame_start[f]);
    env.ch.step_turns.push_back(env.rng.range(0, 1) ? t : -t);
  end
  run_plan();
  fork
    poll_words(40);
  join_none
  env.wait_done();
  from = settle_point(LOOP_SETTLE_PAIRS);
  to_sent = track_until();
  cw = carrier_word(c);
  check_trace(from, to_sent, LOOP_FREQ_RMS, LOOP_RATE_RMS, 0.0, "DR-9");
  // FREQ_WORD and PHASE_WORD from a symbol before each preamble to three symbols after it
  worst_f = 0.0;
  worst_p = 0.0;
  checked = 0;
  for (int f = 1; f < env.tx.frame_start.size(); f++) begin
    int a = env.tx.frame_start[f] - (c.n + c.g);
    int b = env.tx.frame_start[f] + 2048 + 3 * (c.n + c.g);
    int unsigned f0 = 0, p0 = 0;
    real span_f = 0.0, span_p = 0.0;
    bit any = 0;
    if (a < from || b >= to_sent) continue;
    foreach (trace_sent[i]) begin
      if (trace_sent[i] < a || trace_sent[i] > b) continue;
      if (!any) begin
        f0 = trace_freq[i];
        p0 = trace_phase[i];
        any = 1;
      end
      if (rabs(($signed(trace_freq[i]) - $signed(f0)) / cw) > span_f) span_f = rabs(($signed(trace_freq[i]) - $signed(f0)) / cw);
      if (rabs($signed(16'(trace_phase[i] - p0)) / 65536.0) > span_p) span_p = rabs($signed(16'(trace_phase[i] - p0)) / 65536.0);
    end
    if (!any) continue;
    checked++;
    if (span_f > worst_f) worst_f = span_f;
    if (span_p > worst_p) worst_p = span_p;
    tb_check(span_f <= 0.01, $sformatf("DR-9: FREQ_WORD moves %0.4f carriers around the preamble of frame %0d (phase step %0.2f turn)",
                                       span_f, f, env.ch.step_turns[f-1]));
    tb_check(span_p <= 0.01, $sformatf("DR-9: PHASE_WORD moves %0.4f turn around the preamble of frame %0d (phase step %0.2f turn)",
                                       span_p, f, env.ch.step_turns[f-1]));
  end
  // the loops run: the frequency word moves with the pairs inside the frames
  changes = 0;
  for (int i = 1; i < trace_sent.size(); i++) if (trace_sent[i] >= from && trace_sent[i] < to_sent && trace_freq[i] != trace_freq[i-1]) changes++;
  $display("DR-9: %0d preambles after settling, largest swing %0.4f carriers and %0.4f turn, %0d word updates", checked,
           worst_f, worst_p, changes);
  tb_check(changes >= 3 * (c.nsym - c.np2 - 1), $sformatf("DR-9: FREQ_WORD changed %0d times after settling, the loops do not run", changes));
  tb_check(checked >= 2, $sformatf("DR-9: %0d preambles after the settling point, at least 2 needed", checked));
  check_symbol_mer(from, 0.5, 2 * c.nsym, "DR-9");
endtask

// DR-13
// a 0.86-carrier jump during a fade in tracking: the MER loss of lock ends tracking and acquisition restarts
task automatic t_loop_dr13();
  dln_cfg c = loop_cfg(11);
  dln_cfg list[$] = '{c};
  int fade_frame = 8;
  int period, fade_sym, last_suspect, end_sent, deadline, suspects_out, bad_out, late_bad, late_out, good_after;
  int unsigned cause;
  c.gi_frac = 256;
  c.cfo_frac_milli = 100;
  c.mer_ctrl = mer_loss_ctrl();
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.check_words = 0;
  env.mon.words_on_track = 0;
  env.sb.accounting = 0;
  env.lock_lost_min = 1;
  env.lock_lost_max = 1;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, fade_frame + 16);
  env.tx.add_frame(c, -1, 1);
  period = c.n + c.g;
  // fade over symbols 4 and 5 of the frame, down to -40 dB, the jump at its bottom
  fade_sym = 0;
  foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == fade_frame && env.tx.syms[i].l == 4) fade_sym = i;
  env.ch.fade_at = env.tx.syms[fade_sym].start_tx - c.g;
  env.ch.fade_len = 2 * period;
  env.ch.fade_depth = 0.01;
  env.ch.jump_at = env.ch.fade_at + period;
  env.ch.jump = 0.86 / c.n;
  // the loss comes at the latest in the guard after the update of the last counted pair
  deadline = pair_end(env.ch.jump_at, MER_LOSS_COUNT) + 2 * period;
  last_suspect = fade_sym;
  foreach (env.tx.syms[i]) if (env.tx.syms[i].start_tx - c.g <= deadline) last_suspect = i;
  for (int i = fade_sym; i <= last_suspect; i++) env.tx.syms[i].suspect = 1;
  $display("DR-13: fade from input sample %0d, jump of 0.86 carrier at %0d, loss due by %0d, symbols %0d to %0d suspect",
           env.ch.fade_at, env.ch.jump_at, deadline, fade_sym, last_suspect);
  run_plan();
  fork
    poll_words(7 * c.n / 2);
  join_none
  env.wait_done();

  env.apb.read(A_LOCK_CAUSE, cause);
  tb_check(cause[2:0] == 4, $sformatf("DR-13: LOCK_CAUSE %0d, expected 4 (low MER)", cause[2:0]));
  if (env.mon.track_end_sent.size() == 0) begin
    tb_error("DR-13: tracking never ended after the jump");
    env.sb.note_failure("tracking did not end after the 0.86-carrier jump");
    return;
  end
  end_sent = env.mon.track_end_sent[0];
  $display("DR-13: tracking ended at input sample %0d, %0.2f symbol periods after the jump", end_sent,
           real'(end_sent - env.ch.jump_at) / period);
  tb_check(end_sent >= env.ch.fade_at, $sformatf("DR-13: tracking ended at input sample %0d, before the fade at %0d",
                                                end_sent, env.ch.fade_at));
  tb_check(end_sent <= deadline, $sformatf("DR-13: tracking ended at input sample %0d, after the %0d measured pairs due by %0d",
                                           end_sent, MER_LOSS_COUNT, deadline));
  tb_check(env.mon.track_start_sent.size() >= 2 && env.mon.track_start_sent[$] > end_sent,
           "DR-13: tracking did not start again after the loss of lock");
  // wrong symbols only with windows before the loss
  suspects_out = 0;
  bad_out = 0;
  late_bad = 0;
  late_out = 0;
  foreach (env.sb.done_bad[seq]) begin
    suspects_out++;
    // a symbol windowed after tracking ended is not a symbol in TRACK, so it gives no cells, right or wrong
    if (env.tx.syms[seq].start_tx > end_sent) late_out++;
    if (env.sb.done_bad[seq] > 0) begin
      bad_out++;
      if (env.tx.syms[seq].start_tx > end_sent) late_bad++;
    end
  end
  $display("DR-13: %0d suspect symbols output, %0d with wrong cells (%0d good cells, %0d wrong)", suspects_out, bad_out,
           env.sb.suspect_good, env.sb.suspect_bad);
  tb_check(late_bad == 0, $sformatf("DR-13: %0d wrong symbols windowed after tracking ended were output", late_bad));
  tb_check(late_out == 0, $sformatf("DR-13: %0d symbols windowed after tracking ended were output", late_out));
  // output resumes, correct, after the suspect range
  good_after = 0;
  foreach (env.sb.done_v2[seq]) if (seq > last_suspect) good_after++;
  tb_check(good_after >= 2 * c.nsym, $sformatf("DR-13: %0d symbols output after re-acquisition, at least %0d needed",
                                               good_after, 2 * c.nsym));
  if (env.mon.track_start_sent.size() >= 2) begin
    int from = settle_point(LOOP_SETTLE_PAIRS, env.mon.track_start_sent.size() - 1);
    check_trace(from, env.drv.sent, LOOP_FREQ_RMS, LOOP_RATE_RMS, 0.0, "DR-13 after re-acquisition");
    check_symbol_mer(from, 0.5, 2 * c.nsym, "DR-13 after re-acquisition");
  end
endtask

// DR-6
// 32K extended carriers, GI 1/128, +45 ppm
task automatic t_loop_dr6();
  dln_cfg c = loop_cfg(15);
  dln_cfg list[$] = '{c};
  c.extended = 1;
  c.gi_frac = 32;
  c.dx = 6;
  c.dy = 4;
  c.nsym = 8;
  c.ppm_tenths = 450;
  c.cfo_frac_milli = 240;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  fork
    poll_words(7 * c.n / 4);
  join_none
  env.wait_done();
  loop_finish(0.0, "DR-6");
endtask

// CHANNEL ESTIMATOR
// one of the four estimator combinations (+CHEST, bit 0 cubic, bit 1 time filter) on a multipath profile, fixed or
// slowly moving; the loops run, because the time filter holds the phase only with the common-phase path
task automatic t_chest();
  dln_cfg c = loop_cfg(13);
  dln_cfg list[$];
  int combo = 0, moving = 0;
  void'($value$plusargs("CHEST=%d", combo));
  void'($value$plusargs("MOVING=%d", moving));
  c.channel = CH_LONG_ECHO;
  void'($value$plusargs("CHANNEL=%d", c.channel));
  c.gi_frac = (c.fft_log2 >= 15) ? 32 : 128;
  c.dx = (c.fft_log2 >= 15) ? 6 : 3;
  c.nsym = (c.fft_log2 >= 15) ? 4 : 6;
  c.chest_cubic = combo[0];
  c.chest_filter = combo[1];
  c.chest_shift = 2;
  // Firmware backs the window off into the guard on a channel with echoes, as in the 3(b) runs.
  c.backoff = 32;
  list.push_back(c);
  env.setup(list, 1);
  // slowly moving: every tap turns by at most 1/500 turn per symbol period
  if (moving) env.ch.doppler = 1.0 / (500.0 * (c.n + c.g));
  env.mer_margin = 0.5;
  env.tx.add_idle(env.rng.range(300, 1500));
  // the warm frames come on top of the frames that are output
  add_frames(c, frames + env.fw.warm_frames(c));
  env.tx.add_frame(c, -1, 1);
  $display("chest: cubic %0d, time filter %0d, shift %0d, channel %0d, Doppler %0.3g cycles per sample", c.chest_cubic,
           c.chest_filter, c.chest_shift, c.channel, env.ch.doppler);
  run_plan();
  env.wait_done();
endtask

// DR-14
// tready low for 20 symbol periods while the carrier drifts 2 Hz per symbol period
task automatic t_stall_dr14();
  dln_cfg c = loop_cfg(13);
  dln_cfg list[$] = '{c};
  int period, stall_start_sent = -1, stall_end_sent = -1, first_after;
  c.dy = 4;
  env.setup(list, 1);
  period = c.n + c.g;
  env.mer_margin = 0.5;
  env.check_words = 0;
  env.mon.words_on_track = 0;
  env.ch.drift = 2.0 / period / SAMPLE_RATE;
  env.sink.mode = 3;
  env.sink.stall_cycles = 20 * 7 * period;
  env.sink.stall_gap = 0;
  env.sink.stall_count = 0;
  env.sb.max_lag_extra = env.sink.stall_cycles / 7;
  // the stall drops more than a whole frame, so the symbol index alone cannot name the frame
  env.sb.match_by_content = 1;
  env.allow_drops = 1;
  env.expect_drops = 1;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c) + 3);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  fork
    poll_words(7 * c.n / 2);
    begin
      // the stall starts once the loops have settled
      int settled;
      while (env.mon.track_start_sent.size() == 0) @(negedge clk);
      settled = settle_point(LOOP_SETTLE_PAIRS);
      while (env.drv.sent < settled) @(negedge clk);
      env.sink.next_stall = tif.cycle;
      env.sink.stall_count = 1;
      stall_start_sent = env.drv.sent;
      $display("DR-14: stall of %0d cycles from input sample %0d", env.sink.stall_cycles, env.drv.sent);
      while (env.sink.stall_left == 0) @(negedge clk);
      while (env.sink.stall_left > 0) @(negedge clk);
      stall_end_sent = env.drv.sent;
      $display("DR-14: stall ends at input sample %0d", stall_end_sent);
    end
  join_none
  env.wait_done();
  // 2 Hz per symbol period is 0.0018 carrier per symbol at 8K, within the drift for which a lag is stated
  check_trace(settle_point(LOOP_SETTLE_PAIRS), track_until(), LOOP_FREQ_RMS, LOOP_RATE_RMS, 0.0, "DR-14");
  // the first symbol output whole that was windowed after the stall began, so that its estimates rest on the
  // pilots of the dropped symbols
  first_after = -1;
  if (stall_end_sent >= 0)
    foreach (env.sb.done_sent[seq])
      if (first_after < 0 && env.tx.syms[seq].start_tx - env.tx.syms[seq].cfg.g >= stall_start_sent) first_after = seq;
  if (first_after < 0) tb_error("DR-14: no symbol output whole after the stall");
  else begin
    real md = 10.0 * $log10(env.sb.done_v2[first_after] / env.sb.done_e_dut[first_after]);
    real mm = 10.0 * $log10(env.sb.done_v2[first_after] / env.sb.done_e_model[first_after]);
    $display("DR-14: first symbol after the stall frame %0d l %0d, MER %0.2f dB, reference receiver %0.2f dB",
             env.tx.syms[first_after].frame, env.tx.syms[first_after].l, md, mm);
    tb_check(md >= mm - 0.5, $sformatf("DR-14: first symbol after the stall, frame %0d l %0d, MER %0.2f dB, reference %0.2f dB",
                                       env.tx.syms[first_after].frame, env.tx.syms[first_after].l, md, mm),
             "symbol_mer");
  end
endtask

// OVERFLOW
// stalls long enough to drop symbols, in one de-interleaver mode, every cell compared
task automatic t_overflow(bit independent);
  dln_cfg c = flat_cfg(13);
  dln_cfg list[$] = '{c};
  c.independent = independent;
  void'($value$plusargs("LG=%d", c.fft_log2));
  env.setup(list, 1);
  env.sink.mode = 3;
  env.sink.stall_cycles = 3 * 7 * (c.n + c.g);
  env.sink.stall_gap = 6 * 7 * (c.n + c.g);
  env.sink.stall_count = 3;
  env.sb.max_lag_extra = env.sink.stall_cycles / 7;
  env.allow_drops = 1;
  env.expect_drops = 1;
  env.mer_margin = 0.5;
  env.tx.add_idle(700);
  add_frames(c, frames + 4);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  env.wait_done();
endtask

// PLATEAU
// a pre-echo 3 dB down 12 samples ahead of the main path and a 0 dB echo 5 samples after it
task automatic t_plateau(int lg);
  dln_cfg c = flat_cfg(lg);
  dln_cfg list[$] = '{c};
  int worst = 0;
  c.channel = CH_PLATEAU;
  c.backoff = 16;
  if (lg >= 15) begin
    c.gi_frac = 32;
    c.dx = 6;
    c.nsym = 4;
  end
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  env.wait_done();
  // the preamble is found between the pre-echo and the last echo
  foreach (env.mon.pre_error[i]) begin
    int e = env.mon.pre_error[i];
    if ((e < 0 ? -e : e) > (worst < 0 ? -worst : worst)) worst = e;
    tb_check(e >= -4 && e <= 21, $sformatf("plateau: preamble found %0d samples from the pre-echo", e));
  end
  $display("plateau: %0d preambles decoded, farthest %0d samples from the pre-echo", env.mon.pre_error.size(), worst);
  tb_check(env.mon.pre_error.size() >= 2, "plateau: fewer than two preambles decoded");
endtask
