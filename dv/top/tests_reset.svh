// Tests of the receiving mode that TRK and MER_CTRL select at reset

// RESET VALUES
// The reset values are the specification's recommendation: LOOP_ENABLE with the recommended shifts and the
// integer search off in TRK, and the MER loss of lock at MER_LOSS_DB for MER_LOSS_COUNT pairs in MER_CTRL.
// Firmware reads them back instead of writing them.
function automatic void loops_at_reset(dln_cfg c);
  c.trk_range = 0;
  c.trk_search = 0;
  c.trk_loops = TRK_LOOP_ENABLE | TRK_SHIFTS;
  env.fw.trk_at_reset = 1;
endfunction

function automatic void mer_loss_at_reset(dln_cfg c);
  c.mer_ctrl = mer_loss_ctrl();
  env.fw.mer_ctrl_at_reset = 1;
endfunction

// RECEIVING MODE
// a clock offset beyond the measurement mode's range with TRK and MER_CTRL at reset: the loops pull in, the MER
// loss of lock never fires, and every output cell is checked from the first output frame on
task automatic t_reset_mode(int lg, int ppm_tenths);
  dln_cfg c = loop_cfg(lg);
  dln_cfg list[$] = '{c};
  int unsigned cause;
  string what = $sformatf("receiving mode at %0dK, %0.1f ppm", 1 << (c.fft_log2 - 10), ppm_tenths / 10.0);
  c.ppm_tenths = ppm_tenths;
  c.cfo_frac_milli = 180;
  loops_at_reset(c);
  mer_loss_at_reset(c);
  env.setup(list, 1);
  if (c.fft_log2 <= 11) env.mon.words_on_track = 0;
  env.mer_margin = 0.5;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  fork
    poll_words(7 * c.n / 2);
  join_none
  env.wait_done();
  env.apb.read(A_LOCK_CAUSE, cause);
  tb_check(cause[2:0] == 0, $sformatf("%s: LOCK_CAUSE %0d, tracking ended", what, cause[2:0]));
  tb_check(env.mon.tracks_seen == 1 && env.mon.track_end_sent.size() == 0,
           $sformatf("%s: tracking started %0d times and ended %0d times", what, env.mon.tracks_seen,
                     env.mon.track_end_sent.size()));
  loop_finish(0.0, what);
endtask

// MEASUREMENT MODE OUT OF RANGE
// top_round_32k with TRK written 0 and MER_CTRL at reset: 32K, GI 1/128, five symbols a frame, long echo, +20 ppm.
// The clock estimate is 0 and nothing takes the offset out, so the MER loss of lock must end tracking with cause 4
// and IRQ LOCK_LOST after MER_LOSS_COUNT measured pairs, and acquisition must lock again. The drift of 0.66 sample a
// symbol lies at the threshold's 0.65, so a later pair can fall under it and restart the count: the first loss is
// held to its due time, later ones are reported. Every symbol windowed in TRACK is outside the measurement mode's
// range and is compared without failing.
task automatic t_round_mer();
  dln_cfg c = full_cfg(15, CH_LONG_ECHO, FULL_GI_1_128, 5);
  dln_cfg list[$] = '{c};
  int period, deadline, end_sent;
  int unsigned cause, irq_st;
  c.ppm_tenths = 200;
  c.trk_range = 0;
  c.trk_search = 0;
  c.trk_loops = 0;
  mer_loss_at_reset(c);
  env.setup(list, 1);
  env.mer_margin = -1.0;
  env.check_words = 0;
  env.mon.words_on_track = 0;
  env.sb.accounting = 0;
  env.min_cells = 0;
  env.lock_lost_min = 1;
  env.lock_lost_max = frames;
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  period = c.n + c.g;
  run_plan();
  fork
    mark_until_loss();
  join_none
  env.wait_done();

  env.apb.read(A_LOCK_CAUSE, cause);
  env.apb.read(A_IRQ_STATUS, irq_st);
  tb_check(cause[2:0] == 4, $sformatf("RR-5: LOCK_CAUSE %0d, expected 4 (low MER)", cause[2:0]));
  tb_check(irq_st[IRQ_LOCK_LOST], "RR-5: IRQ LOCK_LOST not set");
  if (env.mon.track_start_sent.size() == 0 || env.mon.track_end_sent.size() == 0) begin
    tb_error($sformatf("RR-5: tracking started %0d times and ended %0d times (state history%s)",
                       env.mon.track_start_sent.size(), env.mon.track_end_sent.size(), env.mon.history));
    return;
  end
  deadline = loss_due(env.mon.track_start_sent[0]);
  end_sent = env.mon.track_end_sent[0];
  $display("RR-5: TRACK from input sample %0d, ended at %0d (%0.2f symbol periods later), loss due by %0d",
           env.mon.track_start_sent[0], end_sent, real'(end_sent - env.mon.track_start_sent[0]) / period, deadline);
  tb_check(end_sent <= deadline, $sformatf("RR-5: tracking ended at input sample %0d, after the %0d pairs due by %0d",
                                           end_sent, MER_LOSS_COUNT, deadline));
  tb_check(env.mon.track_start_sent.size() >= 2 && env.mon.track_start_sent[1] > end_sent,
           $sformatf("RR-5: acquisition did not lock again after the loss (state history%s)", env.mon.history));
  for (int t = 1; t < env.mon.track_end_sent.size() && t < env.mon.track_start_sent.size(); t++)
    $display("RR-5: TRACK %0d from input sample %0d ended at %0d, %0.2f symbol periods later, the loss due by %0d",
             t, env.mon.track_start_sent[t], env.mon.track_end_sent[t],
             real'(env.mon.track_end_sent[t] - env.mon.track_start_sent[t]) / period,
             loss_due(env.mon.track_start_sent[t]));
  $display("RR-5: %0d starts of TRACK, %0d ends; suspect symbols %0d good cells, %0d wrong",
           env.mon.track_start_sent.size(), env.mon.track_end_sent.size(), env.sb.suspect_good, env.sb.suspect_bad);
endtask

// the latest input sample at which the MER loss of lock ends a TRACK started at input sample from: the guard after
// the update of the last counted pair
function automatic int loss_due(int from);
  return pair_end(from, MER_LOSS_COUNT) + 2 * (env.base.n + env.base.g);
endfunction

// at each start of TRACK, the symbols windowed from a symbol before it on become suspect; the monitor sees the
// start at its next poll, long before those symbols reach the output
task automatic mark_until_loss();
  int marked = 0;
  forever begin
    while (env.mon.track_start_sent.size() == marked) @(negedge clk);
    begin
      int from = env.mon.track_start_sent[marked];
      foreach (env.tx.syms[i])
        if (env.tx.syms[i].start_tx - env.tx.syms[i].cfg.g >= from - (env.base.n + env.base.g))
          env.tx.syms[i].suspect = 1;
      $display("RR-5: TRACK %0d from input sample %0d, the loss due by %0d, symbols from then on suspect", marked,
               from, loss_due(from));
    end
    marked++;
  end
endtask
