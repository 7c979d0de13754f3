// SYNC.BACKOFF written in tracking

localparam int BACKOFF_SPREAD_TWELVE = 49;  // samples from the first path to the last
localparam int BACKOFF_SPREAD_LONG = 137;
localparam int BACKOFF_CHECK_SYMBOLS = 4;  // symbol periods after the first window with the new offset
// A change of the frequency or rate word across a write, against the spread of two readings that are each within
// the tracking accuracy: three standard deviations of their difference
localparam real BACKOFF_FREQ_JUMP = 3.0 * 1.4142136 * LOOP_FREQ_RMS;  // carriers
localparam real BACKOFF_RATE_JUMP = 3.0 * 1.4142136 * LOOP_RATE_RMS;  // ppm
localparam real BACKOFF_PHASE_FACTOR = 2.0;  // relative check, times the largest excursion before the writes

// input sample of each symbol's first output cell, by sequence number
int backoff_first_cell[int];

task automatic backoff_watch_output();
  forever begin
    @(negedge clk);
    #4.5;
    if (tif.rst_n === 1'b1 && tif.tvalid === 1'b1 && tif.tready === 1'b1 && tif.tuser[12] === 1'b1 && env.sb.in_sym &&
        env.sb.last_seq >= 0 && !backoff_first_cell.exists(env.sb.last_seq))
      backoff_first_cell[env.sb.last_seq] = env.drv.sent;
  end
endtask

// window offset W = A + B, limited to G
function automatic int backoff_offset(dln_cfg c, int backoff);
  int advance = c.g / 4;
  if (advance > 32) advance = 32;
  return (advance + backoff > c.g) ? c.g : advance + backoff;
endfunction

function automatic real backoff_phase_turns(int unsigned a, int unsigned b);
  return $signed(16'(b - a)) / 65536.0;
endfunction

// Largest PHASE_WORD excursion over any span of the given length between two input samples
function automatic real backoff_phase_excursion(int from, int to_sent, int span);
  real worst = 0.0;
  foreach (trace_sent[a]) begin
    if (trace_sent[a] < from || trace_sent[a] + span >= to_sent) continue;
    for (int b = a + 1; b < trace_sent.size() && trace_sent[b] <= trace_sent[a] + span; b++)
      if (rabs(backoff_phase_turns(trace_phase[a], trace_phase[b])) > worst)
        worst = rabs(backoff_phase_turns(trace_phase[a], trace_phase[b]));
  end
  return worst;
endfunction

// MER of the symbols windowed between two input samples together against the reference receiver, checked unless
// min_symbols is 0, and the count of single symbols more than 0.5 dB under it
function automatic void backoff_mer_between(int from, int to_sent, int min_symbols, string what);
  int symbols = 0, under = 0;
  real v2 = 0.0, e_dut = 0.0, e_model = 0.0, worst = 99.0, mer_dut, mer_model;
  foreach (env.sb.done_v2[seq]) begin
    dln_sym s = env.tx.syms[seq];
    real md, mm;
    if (s.start_tx < from || s.start_tx >= to_sent || s.suspect) continue;
    md = 10.0 * $log10(env.sb.done_v2[seq] / env.sb.done_e_dut[seq]);
    mm = 10.0 * $log10(env.sb.done_v2[seq] / env.sb.done_e_model[seq]);
    if (md - mm < worst) worst = md - mm;
    if (md < mm - 0.5) under++;
    v2 += env.sb.done_v2[seq];
    e_dut += env.sb.done_e_dut[seq];
    e_model += env.sb.done_e_model[seq];
    symbols++;
  end
  mer_dut = (e_dut > 0.0) ? 10.0 * $log10(v2 / e_dut) : 0.0;
  mer_model = (e_model > 0.0) ? 10.0 * $log10(v2 / e_model) : 0.0;
  $display("%s: %0d symbols from input sample %0d, core %0.2f dB, reference receiver %0.2f dB; %0d single symbols more than 0.5 dB under, worst %0.2f dB",
           what, symbols, from, mer_dut, mer_model, under, worst);
  if (min_symbols == 0) return;
  tb_check(symbols >= min_symbols, $sformatf("%s: %0d symbols, at least %0d needed", what, symbols, min_symbols));
  tb_check(mer_dut >= mer_model - 0.5, $sformatf("%s: core MER %0.2f dB, more than 0.5 dB below the reference %0.2f dB",
                                                 what, mer_dut, mer_model), "run_mer");
endfunction

// Tracking on the twelve-tap channel with the loops on and twelve symbols a frame. FDI.INDEPENDENT is set, so
// each symbol's output starts once its own cells are in, and its first cell follows the end of its own window.
// Three frames after the loops have settled, firmware writes SYNC.BACKOFF in the middle of a data symbol's window,
// up from 32 to the largest that keeps the profile's 49 samples inside the guard (G - A - 49), and four frames
// later down to 0. The turned cells do not depend on the window while the delay spread fits in G - A - B, so the
// reference receiver keeps its own window throughout. +CHANNEL=1 takes the long echo and its 137 samples instead.
task automatic t_backoff_write(int lg);
  dln_cfg c = full_cfg(lg, CH_TWELVE, (lg <= 11) ? FULL_GI_1_8 : FULL_GI_1_32, 12);
  int spread;
  dln_cfg list[$] = '{c};
  string what = $sformatf("backoff %0dK", 1 << (lg - 10));
  int values[2];
  int write_sym[2] = '{-1, -1};
  int write_sent[2] = '{-1, -1};
  int unsigned ref_freq[2], ref_rate[2], ref_phase[2];
  int settled, period;
  real cw, phase_spread;
  c.backoff = 32;
  c.trk_loops = TRK_LOOP_ENABLE | TRK_SHIFTS;
  c.independent = 1;
  c.cfo_frac_milli = 150;
  env.check_out_start = 1;
  env.ref_from_input = 1;
  void'($value$plusargs("CHANNEL=%d", c.channel));
  env.setup(list, 1);
  spread = (c.channel == CH_LONG_ECHO) ? BACKOFF_SPREAD_LONG : BACKOFF_SPREAD_TWELVE;
  values[0] = c.g - backoff_offset(c, 0) - spread;
  values[1] = 0;
  env.mer_margin = -1.0;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c) + 9);
  env.tx.add_frame(c, -1, 1);
  period = c.n + c.g;
  cw = carrier_word(c);
  run_plan();
  full_check_model();
  fork
    poll_words(7 * c.n / 4);
    backoff_watch_output();
    begin
      while (env.mon.track_start_sent.size() == 0) @(negedge clk);
      settled = settle_point(LOOP_SETTLE_PAIRS);
      for (int w = 0; w < 2; w++) begin
        int target = (w == 0) ? settled + 3 * c.l_frame : write_sent[0] + 4 * c.l_frame;
        int j = -1;
        foreach (env.tx.syms[i]) if (j < 0 && env.tx.syms[i].l == 5 && env.tx.syms[i].end_rx - c.n >= target) j = i;
        if (j < 0) break;
        while (env.drv.sent < env.tx.syms[j].end_rx - c.n / 2) @(negedge clk);
        env.apb.read(A_FREQ_WORD, ref_freq[w]);
        env.apb.read(A_RATE_WORD, ref_rate[w]);
        env.apb.read(A_PHASE_WORD, ref_phase[w]);
        write_sent[w] = env.drv.sent;
        env.fw.wr(A_SYNC, c.sync_lock_count | (8 << 8) | (values[w] << 16));
        write_sym[w] = j;
        $display("%s: SYNC.BACKOFF %0d written at input sample %0d, in the window of frame %0d l %0d", what, values[w],
                 write_sent[w], env.tx.syms[j].frame, env.tx.syms[j].l);
      end
    end
  join_none
  env.wait_done();
  full_check_acquired(c);
  env.rate_from = settle_point(LOOP_SETTLE_PAIRS);
  tb_check(env.mon.tracks_seen == 1 && env.mon.track_end_sent.size() == 0, $sformatf(
           "%s: tracking ended (state history%s)", what, env.mon.history));
  if (write_sym[0] < 0 || write_sym[1] < 0) begin
    tb_error($sformatf("test design: the input ended before both writes (settling point at input sample %0d)", settled));
    return;
  end

  // Every symbol from the window being filled at each write to the next write, or to the end, together against
  // the reference receiver, as the loops-on runs on the profiles check after settling, and the whole run after
  // settling. Single symbols on these profiles miss 0.5 dB with no write, so the settled frames before the
  // writes are shown for comparison.
  backoff_mer_between(settled, env.tx.syms[write_sym[0]].start_tx, 0, $sformatf("%s, W %0d before the writes", what,
                      backoff_offset(c, c.backoff)));
  case_mer_after(settled, c, what);
  backoff_mer_between(env.tx.syms[write_sym[0]].start_tx, env.tx.syms[write_sym[1]].start_tx, 3 * c.nsym, $sformatf(
                      "%s, W %0d", what, backoff_offset(c, values[0])));
  backoff_mer_between(env.tx.syms[write_sym[1]].start_tx, 1 << 30, 3 * c.nsym, $sformatf("%s, W %0d", what,
                      backoff_offset(c, values[1])));

  // PHASE_WORD has no accuracy figure, so its span over the settled frames before the first write is the bound
  phase_spread = backoff_phase_excursion(settled, write_sent[0], (BACKOFF_CHECK_SYMBOLS + 3) * period + c.n / 2);
  $display("%s: PHASE_WORD moves at most %0.5f turn over %0d symbol periods of the settled frames before the writes",
           what, phase_spread, BACKOFF_CHECK_SYMBOLS + 3);
  tb_check(phase_spread > 0.0, $sformatf("%s: no PHASE_WORD reading between the settling point and the first write", what));

  for (int w = 0; w < 2; w++) begin
    int j = write_sym[w];
    int old_offset = backoff_offset(c, (w == 0) ? c.backoff : values[0]);
    int new_offset = backoff_offset(c, values[w]);
    int shift = old_offset - new_offset;
    int check_end = env.tx.syms[j+1+BACKOFF_CHECK_SYMBOLS].end_rx + 2 * period;
    int readings = 0;
    real worst_f = 0.0, worst_r = 0.0, worst_p = 0.0;
    int lat[4];
    bit have = 1;

    // words from the write until the pairs of the first windows with the new offset have updated them
    foreach (trace_sent[i]) begin
      real df, dr, dp;
      if (trace_sent[i] < write_sent[w] || trace_sent[i] > check_end) continue;
      df = ($signed(trace_freq[i]) - $signed(ref_freq[w])) / cw;
      dr = ($signed(trace_rate[i]) - $signed(ref_rate[w])) / 4294.967296;
      dp = backoff_phase_turns(ref_phase[w], trace_phase[i]);
      if (rabs(df) > rabs(worst_f)) worst_f = df;
      if (rabs(dr) > rabs(worst_r)) worst_r = dr;
      if (rabs(dp) > rabs(worst_p)) worst_p = dp;
      readings++;
    end
    $display("%s: write %0d (W %0d to %0d), %0d readings to input sample %0d: FREQ_WORD moves %0.5f carrier, RATE_WORD %0.2f ppm, PHASE_WORD %0.5f turn",
             what, w, old_offset, new_offset, readings, check_end, worst_f, worst_r, worst_p);
    tb_check(readings >= 8, $sformatf("%s: only %0d word readings after write %0d", what, readings, w));
    tb_check(rabs(worst_f) <= BACKOFF_FREQ_JUMP, $sformatf(
             "%s: FREQ_WORD moves %0.5f carrier after write %0d, more than %0.4f", what, worst_f, w, BACKOFF_FREQ_JUMP));
    tb_check(rabs(worst_r) <= BACKOFF_RATE_JUMP, $sformatf(
             "%s: RATE_WORD moves %0.2f ppm after write %0d, more than %0.1f", what, worst_r, w, BACKOFF_RATE_JUMP));
    tb_check(rabs(worst_p) <= BACKOFF_PHASE_FACTOR * phase_spread, $sformatf(
             "%s: PHASE_WORD moves %0.5f turn after write %0d, more than %0.1f times the %0.5f before the writes (relative check)",
             what, worst_p, w, BACKOFF_PHASE_FACTOR, phase_spread));

    // The window's end shows at the ports as its symbol's first output cell, which follows it by the transform and
    // the readout. Only the window after the one being filled at the write moves against the timing.
    for (int k = 0; k < 4; k++) begin
      int s = j - 1 + k;
      if (!backoff_first_cell.exists(s)) have = 0;
      else lat[k] = backoff_first_cell[s] - env.tx.syms[s].end_rx;
    end
    if (!have) begin
      tb_error($sformatf("%s: a symbol around write %0d was not output", what, w));
      continue;
    end
    $display("%s: write %0d, first output cell after the last useful sample of l %0d to %0d: %0d %0d %0d %0d samples, expected step %0d at l %0d",
             what, w, env.tx.syms[j].l - 1, env.tx.syms[j].l + 2, lat[0], lat[1], lat[2], lat[3], shift, env.tx.syms[j].l + 1);
    tb_check(rabs(lat[1] - lat[0]) <= rabs(shift) / 4.0 && rabs(lat[3] - lat[2]) <= rabs(shift) / 4.0 &&
             rabs(lat[2] - lat[1] - shift) <= rabs(shift) / 4.0, $sformatf(
             "%s: write %0d in the window of l %0d: output times %0d %0d %0d %0d samples after l %0d to %0d, expected a step of %0d at l %0d alone",
             what, w, env.tx.syms[j].l, lat[0], lat[1], lat[2], lat[3], env.tx.syms[j].l - 1, env.tx.syms[j].l + 2,
             shift, env.tx.syms[j].l + 1));
  end
endtask
