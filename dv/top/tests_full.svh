// GUARD FRACTIONS X 4096
localparam int FULL_GI_1_128 = 32;
localparam int FULL_GI_1_32 = 128;
localparam int FULL_GI_1_8 = 512;
localparam int FULL_GI_19_256 = 304;

// REGISTERS BEYOND THE ENVIRONMENT'S MAP
localparam int FULL_A_LOCK_CAUSE = 'h230;
localparam int FULL_A_CNT_SYM_OUT = 'h260;
localparam int FULL_A_CNT_FRAMES = 'h264;
localparam int FULL_A_CNT_PRE_MISS = 'h268;

// PORT TIMES
longint full_in_cycle[int];  // symbol seq -> cycle of its last useful input sample
longint full_tlast_cycle[int];  // symbol seq -> cycle of its tlast

// CONFIGURATIONS
function automatic dln_cfg full_cfg(int lg, int channel, int gi_frac, int nsym = 4);
  dln_cfg c = flat_cfg(lg);
  c.gi_frac = gi_frac;
  c.channel = channel;
  // grid store: C / Dx + 1 within the large build's 4,864 carriers
  c.dx = (lg >= 15) ? 6 : 3;
  c.dy = 4;
  c.nsym = nsym;
  return c;
endfunction

// extended carrier count with every data-symbol phase equal, as carriers_for keeps it
function automatic int full_ext_carriers(int lg, int modulus);
  int nominal = (lg == 13) ? 6913 : (lg == 14) ? 13921 : 27841;
  return nominal - ((nominal - 2) % modulus);
endfunction

// a new carrier count after setup; the interleaver and PN are drawn again for it
function automatic void full_set_carriers(dln_cfg c, int count);
  c.c = count;
  c.taps_even = 0;
  c.pn_len = 0;
  c.derive(env.rng);
  foreach (c.cd_phase[r])
    if (c.cd_phase[r] != c.cd_data)
      $fatal(1, "model: phase %0d has %0d data cells, phase 0 has %0d", r, c.cd_phase[r], c.cd_data);
endfunction

// one output frame at least
function automatic int full_frame_cells(dln_cfg c);
  return (c.nsym - c.np2) * c.cd_data + c.np2 * c.cd_p2;
endfunction

// CHECKS
// The reference receiver must work on the plan, or a pass within 0.5 dB of it means nothing. Its loss
// against the true channel is checked per cell class, held grid carriers and interpolated carriers, against
// the loss that its own estimator's noise and bias predict, with three standard deviations of the noise.
// The prediction is a series in the estimate's relative noise, so cells in notches where that exceeds
// FULL_MODEL_RHO are left out of it. A cell's error is capped at the largest that the saturated port allows.
localparam real FULL_MODEL_RHO = 0.05;

function automatic void full_check_model();
  real sv = 0.0, sn = 0.0, cap, genie, model;
  real s_true[2], s_pred[2], s_model[2], cells[2];
  int notch = 0;
  string name[2] = '{"interpolated", "held"};
  dln_cfg b = env.base;
  // cells that share one pilot's noise, at most: two cubic segments on each side over Dy symbols, and the
  // filter's memory
  real shared = b.dy * (4.0 * b.dx - 1.0) * ((b.chest_filter == 1) ? 2.0 ** b.chest_shift : 1.0);
  foreach (s_true[c]) begin
    s_true[c] = 0.0;
    s_pred[c] = 0.0;
    s_model[c] = 0.0;
    cells[c] = 0.0;
  end
  foreach (env.tx.syms[i]) begin
    dln_sym s = env.tx.syms[i];
    for (int q = 0; q < s.cd; q++) begin
      int c = s.held[q];
      sv += s.v_re[q] ** 2 + s.v_im[q] ** 2;
      cap = (rabs(s.v_re[q]) + 4.0) ** 2 + (rabs(s.v_im[q]) + 4.0) ** 2;
      sn += (s.sig2[q] < cap) ? s.sig2[q] : cap;
      if (s.rho[q] > FULL_MODEL_RHO) begin
        notch++;
        continue;
      end
      s_true[c] += (s.sig2[q] < cap) ? s.sig2[q] : cap;
      s_pred[c] += (s.pred2[q] < cap) ? s.pred2[q] : cap;
      s_model[c] += (s.m_re[q] - s.v_re[q]) ** 2 + (s.m_im[q] - s.v_im[q]) ** 2;
      cells[c] += 1.0;
    end
  end
  genie = 10.0 * $log10(sv / sn);
  model = env.model_mer();
  $display("model: MER with the true channel %0.2f dB, reference receiver %0.2f dB (%0.2f dB apart), %0d notch cells",
           genie, model, genie - model, notch);
  foreach (s_true[c]) begin
    real loss, predicted, allowed;
    if (cells[c] == 0.0) continue;
    loss = 10.0 * $log10(s_model[c] / s_true[c]);
    predicted = 10.0 * $log10(s_pred[c] / s_true[c]);
    allowed = predicted + 10.0 * $log10(1.0 + 3.0 / $sqrt(cells[c] / shared));
    $display("model: %s cells %0d, loss %0.2f dB against the true channel, predicted %0.2f dB, allowed %0.2f dB",
             name[c], int'(cells[c]), loss, predicted, allowed);
    tb_check(loss <= allowed, $sformatf(
             "test design: reference receiver loses %0.2f dB on %s cells, more than the %0.2f dB its estimator allows",
             loss, name[c], allowed));
  end
  // Saturation bounds a notch's error below the cap, so only the flat channel has an upper bound.
  if (env.base.channel == CH_FLAT)
    tb_check(model <= genie + 0.3, $sformatf(
             "test design: reference receiver MER %0.2f dB above the true-channel MER %0.2f dB", model, genie));
endfunction

// size, guard and count adopted, lock held, GUARD_LEN the frame's
task automatic full_check_acquired(dln_cfg c);
  int unsigned st, glen;
  env.apb.read(A_STATE, st);
  env.apb.read(A_GUARD_LEN, glen);
  tb_check(st[2:0] == ST_TRACK && st[4] == 1'b1 && st[17:15] == 3'b111, $sformatf(
           "STATE 0x%08x at the end: not tracking with every parameter known", st));
  tb_check(st[11:8] == c.fft_log2 && st[14:12] == c.gi_entry() && st[31:20] == c.nsym, $sformatf(
           "STATE 0x%08x: size 2^%0d guard entry %0d count %0d, expected 2^%0d, %0d, %0d", st, st[11:8], st[14:12],
           st[31:20], c.fft_log2, c.gi_entry(), c.nsym));
  tb_check(glen == c.g, $sformatf("GUARD_LEN %0d, expected %0d", glen, c.g));
  if (env.sb.first_seq >= 0)
    $display("acquisition: output starts with frame %0d of %0d, state history%s", env.tx.syms[env.sb.first_seq].frame,
             env.tx.frame_cfg.size(), env.mon.history);
endtask

// PORT WATCHER
// Samples at the same point of the cycle as the sink, after the scoreboard has taken the beat
task automatic full_watch_ports();
  int next = 0;
  int idx;
  forever begin
    @(negedge clk);
    #4.5;
    if (tif.rst_n === 1'b1 && tif.in_valid === 1'b1) begin
      idx = env.drv.sent - 1;
      while (next < env.tx.syms.size() && env.tx.syms[next].start_tx + env.tx.syms[next].cfg.n - 1 < idx) next++;
      if (next < env.tx.syms.size() && env.tx.syms[next].start_tx + env.tx.syms[next].cfg.n - 1 == idx) begin
        full_in_cycle[next] = tif.cycle;
        next++;
      end
    end
    if (tif.tvalid === 1'b1 && tif.tready === 1'b1 && tif.tlast === 1'b1 && env.sb.last_seq >= 0 && !env.sb.in_sym)
      full_tlast_cycle[env.sb.last_seq] = tif.cycle;
  end
endtask

// TESTS
// Requirement 3(b): MER within 0.5 dB of the reference receiver at 30 dB SNR
task automatic t_full_mer(int lg, int channel);
  // G = 256 at 8K (1/32) and 32K (1/128), longer than both profiles
  dln_cfg c = full_cfg(lg, channel, (lg >= 15) ? FULL_GI_1_128 : FULL_GI_1_32);
  dln_cfg list[$] = '{c};
  // Firmware backs the window off into the guard, as it would for echoes: the
  // preamble timing lands up to about 20 samples late on these profiles, and
  // 32 of the 256 guard samples keep the window clear of the next symbol.
  c.backoff = 32;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  full_check_model();
  env.wait_done();
  full_check_acquired(c);
endtask

// Requirement 3(b) with the tracking loops on at the recommended gains, as firmware runs them: 12 symbols a
// frame give 10 pairs a frame, and the MER is compared over the symbols after the loops' settling pairs
task automatic t_full_mer_loops(int lg, int channel, int ppm_tenths = 0);
  dln_cfg c = full_cfg(lg, channel, (lg >= 15) ? FULL_GI_1_128 : FULL_GI_1_32, 12);
  dln_cfg list[$] = '{c};
  int from, symbols = 0;
  real v2 = 0.0, e_dut = 0.0, e_model = 0.0, worst = 99.0, mer_dut, mer_model;
  c.backoff = 32;
  c.ppm_tenths = ppm_tenths;
  c.trk_loops = TRK_LOOP_ENABLE | TRK_SHIFTS;
  env.check_out_start = 1;
  env.setup(list, 1);
  // the whole-run figure holds the pull-in, which the requirement leaves out
  env.mer_margin = -1.0;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, loop_frames(c));
  env.tx.add_frame(c, -1, 1);
  run_plan();
  full_check_model();
  fork
    poll_words(7 * c.n / 2);
  join_none
  env.wait_done();
  full_check_acquired(c);

  from = settle_point(LOOP_SETTLE_PAIRS);
  check_word_steps(from, track_until(), "mer loops");
  foreach (env.sb.done_v2[seq]) begin
    dln_sym s = env.tx.syms[seq];
    real md, mm;
    if (s.start_tx < from) continue;
    md = 10.0 * $log10(env.sb.done_v2[seq] / env.sb.done_e_dut[seq]);
    mm = 10.0 * $log10(env.sb.done_v2[seq] / env.sb.done_e_model[seq]);
    if (md - mm < worst) worst = md - mm;
    v2 += env.sb.done_v2[seq];
    e_dut += env.sb.done_e_dut[seq];
    e_model += env.sb.done_e_model[seq];
    symbols++;
  end
  mer_dut = (e_dut > 0.0) ? 10.0 * $log10(v2 / e_dut) : 99.0;
  mer_model = (e_model > 0.0) ? 10.0 * $log10(v2 / e_model) : 99.0;
  $display("mer loops: %0d symbols from input sample %0d, core %0.2f dB, reference receiver %0.2f dB, worst symbol %0.2f dB",
           symbols, from, mer_dut, mer_model, worst);
  tb_check(symbols >= 2 * c.nsym, $sformatf("%0d symbols after the settling point, at least %0d needed", symbols,
                                            2 * c.nsym));
  tb_check(mer_dut >= mer_model - 0.5, $sformatf(
           "core MER %0.2f dB after settling, more than 0.5 dB below the reference %0.2f dB", mer_dut, mer_model), "run_mer");
endtask

// guard detection and lock on a multipath profile with the guard given
task automatic t_full_guard(int lg, int channel, int gi_frac);
  dln_cfg c = full_cfg(lg, channel, gi_frac);
  dln_cfg list[$] = '{c};
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  full_check_model();
  env.wait_done();
  full_check_acquired(c);
endtask

// Requirement 3(d): 32K at the shortest guard, every symbol within one symbol period with tready high
task automatic t_full_rate(bit independent);
  dln_cfg c = full_cfg(15, CH_FLAT, FULL_GI_1_128, 6);
  dln_cfg list[$] = '{c};
  longint period, latency, excess, worst, worst_last, longest, longest_last, growth;
  longint first_of_l[int];
  int measured, last_measured, output_frames;
  int frame_seen[int];
  int unsigned cnt_sym_out, cnt_frames, cnt_pre_miss, cnt_drop_sym, cnt_drop_cell, irq_st;
  c.independent = independent;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  fork
    full_watch_ports();
  join_none
  env.wait_done();
  full_check_acquired(c);

  // per symbol: last useful input sample to tlast, less one symbol in the in-place exchange
  period = 7 * longint'(c.n + c.g);
  worst = -period;
  worst_last = -period;
  longest = 0;
  longest_last = 0;
  growth = 0;
  measured = 0;
  last_measured = 0;
  foreach (full_tlast_cycle[s]) begin
    dln_sym sym = env.tx.syms[s];
    bit frame_last = (sym.l == c.nsym - 1);
    if (!full_in_cycle.exists(s)) begin
      tb_error($sformatf("symbol seq %0d has a tlast but its last input sample was not seen", s));
      continue;
    end
    latency = full_tlast_cycle[s] - full_in_cycle[s];
    excess = independent ? latency : latency - period;
    frame_seen[sym.frame] = 1;
    if (frame_last) begin
      last_measured++;
      if (excess > worst_last) worst_last = excess;
      if (latency > longest_last) longest_last = latency;
    end else begin
      measured++;
      if (excess > worst) worst = excess;
      if (latency > longest) longest = latency;
    end
    if (!first_of_l.exists(sym.l)) first_of_l[sym.l] = latency;
    else if (latency - first_of_l[sym.l] > growth) growth = latency - first_of_l[sym.l];
    tb_check(excess <= period, $sformatf(
             "frame %0d l %0d: tlast %0d cycles after its last input sample, %0d over the one-symbol allowance of %0d",
             sym.frame, sym.l, latency, excess - period, period));
  end
  output_frames = frame_seen.num();
  $display("rate: %s mode, symbol period %0d cycles, one-symbol latency %0s subtracted", independent ? "drained" : "in-place",
           period, independent ? "not" : "");
  $display("rate: %0d symbols, longest latency %0d cycles, checked value %0d cycles (%0.1f %% of the period)", measured,
           longest, worst, 100.0 * worst / period);
  $display("rate: %0d frame-last symbols, longest latency %0d cycles, checked value %0d cycles (%0.1f %% of the period)",
           last_measured, longest_last, worst_last, 100.0 * worst_last / period);
  $display("rate: latency growth over the run %0d cycles", growth);
  tb_check(measured + last_measured >= c.nsym, $sformatf("only %0d symbols timed", measured + last_measured));
  tb_check(growth <= 7 * c.g, $sformatf("latency grew by %0d cycles over the run, more than a guard interval", growth));

  // nothing dropped, the output kept pace
  env.apb.read(FULL_A_CNT_SYM_OUT, cnt_sym_out);
  env.apb.read(FULL_A_CNT_FRAMES, cnt_frames);
  env.apb.read(FULL_A_CNT_PRE_MISS, cnt_pre_miss);
  env.apb.read(A_CNT_DROP_SYM, cnt_drop_sym);
  env.apb.read(A_CNT_DROP_CELL, cnt_drop_cell);
  env.apb.read(A_IRQ_STATUS, irq_st);
  $display("rate: CNT_SYM_OUT %0d CNT_FRAMES %0d CNT_PRE_MISS %0d CNT_DROP_SYM %0d CNT_DROP_CELL %0d, %0d frames output",
           cnt_sym_out, cnt_frames, cnt_pre_miss, cnt_drop_sym, cnt_drop_cell, output_frames);
  tb_check(cnt_drop_sym == 0 && cnt_drop_cell == 0 && !irq_st[IRQ_OUT_DROP], $sformatf(
           "with tready high: CNT_DROP_SYM %0d CNT_DROP_CELL %0d IRQ_STATUS 0x%03x", cnt_drop_sym, cnt_drop_cell,
           irq_st));
  tb_check(cnt_sym_out == env.sb.symbols, $sformatf("CNT_SYM_OUT %0d, %0d symbols output whole", cnt_sym_out,
                                                    env.sb.symbols));
  tb_check(cnt_frames >= output_frames && cnt_frames <= env.tx.frame_cfg.size(), $sformatf(
           "CNT_FRAMES %0d with %0d frames output of %0d sent", cnt_frames, output_frames, env.tx.frame_cfg.size()));
  tb_check(cnt_pre_miss == 0, $sformatf("CNT_PRE_MISS %0d on a clean channel", cnt_pre_miss));
endtask

// extended carriers with the integer offset at the edge of the preamble search range (32 preamble carriers)
task automatic t_full_extended(int lg, int sign);
  dln_cfg c = full_cfg(lg, CH_FLAT, FULL_GI_1_128);
  dln_cfg list[$] = '{c};
  int per_pre;  // symbol carriers per preamble carrier
  env.setup(list, 1);
  per_pre = c.n / 1024;
  full_set_carriers(c, full_ext_carriers(lg, c.dx * c.dy));
  c.cfo_int = sign * (32 * per_pre + env.rng.range(0, (3 * per_pre) / 8));
  c.cfo_frac_milli = env.rng.range(-400, 400);
  // the reference receiver takes the core's own input, as in t_e2e_size at an integer offset
  env.ref_from_input = 1;
  $display("extended: C %0d, carrier offset %0.3f preamble carriers", c.c,
           (c.cfo_int + c.cfo_frac_milli / 1000.0) / per_pre);
  env.mer_margin = 0.5;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  full_check_model();
  env.wait_done();
  full_check_acquired(c);
endtask

// DR-2 on the small build: the transmitter changes from 8K to a size above the build at the same frame length
task automatic t_full_dr2_small(int big_log2);
  dln_cfg a = full_cfg(13, CH_FLAT, FULL_GI_1_8, 2 << (big_log2 - 13));
  dln_cfg b = full_cfg(big_log2, CH_FLAT, FULL_GI_1_8, 2);
  dln_cfg list[$];
  int change_frame = 7;
  int resume_frame = change_frame + 3;
  int before_ok = 1, after = 0;
  int max_size_seen = 0;
  int unsigned cause, st;
  if (BUILD_LOG2 > 13) $fatal(1, "test needs the small build");
  b.dx = 3;
  list = '{a, b};
  env.setup(list, 1);
  if (a.l_frame != b.l_frame) $fatal(1, "model: frame lengths %0d and %0d differ", a.l_frame, b.l_frame);
  env.sb.accounting = 0;
  env.lock_lost_min = 1;
  env.lock_lost_max = 1;
  env.decode_err_min = 1;
  env.decode_err_max = resume_frame - change_frame;
  env.tx.add_idle(700);
  add_frames(a, change_frame);
  add_frames(b, resume_frame - change_frame);
  add_frames(a, frames);
  env.tx.add_frame(a, -1, 1);
  foreach (env.tx.syms[i]) if (env.tx.syms[i].cfg == b) env.tx.syms[i].forbid = 1;
  run_plan();
  fork
    full_watch_ports();
    forever begin
      repeat (4096) @(negedge clk);
      if (env.done) break;
      env.apb.read(A_STATE, st);
      if (st[11:8] > max_size_seen) max_size_seen = st[11:8];
    end
    begin
      // output after the lock is regained is a new segment that starts with a P2 symbol
      while (!(env.drv.sent >= env.mon.frame_rx_start[resume_frame] && !env.sb.in_sym)) @(negedge clk);
      env.sb.resync = 1;
    end
  join_none
  env.wait_done();

  // the frame before the change is output whole, a later 8K frame after the lock is regained
  foreach (env.tx.syms[i]) begin
    if (env.tx.syms[i].frame == change_frame - 1 && !full_tlast_cycle.exists(i)) before_ok = 0;
    if (env.tx.syms[i].frame >= resume_frame && full_tlast_cycle.exists(i)) after++;
  end
  env.apb.read(FULL_A_LOCK_CAUSE, cause);
  $display("dr2 small: largest STATE size 2^%0d, LOCK_CAUSE %0d, %0d symbols after the 8K frames resume", max_size_seen,
           cause, after);
  tb_check(max_size_seen <= 13, $sformatf("STATE showed FFT size 2^%0d on the small build", max_size_seen));
  tb_check(before_ok == 1, $sformatf("frame %0d, before the change, not output whole", change_frame - 1));
  tb_check(after > 0, "no symbol output after the 8K frames resumed");
  // an entry above FFT_MAX_LOG2 is unmapped, though its size also differs from the current one
  tb_check(cause[2:0] == 3 || cause[2:0] == 2, $sformatf("LOCK_CAUSE %0d, expected unmapped size (3) or size change (2)",
                                                         cause[2:0]));
endtask

// shortest guard at 32K with a clock offset, so the frame length in input samples is not a whole count of symbols
task automatic t_full_round();
  dln_cfg c = full_cfg(15, CH_LONG_ECHO, FULL_GI_1_128, 5);
  dln_cfg list[$] = '{c};
  c.ppm_tenths = 200;
  env.setup(list, 1);
  env.mer_margin = 0.5;
  env.min_cells = full_frame_cells(c);
  env.tx.add_idle(env.rng.range(300, 1500));
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  $display("round: frame of %0d samples is %0.2f input samples at %0.1f ppm, %0.4f symbols after the preamble", c.l_frame,
           c.l_frame * (1.0 + c.ppm_tenths * 1e-7), c.ppm_tenths / 10.0,
           (c.l_frame * (1.0 + c.ppm_tenths * 1e-7) - 2048) / (c.n + c.g));
  full_check_model();
  env.wait_done();
  full_check_acquired(c);
endtask
