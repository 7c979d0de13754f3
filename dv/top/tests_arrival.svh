// Preamble arrival at the start of tracking

localparam int ARRIVAL_SPAN = 300;  // input samples after a frame start within which TRACK must begin
localparam int unsigned ARRIVAL_TRACK_RESET = 32'h0012_0040;  // TRACK at its reset value

// The first entry into TRACK against the frame starts: it must lie between a preamble's start and 'span' samples
// after it, and that preamble must decode, so that it is the first one measured after lock while the lock's own
// move still waits for the next frame start.
function automatic void arrival_check_case(string what, int span);
  int f = -1;
  int lo, hi, p;
  if (env.mon.track_in_lo.size() == 0) begin
    tb_check(0, $sformatf("%s test design: STATE never reached TRACK", what), "arrival");
    return;
  end
  foreach (env.mon.frame_rx_start[i]) if (env.mon.frame_rx_start[i] <= env.mon.track_in_lo[0]) f = i;
  if (f < 0) begin
    tb_check(0, $sformatf("%s test design: TRACK began before the first frame", what), "arrival");
    return;
  end
  p = env.mon.frame_rx_start[f];
  lo = env.mon.track_in_lo[0] - p;
  hi = env.mon.track_in_hi[0] - p;
  $display("%s: TRACK began %0d to %0d input samples after frame %0d's preamble at %0d", what, lo, hi, f, p);
  tb_check(hi <= span, $sformatf(
           "%s test design: TRACK began %0d to %0d samples after frame %0d's start, the case needs at most %0d", what, lo,
           hi, f, span), "arrival");
  tb_check(case_decoded_near(p, 8) && f + 1 < env.mon.frame_rx_start.size() &&
           case_decoded_near(env.mon.frame_rx_start[f+1], 8), $sformatf(
           "%s test design: the preambles of frames %0d and %0d, around the start of TRACK, were not both decoded", what,
           f, f + 1), "arrival");
  tb_check(env.mon.track_start_sent.size() == 1 && env.mon.in_track, $sformatf(
           "%s: tracking started %0d times and %s at the end", what, env.mon.track_start_sent.size(),
           env.mon.in_track ? "held" : "had ended"), "arrival");
endfunction

// GI 1/128, five symbols a frame with two P2 symbols, a flat channel without clock offset, 0.19 carrier off, the
// loops off and TRACK at its reset value (blocks of four after the first two). The input keeps the noise of 30 dB
// SNR, because without noise the per-symbol and whole-run MER bounds compare the core's fixed-point floor of about
// 42 dB with a reference receiver at 58 dB. SYNC.LOCK_COUNT and the integer search range place the start of TRACK
// after a frame start, within 'span' samples, or anywhere before the next preamble when span is negative, so that
// the first preamble measured after lock is detected while the lock's own move still waits for the next frame
// start. Both moves then take effect together and must add up to that preamble's error alone. The scoreboard's
// cell and CSI bounds, the per-symbol MER and the FFT window bound decide.
task automatic t_arrival(int lg, int lead, int range, int lock_count, int span = ARRIVAL_SPAN);
  dln_cfg c = flat_cfg(lg);
  dln_cfg list[$] = '{c};
  string what = $sformatf("arrival %0dK", 1 << (lg - 10));
  c.gi_frac = 32;
  c.nsym = 5;
  c.np2 = 2;
  c.cfo_frac_milli = 190;
  c.trk_range = range;
  c.sync_lock_count = lock_count;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  // TRACK's entry is read to about 20 input samples
  env.mon.period = 128;
  env.tx.add_idle(lead);
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  env.fw.wr(A_TRACK, ARRIVAL_TRACK_RESET);
  env.wait_done();
  arrival_check_case(what, (span < 0) ? c.l_frame - 2048 : span);
endtask
