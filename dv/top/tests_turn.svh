// The readout turn across pilot patterns, estimators, backoffs and channels

// READOUT TURN
// 8K or 32K (+LG), G = 256, the pilot pattern of +DX and +DY, the estimator of +CHEST as in chest, the flat
// channel or the long echo (+CHANNEL), and the window backoff of +BACKOFF, or with +BACKOFF_MAX the largest
// that still moves the window, G - A. The loops run at the recommended gains on frames of 12 symbols, as in
// the MER runs with the loops on, so that the plan reaches their settling point.
task automatic t_turn();
  dln_cfg c = loop_cfg(13);
  dln_cfg list[$];
  int combo = 0, offset, spread;
  real step;
  void'($value$plusargs("CHEST=%d", combo));
  void'($value$plusargs("DX=%d", c.dx));
  void'($value$plusargs("DY=%d", c.dy));
  c.channel = CH_FLAT;
  void'($value$plusargs("CHANNEL=%d", c.channel));
  c.gi_frac = (c.fft_log2 >= 15) ? FULL_GI_1_128 : FULL_GI_1_32;
  c.nsym = 12;
  c.chest_cubic = combo[0];
  c.chest_filter = combo[1];
  c.chest_shift = 2;
  c.backoff = 0;
  void'($value$plusargs("BACKOFF=%d", c.backoff));
  list.push_back(c);
  env.setup(list, 1);
  if ($test$plusargs("BACKOFF_MAX")) begin
    c.backoff = 0;
    c.backoff = c.g - c.window_offset();
  end
  if (c.dx * c.dy > 64 || c.c / c.dx + 1 > ((BUILD_LOG2 > 13) ? 4864 : 2560))
    $fatal(1, "model: Dx %0d Dy %0d is beyond the build's limits", c.dx, c.dy);
  env.mer_margin = 0.5;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  offset = c.window_offset();
  step = 2.0 * PI * c.dx * offset / c.n;
  $display("turn: Dx %0d Dy %0d, cubic %0d, time filter %0d, channel %0d, backoff %0d, window offset %0d (%0.2f rad between grid carriers)",
           c.dx, c.dy, c.chest_cubic, c.chest_filter, c.channel, c.backoff, offset, step);
  run_plan();
  // The predicted loss of the reference receiver has no term for samples of the previous symbol, so it is
  // checked only where the delay spread fits the guard that the window leaves.
  spread = env.ch.delay[env.ch.delay.size()-1];
  if (spread <= c.g - offset) full_check_model();
  else $display("turn: reference receiver not checked against the true channel, delay spread %0d beyond G - W = %0d",
                spread, c.g - offset);
  fork
    poll_words(7 * c.n / 2);
  join_none
  env.wait_done();
  check_word_steps(settle_point(LOOP_SETTLE_PAIRS), track_until(), "turn");
  check_symbol_mer(settle_point(LOOP_SETTLE_PAIRS), 0.5, 2 * c.nsym, "turn");
  $display("turn: window end to the last carrier at fdi, worst %0d cycles over %0d symbols, symbol period %0d",
           window_worst, window_symbols, 7 * (c.n + c.g));
endtask
