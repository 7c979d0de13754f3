// Release cases: the table of symbols in flight, the words at the gap's update sample, loops on at G of 8 and 16

localparam int REL_GI_1_64 = 64;  // guard entry 7 of the list, G = 16 at 1K
localparam int REL_NAMING_LEAD = 64;  // the gap after a window is named at its sample s + N - 64
localparam int REL_FE_LAG = 13;  // input samples by which the front end's output trails the input, at most
localparam int REL_LATE = 24;  // a late write completes this many input samples before the window's end

// PROBES
// Input sample counts at the preamble peak reports and at each symbol's last carrier into the de-interleaver,
// from the inter-unit nets that the architecture names. A netlist keeps no inner nets.
int rel_peak_sent[$];
int rel_fdi_last_sent[$];

task automatic rel_probe();
`ifndef DLN_GATE_LEVEL
  forever begin
    @(posedge clk);
    if (dut.pre_peak === 1'b1) rel_peak_sent.push_back(env.drv.sent);
    if (dut.ch_valid === 1'b1 && dut.ch_ready === 1'b1 && dut.ch_last === 1'b1) rel_fdi_last_sent.push_back(env.drv.sent);
  end
`endif
endtask

function automatic int rel_first_after(int list[$], int from);
  foreach (list[i]) if (list[i] >= from) return list[i];
  return -1;
endfunction

// cut the samples before an early preamble: frame f's preamble comes 'early' samples before its place
function automatic int rel_cut_early(int f, int early);
  real kept_re[$], kept_im[$];
  int old_start = env.tx.frame_start[f];
  int p = old_start - early;
  for (int n = 0; n < env.tx.s_re.size(); n++) begin
    if (n >= p && n < old_start) continue;
    kept_re.push_back(env.tx.s_re[n]);
    kept_im.push_back(env.tx.s_im[n]);
  end
  env.tx.s_re = kept_re;
  env.tx.s_im = kept_im;
  for (int k = f; k < env.tx.frame_start.size(); k++) env.tx.frame_start[k] -= early;
  foreach (env.tx.syms[i]) if (env.tx.syms[i].frame >= f) env.tx.syms[i].start_tx -= early;
  return p;
endfunction

// end of a symbol's window, one past its last sample, transmitter index
function automatic int rel_window_end(dln_sym s);
  return s.start_tx + s.cfg.n - case_lead(s.cfg);
endfunction

// every symbol from the first one output of frame 'from' or later up to the tail is output
function automatic void rel_check_output_from(int from, string what);
  int first = -1, missing = 0;
  foreach (env.sb.done_sent[seq]) if (first < 0 && env.tx.syms[seq].frame >= from) first = seq;
  tb_check(first >= 0, $sformatf("%s: no symbol output from frame %0d on", what, from), "drop");
  if (first < 0) return;
  for (int i = first; i < env.tx.syms.size(); i++) begin
    dln_sym s = env.tx.syms[i];
    if (s.tail || s.forbid || s.end_rx > env.drv.sent || env.sb.done_sent.exists(i)) continue;
    missing++;
    if (missing <= 5) tb_error($sformatf("%s: symbol frame %0d l %0d, after the re-lock at frame %0d l %0d, not output", what,
                                         s.frame, s.l, env.tx.syms[first].frame, env.tx.syms[first].l), "drop");
  end
  $display("%s: output again from frame %0d l %0d, %0d later symbols missing", what, env.tx.syms[first].frame,
           env.tx.syms[first].l, missing);
  n_checks++;
endfunction

// RR-1
// 1K, GI 1/128, six symbols a frame, and the preamble of one frame about 3,000 samples early at P, cut as in
// top_case_cr4_1k. The windows behind P are w1 to w3. w1 is written whole into the de-interleaver's cell buffer
// and waits there for w2's readout, w2's fill completes and takes a slot, and then the report comes. The report
// comes about 2,190 samples after P, so at exactly 3,000 it lands as w1's output begins; 3,070 (+EARLY) puts it
// after w2's fill and before w2's transform ends, where w1 must be taken back. w2 is taken back and w3 is held
// and discarded at the strong decode, so no cell of the old timing is output. Every window before P is output
// right, every symbol after the re-lock is output, and nothing counts as a drop.
task automatic t_release_rr1();
  dln_cfg c = flat_cfg(10);
  dln_cfg list[$] = '{c};
  int early_frame = 7;
  int total = early_frame + 9;
  int early = 3070;
  int p, lead, report, stored, w1 = -1, w2 = -1, w3 = -1, behind_out = 0;
  int unsigned cause, drops, drop_cells, irq_st;
  void'($value$plusargs("EARLY=%d", early));
  c.gi_frac = 32;
  c.nsym = 6;
  env.setup(list, 1);
  env.tx.add_idle(700);
  add_frames(c, total);
  env.tx.add_frame(c, -1, 1);
  p = rel_cut_early(early_frame, early);
  lead = case_lead(c);
  foreach (env.tx.syms[i]) begin
    dln_sym s = env.tx.syms[i];
    if (s.frame == early_frame) s.forbid = 1;
    if (s.frame != early_frame - 1 || s.start_tx + c.n - lead <= p) continue;
    if (w1 < 0) w1 = i;
    else if (w2 < 0) w2 = i;
    else w3 = i;
    s.forbid = 1;
  end
  if (!(w3 >= 0 && w3 == w1 + 2)) $fatal(1, "RR-1 test design: not three windows behind the early preamble");
  $display("RR-1: preamble of frame %0d at input sample %0d, %0d samples early; windows behind it end %0d, %0d and %0d samples after it",
           early_frame, p, early, rel_window_end(env.tx.syms[w1]) - p, rel_window_end(env.tx.syms[w2]) - p,
           rel_window_end(env.tx.syms[w3]) - p);
  env.lock_lost_min = 1;
  env.lock_lost_max = 1;
  env.sb.restart_frame.push_back(early_frame);
  env.sb.accounting = 0;
  env.check_words = 0;
  run_plan();
  fork
    rel_probe();
    backoff_watch_output();
  join_none
  env.wait_done();

  // input indices: the stream starts with the idle samples, as the transmitter's indices do
  report = rel_first_after(rel_peak_sent, p);
  stored = rel_first_after(rel_fdi_last_sent, rel_window_end(env.tx.syms[w1]));
  $display("RR-1: report at %0d samples after P, w1's last carrier into the de-interleaver at %0d, w1 %s",
           report - p, stored - p, backoff_first_cell.exists(w1) ? $sformatf("output from %0d", backoff_first_cell[w1] - p) :
           "not output");
  // w2's transform alone takes 1,374 cycles, and w1's output cannot begin before it ends
  tb_check(report >= 0 && stored >= 0 && stored < report && report > rel_window_end(env.tx.syms[w2]) + REL_FE_LAG &&
           report < rel_window_end(env.tx.syms[w2]) + 1374 / 7, $sformatf(
           "RR-1 test design: the report at %0d after P is not between w1 stored (%0d) and the end of w2's transform (%0d to %0d)",
           report - p, stored - p, rel_window_end(env.tx.syms[w2]) + REL_FE_LAG - p,
           rel_window_end(env.tx.syms[w2]) + 1374 / 7 - p));
  foreach (env.tx.syms[i]) begin
    dln_sym s = env.tx.syms[i];
    if (s.forbid && env.sb.done_sent.exists(i)) behind_out++;
    if (env.sb.first_seq >= 0 && i >= env.sb.first_seq && s.frame < early_frame && !s.forbid && !s.suspect)
      tb_check(env.sb.done_sent.exists(i), $sformatf("RR-1: symbol frame %0d l %0d before P not output", s.frame, s.l),
               "drop");
  end
  tb_check(behind_out == 0, $sformatf("RR-1: %0d old-timing windows that must not escape were output", behind_out),
           "field");

  env.apb.read(A_LOCK_CAUSE, cause);
  env.apb.read(A_CNT_DROP_SYM, drops);
  env.apb.read(A_CNT_DROP_CELL, drop_cells);
  env.apb.read(A_IRQ_STATUS, irq_st);
  tb_check(cause[2:0] == 1, $sformatf("RR-1: LOCK_CAUSE %0d, expected 1 (timing miss)", cause[2:0]), "register");
  tb_check(drops == 0 && drop_cells == 0 && !irq_st[IRQ_OUT_DROP], $sformatf(
           "RR-1: CNT_DROP_SYM %0d CNT_DROP_CELL %0d OUT_DROP %0d, expected no drop", drops, drop_cells,
           irq_st[IRQ_OUT_DROP]), "counter");
  tb_check(env.mon.track_start_sent.size() >= 2, "RR-1: tracking did not start again", "state");
  rel_check_output_from(early_frame + 1, "RR-1");
endtask

// whether an old-grid window spans both input samples, after the front end's lag
function automatic bit rel_in_window(int at_lo, int at_hi, int first_start, int n, int period, int count);
  for (int k = 0; k < count; k++) begin
    int s = first_start + k * period;
    if (at_lo >= s + REL_FE_LAG && at_hi < s + n) return 1;
  end
  return 0;
endfunction

// RR-2
// Two symbols a frame at 1K, GI 1/128, then at 2K, GI 1/128, with TRACK.TOLERANCE set as in top_hold_overlap.
// - Frame 13 comes without its preamble, and its symbols still held when the fill of their next symbol completes
//   are dropped and counted at that fill.
// - Frame 20 is the first 2K frame. Its preamble decodes strong with another size while the 1K grid fills the
//   second window behind it, so tracking ends with that fill cut short.
// - Once 2K is tracked, the preamble of a later frame comes 2,000 samples late, beyond the tolerance. Its strong
//   decode ends tracking (a timing miss) while the old grid fills the second window behind it.
// Each cut fill and the dropped held symbols must leave the table of symbols in flight as it was, so after the
// second loss of lock the re-lock outputs every later symbol, and the scoreboard checks every cell.
task automatic t_release_rr2();
  localparam int MISS_DEADLINE = 2048 + 640;
  localparam int LATE = 2000;
  dln_cfg a = flat_cfg(10);
  dln_cfg b = flat_cfg(11);
  dln_cfg list[$];
  int missing_frame = 13, size_frame = 20, late_frame = 32, total = 46;
  int frame_len, tolerance, expect_at, verdict_at, next_end, expect_dropped = 0, p, p_size;
  int dropped[int];
  real gap_re[$], gap_im[$];
  int unsigned cause, drops;
  a.gi_frac = 32;
  b.gi_frac = 32;
  a.nsym = 2;
  b.nsym = 2;
  list = '{a, b};
  env.setup(list, 1);
  env.tx.add_idle(700);
  for (int f = 0; f < total; f++) env.tx.add_frame((f < size_frame) ? a : b, -1, f == total - 1);

  // frame without its preamble
  for (int n = env.tx.frame_start[missing_frame]; n < env.tx.frame_start[missing_frame] + 2048; n++) begin
    env.tx.s_re[n] = 0.0;
    env.tx.s_im[n] = 0.0;
  end
  env.pre_absent[missing_frame] = 1;
  frame_len = env.tx.frame_start[missing_frame + 1] - env.tx.frame_start[missing_frame];
  tolerance = (frame_len - MISS_DEADLINE + frame_len / 2) / 2;

  // a late preamble: LATE samples of noise-free silence before it, beyond TRACK.TOLERANCE of both expected starts
  p = env.tx.frame_start[late_frame] + LATE;
  if (!(LATE > tolerance && (env.tx.frame_start[late_frame + 1] - env.tx.frame_start[late_frame]) - LATE > tolerance))
    $fatal(1, "RR-2 test design: a preamble %0d late is within the tolerance %0d", LATE, tolerance);
  for (int n = 0; n < env.tx.frame_start[late_frame]; n++) begin
    gap_re.push_back(env.tx.s_re[n]);
    gap_im.push_back(env.tx.s_im[n]);
  end
  repeat (LATE) begin
    gap_re.push_back(0.0);
    gap_im.push_back(0.0);
  end
  for (int n = env.tx.frame_start[late_frame]; n < env.tx.s_re.size(); n++) begin
    gap_re.push_back(env.tx.s_re[n]);
    gap_im.push_back(env.tx.s_im[n]);
  end
  env.tx.s_re = gap_re;
  env.tx.s_im = gap_im;
  for (int f = late_frame; f < env.tx.frame_start.size(); f++) env.tx.frame_start[f] += LATE;
  foreach (env.tx.syms[i]) if (env.tx.syms[i].frame >= late_frame) env.tx.syms[i].start_tx += LATE;
  foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == late_frame) env.tx.syms[i].forbid = 1;
  // no preamble at the late frame's expected start, which may count as a miss before the timing miss
  env.pre_absent[late_frame] = 1;
  p_size = env.tx.frame_start[size_frame];

  env.lock_lost_min = 2;
  env.lock_lost_max = 2;
  env.sb.restart_frame.push_back(size_frame);
  env.sb.restart_frame.push_back(late_frame);
  env.allow_drops = 1;
  env.expect_drops = 1;
  env.check_words = 0;
  run_plan();
  env.fw.wr(A_TRACK, (2 << 16) | tolerance | (env.fw.warm_frames(a) << 20));

  // the held symbols of the frame without a preamble whose next fill completes before the verdict
  expect_at = env.tx.frame_start[missing_frame];
  verdict_at = expect_at + tolerance + MISS_DEADLINE;
  foreach (env.tx.syms[i]) begin
    if (env.tx.syms[i].frame != missing_frame) continue;
    next_end = env.tx.syms[i+1].end_rx;
    if (next_end > verdict_at - 256 && next_end < verdict_at + 256)
      $fatal(1, "RR-2 test design: fill of symbol l %0d ends %0d samples from the verdict", env.tx.syms[i+1].l,
             next_end - verdict_at);
    dropped[i] = (next_end < verdict_at);
    expect_dropped += dropped[i];
  end
  if (expect_dropped == 0) $fatal(1, "RR-2 test design: no held symbol of frame %0d is dropped", missing_frame);
  $display("RR-2: frame %0d without its preamble, TRACK.TOLERANCE %0d, %0d held symbols to drop; size change at frame %0d (input sample %0d); frame %0d's preamble %0d samples late at input sample %0d",
           missing_frame, tolerance, expect_dropped, size_frame, p_size, late_frame, LATE, p);
  fork
    begin
      while (!(env.drv.sent >= frame_end_rx(size_frame - 1) + 20)) @(negedge clk);
      env.fw.load_banked(b);
    end
  join_none
  env.wait_done();

  // where tracking ended: inside the second window of the old grid behind each preamble
  tb_check(env.mon.track_out_lo.size() >= 2, $sformatf("RR-2: tracking ended %0d times, expected 2",
                                                       env.mon.track_out_lo.size()), "state");
  if (env.mon.track_out_lo.size() >= 2) begin
    $display("RR-2: tracking ended between input samples %0d and %0d (size change), %0d and %0d (late preamble)",
             env.mon.track_out_lo[0], env.mon.track_out_hi[0], env.mon.track_out_lo[1], env.mon.track_out_hi[1]);
    tb_check(rel_in_window(env.mon.track_out_lo[0], env.mon.track_out_hi[0], p_size + 2048 + a.g - case_lead(a), a.n,
                           a.n + a.g, a.nsym), "RR-2 test design: the size change ended tracking outside a fill");
    tb_check(rel_in_window(env.mon.track_out_lo[1], env.mon.track_out_hi[1], p - LATE + 2048 + b.g - case_lead(b), b.n,
                           b.n + b.g, b.nsym), "RR-2 test design: the late preamble ended tracking outside a fill");
  end

  env.apb.read(A_LOCK_CAUSE, cause);
  env.apb.read(A_CNT_DROP_SYM, drops);
  tb_check(cause[2:0] == 1, $sformatf("RR-2: LOCK_CAUSE %0d, expected 1 (timing miss)", cause[2:0]), "register");
  tb_check(drops == expect_dropped, $sformatf("RR-2: CNT_DROP_SYM %0d, expected the %0d held symbols", drops,
                                              expect_dropped), "counter");
  foreach (dropped[seq])
    tb_check(env.sb.done_sent.exists(seq) != dropped[seq], $sformatf("RR-2: symbol l %0d of frame %0d %s",
             env.tx.syms[seq].l, missing_frame, dropped[seq] ? "output, expected dropped" : "not output"), "drop");
  tb_check(env.sb.sizes_seen.exists(1024) && env.sb.sizes_seen.exists(2048), "RR-2: no 1K or no 2K symbol output",
           "drop");
  tb_check(env.mon.track_start_sent.size() >= 3, "RR-2: tracking did not start a third time", "state");
  rel_check_output_from(late_frame + 1, "RR-2");
endtask

// RR-3
// Flat channel, GI 1/128, twelve symbols a frame, loops on at the recommended gains with the MER loss of lock,
// FDI.INDEPENDENT set so that each symbol's first cell follows its own window. Three frames after the loops have
// settled, SYNC.BACKOFF goes from 0 to G - A, the largest that still moves the window (W = G, or +BACKOFF_TO),
// and four frames later back to 0. Each write completes REL_LATE input samples before the end of a data window's fill, after the
// gap behind that window was named, so the window after next is the first with the new offset. On a flat channel
// the turned cells do not depend on W, so the reference receiver keeps its own window.
task automatic t_release_rr3(int lg);
  dln_cfg c = full_cfg(lg, CH_FLAT, FULL_GI_1_128, 12);
  dln_cfg list[$] = '{c};
  string what = $sformatf("RR-3 %0dK", 1 << (lg - 10));
  int values[2];
  int write_sym[2] = '{-1, -1};
  int write_sent[2] = '{-1, -1};
  int window_start[2];
  int settled;
  c.backoff = 0;
  c.trk_loops = TRK_LOOP_ENABLE | TRK_SHIFTS;
  c.mer_ctrl = mer_loss_ctrl();
  c.independent = 1;
  c.cfo_frac_milli = 150;
  env.check_out_start = 1;
  env.ref_from_input = 1;
  env.setup(list, 1);
  if (lg > 11) long_prbs();
  values[0] = c.g - backoff_offset(c, 0);
  values[1] = 0;
  void'($value$plusargs("BACKOFF_TO=%d", values[0]));
  env.mer_margin = 0.5;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c) + 9);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  full_check_model();
  fork
    backoff_watch_output();
    begin
      while (env.mon.track_start_sent.size() == 0) @(negedge clk);
      settled = settle_point(LOOP_SETTLE_PAIRS);
      for (int w = 0; w < 2; w++) begin
        int target = (w == 0) ? settled + 3 * c.l_frame : write_sent[0] + 4 * c.l_frame;
        int j = -1;
        int old_offset = backoff_offset(c, (w == 0) ? c.backoff : values[0]);
        foreach (env.tx.syms[i]) if (j < 0 && env.tx.syms[i].l == 5 && env.tx.syms[i].start_tx >= target) j = i;
        if (j < 0) break;
        window_start[w] = env.tx.syms[j].start_tx - old_offset;
        while (env.drv.sent < window_start[w] + c.n - REL_LATE) @(negedge clk);
        env.fw.wr(A_SYNC, c.sync_lock_count | (8 << 8) | (values[w] << 16));
        write_sent[w] = env.drv.sent;
        write_sym[w] = j;
        $display("%s: SYNC.BACKOFF %0d written by input sample %0d, %0d samples before the end of the window of frame %0d l %0d",
                 what, values[w], write_sent[w], window_start[w] + c.n - write_sent[w], env.tx.syms[j].frame,
                 env.tx.syms[j].l);
      end
    end
  join_none
  env.wait_done();
  full_check_acquired(c);
  tb_check(env.mon.tracks_seen == 1 && env.mon.track_end_sent.size() == 0, $sformatf(
           "%s: tracking ended (state history%s)", what, env.mon.history));
  if (write_sym[0] < 0 || write_sym[1] < 0) begin
    tb_error($sformatf("%s test design: the input ended before both writes (settling point at input sample %0d)", what,
                       settled));
    return;
  end
  check_symbol_mer(settled, 0.5, 2 * c.nsym, what);

  for (int w = 0; w < 2; w++) begin
    int j = write_sym[w];
    int shift = backoff_offset(c, (w == 0) ? c.backoff : values[0]) - backoff_offset(c, values[w]);
    int lat[5];
    bit have = 1;
    // the gap behind window j is named once the front end has produced its sample s + N - 64
    tb_check(write_sent[w] > window_start[w] + c.n - REL_NAMING_LEAD + REL_FE_LAG &&
             write_sent[w] < window_start[w] + c.n, $sformatf(
             "%s test design: write %0d at input sample %0d, not between the naming of the gap (%0d) and the window's end (%0d)",
             what, w, write_sent[w], window_start[w] + c.n - REL_NAMING_LEAD + REL_FE_LAG, window_start[w] + c.n));
    for (int k = 0; k < 5; k++) begin
      int s = j - 1 + k;
      if (!backoff_first_cell.exists(s)) have = 0;
      else lat[k] = backoff_first_cell[s] - env.tx.syms[s].end_rx;
    end
    if (!have) begin
      tb_error($sformatf("%s: a symbol around write %0d was not output", what, w));
      continue;
    end
    $display("%s: write %0d, first output cell after the last useful sample of l %0d to %0d: %0d %0d %0d %0d %0d samples, expected step %0d at l %0d",
             what, w, env.tx.syms[j].l - 1, env.tx.syms[j].l + 3, lat[0], lat[1], lat[2], lat[3], lat[4], shift,
             env.tx.syms[j].l + 2);
    tb_check(rabs(lat[1] - lat[0]) <= rabs(shift) / 4.0 && rabs(lat[2] - lat[1]) <= rabs(shift) / 4.0 &&
             rabs(lat[3] - lat[2] - shift) <= rabs(shift) / 4.0 && rabs(lat[4] - lat[3]) <= rabs(shift) / 4.0, $sformatf(
             "%s: write %0d late in the window of l %0d: output times %0d %0d %0d %0d %0d samples after l %0d to %0d, expected a step of %0d at l %0d alone",
             what, w, env.tx.syms[j].l, lat[0], lat[1], lat[2], lat[3], lat[4], env.tx.syms[j].l - 1,
             env.tx.syms[j].l + 3, shift, env.tx.syms[j].l + 2));
  end
endtask

// LOOPS ON AT SHORT GUARDS
// Flat channel, twelve symbols a frame, a fractional carrier offset, the recommended loop gains, warm frames and
// MER loss of lock, through the settling pairs and three more frames. Every output symbol is held to 0.5 dB of
// the reference receiver. A guard of 16 at 1K is GI 1/64, loaded as the eighth entry of the guard list.
task automatic t_release_loops(int lg, int guard);
  dln_cfg c = loop_cfg(lg);
  dln_cfg list[$] = '{c};
  string what = $sformatf("loops %0dK G %0d", 1 << (lg - 10), guard);
  c.gi_frac = guard * 4096 / (1 << lg);
  c.cfo_frac_milli = 150;
  c.mer_ctrl = mer_loss_ctrl();
  if (c.gi_frac == REL_GI_1_64) gi_count = 8;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  env.wait_done();
  tb_check(env.mon.tracks_seen == 1 && env.mon.track_end_sent.size() == 0, $sformatf(
           "%s: tracking ended (state history%s)", what, env.mon.history));
  case_mer_after(settle_point(LOOP_SETTLE_PAIRS), c, $sformatf("%s after settling", what));
  check_symbol_mer(0, 0.5, 2 * c.nsym, what);
endtask
