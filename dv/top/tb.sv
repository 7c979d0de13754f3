// Top-level testbench of dln_top, one test per run selected by +TEST
`timescale 1ns / 1ps
`ifndef DLN_FFT_MAX_LOG2
`define DLN_FFT_MAX_LOG2 15
`endif

module tb;
  import dln_tb_pkg::*;
  import dln_tb_env_pkg::*;

  localparam int BUILD_LOG2 = `DLN_FFT_MAX_LOG2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  dln_tb_if tif (.clk(clk));

  // DUT
  dln_top dut (
      .clk          (clk),
      .rst_n        (tif.rst_n),
      .in_valid     (tif.in_valid),
      .in_i         (tif.in_i),
      .in_q         (tif.in_q),
      .m_axis_tvalid(tif.tvalid),
      .m_axis_tready(tif.tready),
      .m_axis_tdata (tif.tdata),
      .m_axis_tuser (tif.tuser),
      .m_axis_tlast (tif.tlast),
      .paddr        (tif.paddr),
      .psel         (tif.psel),
      .penable      (tif.penable),
      .pwrite       (tif.pwrite),
      .pwdata       (tif.pwdata),
      .pstrb        (tif.pstrb),
      .pprot        (tif.pprot),
      .prdata       (tif.prdata),
      .pready       (tif.pready),
      .pslverr      (tif.pslverr),
      .irq          (tif.irq)
  );

  // COVER POINTS OF THE TEST PLAN
  covergroup cg_plan with function sample (int lg, int gi, int dx, int dy, int channel, int bp, bit drops,
                                           bit indep);
    cp_size: coverpoint lg {bins k1 = {10}; bins k2 = {11}; bins k4 = {12}; bins k8 = {13}; bins k16 = {14}; bins k32 = {15};}
    cp_guard: coverpoint gi {bins entry[] = {[0 : 6]};}
    cp_dx: coverpoint dx {bins dx[] = {3, 6, 12, 24};}
    cp_dy: coverpoint dy {bins dy[] = {2, 4};}
    cp_channel: coverpoint channel {bins flat = {0}; bins long_echo = {1}; bins twelve = {2};}
    cp_backpressure: coverpoint bp {bins mode[] = {[0 : 3]};}
    cp_drops: coverpoint drops;
    cp_indep: coverpoint indep;
    x_size_channel: cross cp_size, cp_channel;
  endgroup
  cg_plan plan_cov = new;

  dln_env env;
  string test;
  string export_dir;
  int seed;
  int frames;

  // PLAN HELPERS
  function automatic dln_cfg flat_cfg(int lg);
    dln_cfg c = env.new_cfg();
    c.fft_log2 = lg;
    c.gi_frac = 512;
    c.dx = 3;
    c.dy = 4;
    c.dp2 = 3;
    c.np2 = 1;
    c.nsym = 5;
    c.qam16 = 1;
    c.channel = CH_FLAT;
    c.snr_db = 30;
    c.level_rms = 350;
    void'($value$plusargs("GI_FRAC=%d", c.gi_frac));
    return c;
  endfunction

  // +PRE_LC=n: PRE_LEN written with Lc = n while the core is disabled, the same split sent; after env.setup
  function automatic int split_from_plusarg(int lc = 542);
    void'($value$plusargs("PRE_LC=%d", lc));
    if (lc < 64 || lc > 960) $fatal(1, "PRE_LC %0d leaves a part shorter than 64 samples", lc);
    env.fw.pre_lc = lc;
    env.tx.pre_lc = lc;
    return lc;
  endfunction

  // 2K with a guard of 1/16, the second fixed format of the tests
  function automatic dln_cfg flat_cfg_2k();
    dln_cfg c = flat_cfg(11);
    if (!$test$plusargs("GI_FRAC=")) c.gi_frac = 256;
    return c;
  endfunction

  function automatic void add_frames(dln_cfg c, int count, int s2 = -1);
    repeat (count) env.tx.add_frame(c, s2);
  endfunction

  // index of the input sample just after the last symbol of frame f
  function automatic int frame_end_rx(int f);
    int e = 0;
    foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == f) e = env.tx.syms[i].end_rx;
    return e;
  endfunction

  task automatic run_plan();
    env.build();
    if (export_dir != "") dln_export::write(export_dir, env.tx, env.ref_re, env.ref_im, seed);
    env.start();
    env.bring_up();
  endtask

`include "tests_loop.svh"

  // TESTS
  task automatic t_e2e(int lg);
    dln_cfg c = flat_cfg(lg);
    dln_cfg list[$] = '{c};
    env.setup(list, 1);
    env.mer_margin = 0.5;
    env.tx.add_idle(env.rng.range(300, 1500));
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    run_plan();
    env.wait_done();
  endtask

  // RANDOM TEST
  // Plusargs fix a draw (+LG, +GI_FRAC, +CHANNEL, +BP) or add a stress: +CFO_EDGE puts the carrier offset
  // within the last preamble carrier of the preamble search, +STALL_SYMS=s gives the stall mode stalls of a
  // quarter to s symbol periods, +SWRESET resets in mid-traffic and +SIZE_CHANGE sends frames of another size
  // from a frame in tracking on. Without them the draw is the fixed seeds' own.
  int random_force_lg = 0, random_force_gi = 0, random_force_channel = -1, random_force_bp = -1;
  int random_reset_after = -1;  // symbols output before the software reset
  bit random_reset_done = 0;
  longint random_reset_cells = 0;

  function automatic bit random_draw(dln_cfg c);
    if (random_force_lg == 0 && random_force_gi == 0 && random_force_channel < 0 && random_force_bp < 0)
      return c.randomize();
    return c.randomize() with {
      random_force_lg > 0 -> fft_log2 == random_force_lg;
      random_force_gi > 0 -> gi_frac == random_force_gi;
      random_force_channel >= 0 -> channel == random_force_channel;
      random_force_bp >= 0 -> backpressure == random_force_bp;
    };
  endfunction

  // the second format of +SIZE_CHANGE: another size on the same channel, pilot grid and NP2
  function automatic bit random_draw_second(dln_cfg c, dln_cfg b);
    // the first format's fields as locals, since a name inside the constraint block is b's own member first
    int first_lg = c.fft_log2, first_channel = c.channel, first_dx = c.dx, first_dy = c.dy;
    int first_ksp = c.ksp, first_np2 = c.np2;
    b.srandom(seed + 7919);
    b.max_log2 = c.max_log2;
    b.backoff = c.backoff;
    if (!b.randomize() with {
          fft_log2 != first_lg;
          channel == first_channel;
          dx == first_dx;
          dy == first_dy;
          ksp == first_ksp;
          np2 == first_np2;
        })
      return 0;
    b.cfo_int = c.cfo_int;
    b.cfo_frac_milli = c.cfo_frac_milli;
    b.ppm_tenths = c.ppm_tenths;
    b.snr_db = c.snr_db;
    b.level_rms = c.level_rms;
    b.backpressure = c.backpressure;
    b.trk_loops = c.trk_loops;
    b.mer_ctrl = c.mer_ctrl;
    return 1;
  endfunction

  // total offset 31 to 32 preamble carriers either way
  function automatic void random_edge_offset(dln_cfg c);
    int per_pre = c.n / 1024;
    int total = env.rng.range(31000 * per_pre, 32000 * per_pre);  // thousandths of a carrier of N
    int whole = (total + 500) / 1000;
    int sign = env.rng.range(0, 1) ? 1 : -1;
    c.cfo_int = sign * whole;
    c.cfo_frac_milli = sign * (total - 1000 * whole);
  endfunction

  // software reset in mid-traffic, then an access in the first cycle after it
  task automatic random_soft_reset(dln_cfg c);
    int unsigned v, cause_before;
    bit err;
    int at;
    int target;
    while (env.sb.symbols < random_reset_after) @(negedge clk);
    // in half the runs at a cell inside an output symbol, with a beat offered, else anywhere in a symbol period
    if (env.rng.range(0, 1)) begin
      target = env.rng.range(1, c.cd_p2 - 2);
      while (!(env.sb.out_in_sym() && env.sb.out_cells() >= target) && env.drv.sent < env.drv.si.size())
        @(negedge clk);
    end else repeat (env.rng.range(0, 7 * (c.n + c.g))) @(negedge clk);
    env.apb.read(A_LOCK_CAUSE, cause_before);
    $display("random: software reset at cycle %0d, input sample %0d, after %0d symbols out%s", tif.cycle, env.drv.sent,
             env.sb.symbols, env.sb.out_in_sym() ? $sformatf(", at cell %0d of a symbol", env.sb.out_cells()) : "");
    env.apb.acquire();
    env.apb.transfer(1, A_CTRL, 32'h3, 4'hF, v, err);
    at = env.drv.sent;
    // Cleared symbols are no drops, so they are optional only where a stall may have dropped them first.
    env.sb.restart(0, env.allow_drops);
    env.mon.track_break(at);
    env.apb.transfer(0, A_STATE, 0, 0, v, err, 1);
    env.apb.busy = 0;
    tb_check(!err && v[2:0] == ST_SEARCH && v[4] == 0 && v[17:15] == 0, $sformatf(
             "first access after the software reset: STATE 0x%08x pslverr %0d", v, err));
    env.mon.prev_state = ST_SEARCH;
    env.mon.prev_known = 0;
    // PRE_INDEX counts from the reset
    env.mon.index_base = at;
    env.mon.fe_restart();
    env.apb.check(A_CTRL, 1, 32'hFFFF_FFFF, "after the software reset");
    env.apb.check(A_LOCK_CAUSE, cause_before, 32'hFFFF_FFFF, "across the software reset");
    random_reset_cells = env.sb.cells;
    random_reset_done = 1;
  endtask

  // The first output frame after each start of TRACK from a cleared rate word is compared without failing
  // where the rate estimate was 0, as mark_first_frame does for the first.
  task automatic random_mark_frames(bit cleared[$]);
    int seen = 0;
    forever begin
      int first_frame = -1;
      int k;
      while (env.mon.tracks_seen == seen) @(negedge clk);
      seen = env.mon.tracks_seen;
      k = seen - 1;
      if (k >= cleared.size() || !cleared[k] || !env.mon.estimate_zero || env.base.ppm_tenths == 0) continue;
      foreach (env.tx.syms[i])
        if (first_frame < 0 && env.tx.syms[i].l == 0 && env.tx.syms[i].start_tx > env.mon.track_start_sent[k])
          first_frame = env.tx.syms[i].frame + env.fw.warm_frames(env.base);
      foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == first_frame) env.tx.syms[i].suspect = 1;
      $display("random: frame %0d, the first output of tracking %0d, compared without failing", first_frame, k);
    end
  endtask

  task automatic t_random();
    dln_cfg c = env.new_cfg();
    dln_cfg b = null;
    dln_cfg list[$];
    bit cleared[$];
    int stall_syms = 0;
    int change_frame = -1;
    int period;
    bit at_edge = $test$plusargs("CFO_EDGE");
    bit swreset = $test$plusargs("SWRESET");
    bit size_change = $test$plusargs("SIZE_CHANGE");
    c.srandom(seed);
    c.max_log2 = BUILD_LOG2;
    void'($value$plusargs("MAX_LOG2=%d", c.max_log2));
    void'($value$plusargs("BACKOFF=%d", c.backoff));
    void'($value$plusargs("LG=%d", random_force_lg));
    void'($value$plusargs("GI_FRAC=%d", random_force_gi));
    void'($value$plusargs("CHANNEL=%d", random_force_channel));
    void'($value$plusargs("BP=%d", random_force_bp));
    void'($value$plusargs("STALL_SYMS=%d", stall_syms));
    if (stall_syms > 0) random_force_bp = 2;
    if (!random_draw(c)) $fatal(1, "configuration randomization failed");
    // firmware settings: the recommended loop gains and the MER loss of lock
    c.trk_loops = TRK_LOOP_ENABLE | TRK_SHIFTS;
    c.mer_ctrl = mer_loss_ctrl();
    // +TRK sets other shift fields (TRK[31:12]); +LOOPS=0 leaves the loops, the MER loss and the warm frames off
    begin
      int unsigned shifts;
      if ($value$plusargs("TRK=%h", shifts)) c.trk_loops = TRK_LOOP_ENABLE | (shifts & 32'hFFFF_F000);
    end
    void'($value$plusargs("WARM_PAIRS=%d", env.fw.warm_pairs));
    void'($value$plusargs("MER_CTRL=%h", c.mer_ctrl));
    if ($test$plusargs("LOOPS=0")) begin
      c.trk_loops = 0;
      c.mer_ctrl = 0;
    end
    if (size_change) begin
      // a channel that fits one size only is drawn again
      b = env.new_cfg();
      for (int attempt = 0; attempt < 50 && !random_draw_second(c, b); attempt++)
        if (!random_draw(c)) $fatal(1, "configuration randomization failed");
      if (b.fft_log2 == c.fft_log2) $fatal(1, "no second size fits the drawn configuration");
    end
    env.check_out_start = 1;
    list.push_back(c);
    if (b != null) begin
      list.push_back(b);
      env.cp_wide = 1;
    end
    env.setup(list, env.rng.range(0, 1));
    if (b != null && (c.fft_log2 > 11 || b.fft_log2 > 11)) long_prbs();
    if (at_edge) random_edge_offset(c);
    env.sink.mode = c.backpressure;
    period = 7 * (c.n + c.g);
    if (stall_syms > 0) begin
      env.sink.stall_min = period / 4;
      env.sink.stall_max = stall_syms * period;
      env.sink.stall_rate = 1.0 / (8 * period);
      // whole frames may be dropped, so the symbol index alone cannot name the frame
      env.sb.match_by_content = 1;
      env.sb.max_lag_extra = 2 * env.sink.stall_max / 7 + 1;
    end else env.sb.max_lag_extra = 1500 / 7 + 1;
    env.allow_drops = (c.backpressure == 2);
    env.mer_margin = 1.5;
    // The scoreboard compares every cell and its CSI, so the reference receiver takes the core's own noisy
    // input with the channel's offsets removed; with a noise draw of its own, weak carriers near a notch
    // differ by the noise alone.
    env.ref_from_input = 1;
    env.tx.add_idle(env.rng.range(300, 1500));
    // the warm frames come on top of the frames that are output
    if (b != null) begin
      // TRACK comes in the fourth to sixth frame, and the first output frame may be compared without failing,
      // so the change leaves one to three output frames that count
      change_frame = 8 + env.fw.warm_frames(c) + env.rng.range(0, 1);
      add_frames(c, change_frame);
      // TRACK[23:20] keeps the first format's warm frames
      add_frames(b, frames + env.fw.warm_frames(c));
      env.tx.add_frame(b, -1, 1);
      env.sb.restart_frame.push_back(change_frame);
      env.lock_lost_min = 1;
      env.lock_lost_max = 1;
      $display("random: size change to %s from frame %0d", b.describe(), change_frame);
    end else begin
      add_frames(c, frames + env.fw.warm_frames(c) + (swreset ? 8 + env.fw.warm_frames(c) : 0));
      env.tx.add_frame(c, -1, 1);
    end
    cleared.push_back(1);
    if (swreset) begin
      random_reset_after = env.rng.range(1, 3 * c.nsym);
      // whether a software reset in TRACK counts as a loss of lock is not stated
      env.lock_lost_max += 1;
      cleared.push_back(1);
    end
    run_plan();
    fork
      if (swreset || b != null) random_mark_frames(cleared);
      else mark_first_frame("random");
      if (swreset) random_soft_reset(c);
      if (b != null) begin
        while (!(env.drv.sent >= frame_end_rx(change_frame - 1) + 20)) @(negedge clk);
        $display("random: second register set at input sample %0d", env.drv.sent);
        env.fw.load_banked(b);
      end
    join_none
    env.wait_done();
    // RATE_WORD is promised only once the loops have settled in the last tracking
    env.rate_from = (env.mon.track_start_sent.size() == 0) ? 1 << 30 :
        settle_point(LOOP_SETTLE_PAIRS, env.mon.track_start_sent.size() - 1);
    if (swreset) begin
      tb_check(random_reset_done, $sformatf("no software reset: the output never reached %0d symbols",
                                            random_reset_after));
      tb_check(env.sb.cells - random_reset_cells >= env.min_cells, $sformatf("only %0d cells after the software reset",
                                                                             env.sb.cells - random_reset_cells));
    end
    if (b != null) begin
      int unsigned cause;
      env.apb.read(A_LOCK_CAUSE, cause);
      tb_check(cause == 2, $sformatf("LOCK_CAUSE %0d after the size change, expected 2", cause));
      tb_check(env.sb.sizes_seen.exists(c.n), $sformatf("no %0d-point symbol output before the size change", c.n));
      tb_check(env.sb.sizes_seen.exists(b.n), $sformatf("no %0d-point symbol output after the size change", b.n));
    end
    random_report(c);
  endtask

  function automatic real db(real signal, real error);
    return (error <= 0.0) ? 999.0 : 10.0 * $log10(signal / error);
  endfunction

  // Frame by frame MER of the P2 and data symbols, for the failure cases
  function automatic void random_report(dln_cfg c);
    real v2[int][2], e_dut[int][2], e_model[int][2];
    int count[int][2];
    $display("random: frame of %0d samples; %s", c.l_frame,
             (env.rate_from >= (1 << 30)) ? "the input ends before the loops settle" :
             $sformatf("the loops settle from input sample %0d", env.rate_from));
    foreach (env.sb.done_v2[seq]) begin
      int f = env.tx.syms[seq].frame;
      int p = env.tx.syms[seq].p2 ? 0 : 1;
      if (!count.exists(f)) begin
        for (int i = 0; i < 2; i++) begin
          v2[f][i] = 0.0;
          e_dut[f][i] = 0.0;
          e_model[f][i] = 0.0;
          count[f][i] = 0;
        end
      end
      v2[f][p] += env.sb.done_v2[seq];
      e_dut[f][p] += env.sb.done_e_dut[seq];
      e_model[f][p] += env.sb.done_e_model[seq];
      count[f][p]++;
    end
    foreach (count[f])
      $display("random: frame %0d MER against the reference receiver: %0d P2 symbols %0.2f / %0.2f dB, %0d data symbols %0.2f / %0.2f dB",
               f, count[f][0], db(v2[f][0], e_dut[f][0]), db(v2[f][0], e_model[f][0]), count[f][1],
               db(v2[f][1], e_dut[f][1]), db(v2[f][1], e_model[f][1]));
  endfunction

  // DR-7: stalls of several symbol periods drop whole symbols
  task automatic t_drop();
    dln_cfg c = flat_cfg_2k();
    dln_cfg list[$] = '{c};
    env.setup(list, 1);
    env.sink.mode = 3;
    env.sink.stall_cycles = 4 * 7 * (c.n + c.g);
    env.sink.stall_gap = 8 * 7 * (c.n + c.g);
    env.sink.stall_count = 3;
    env.sb.max_lag_extra = env.sink.stall_cycles / 7;
    env.allow_drops = 1;
    env.expect_drops = 1;
    env.tx.add_idle(700);
    add_frames(c, frames + 3);
    env.tx.add_frame(c, -1, 1);
    run_plan();
    env.wait_done();
  endtask

  // DR-3: one phase of the data symbols has one cell more (or less) than programmed
  task automatic t_mismatch(int mode);
    dln_cfg c = (mode < 0) ? flat_cfg_2k() : flat_cfg(10);
    dln_cfg list[$] = '{c};
    int count = 0;
    c.nsym = 6;
    env.setup(list, 1, mode);
    env.allow_drops = 1;
    env.tx.add_idle(700);
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    foreach (env.tx.syms[i]) if (env.tx.syms[i].expect_drop) count++;
    $display("mismatch: phases %p, programmed %0d, %0d symbols differ", c.cd_phase, c.cd_data, count);
    if (count == 0) $fatal(1, "model: mismatch plan has no mismatched symbol");
    env.mismatch_min = 1;
    env.mismatch_max = count;
    run_plan();
    env.wait_done();
    env.mismatch_min = 0;
    foreach (env.tx.syms[i])
      if (env.tx.syms[i].expect_drop && env.tx.syms[i].seq > env.sb.first_seq && env.sb.first_seq >= 0 &&
          env.tx.syms[i].seq < env.sb.last_seq)
        env.mismatch_min++;
    if (env.mismatch_min == 0) tb_error("no mismatched symbol fell inside the output range");
  endtask

  // DR-1: banked registers change at a frame boundary with the last symbol in flight
  task automatic t_regchange();
    dln_cfg a = flat_cfg(10);
    dln_cfg b = flat_cfg(10);
    dln_cfg list[$];
    int change_frame = frames - 3;
    b.dx = 6;
    b.dy = 2;
    b.dp2 = 6;
    b.qam16 = 0;
    b.independent = 1;
    list = '{a, b};
    env.setup(list, 0);
    env.tx.add_idle(700);
    add_frames(a, change_frame);
    add_frames(b, 5);
    env.tx.add_frame(b, -1, 1);
    run_plan();
    fork
      begin
        while (!(env.drv.sent >= frame_end_rx(change_frame - 1) + 20)) @(negedge clk);
        $display("regchange: writing the second register set at input sample %0d", env.drv.sent);
        env.fw.load_banked(b);
        $display("regchange: done at input sample %0d", env.drv.sent);
      end
    join_none
    env.wait_done();
    tb_check(env.sb.symbols > 0 && env.tx.syms[env.sb.last_seq].cfg == b, "no symbol of the second register set output");
  endtask

  // Symbols that can hold no data cell, in tracking: two frames with no carrier (CARRIERS.C = 0) and two with
  // no data cell programmed (CELLS.DATA = 0) are configuration errors, refused with CFG_ERR bit 0 and no cell;
  // two frames with two carriers, both pilots, are count mismatches of every symbol, dropped whole. The good
  // register set is written back after each pair and must be output right from the next frame on.
  task automatic t_cfg_empty();
    dln_cfg a = flat_cfg(10);
    dln_cfg list[$] = '{a};
    int first_bad = 7;
    int unsigned bad_carriers[3], bad_cells[3];
    int phase_frame[3];
    int total, mis_syms = 0, mis_cells = 0, data_refused = 0, not_out = 0;
    int unsigned cfg_err, irq_st, c_dsym, c_dcell, c_mis;
    a.nsym = 6;
    env.setup(list, 1);
    bad_carriers = '{a.reg_carriers() & 32'h7FFF, (a.reg_carriers() & 32'h7FFF) | (2 << 16), a.reg_carriers()};
    bad_cells = '{a.reg_cells(), a.reg_cells(), a.reg_cells() & 32'h7FFF0000};
    for (int i = 0; i < 3; i++) phase_frame[i] = first_bad + 4 * i;
    total = phase_frame[2] + 5;
    env.tx.add_idle(700);
    add_frames(a, total);
    env.tx.add_frame(a, -1, 1);
    foreach (env.tx.syms[i]) begin
      dln_sym s = env.tx.syms[i];
      for (int ph = 0; ph < 3; ph++) begin
        if (s.frame != phase_frame[ph] && s.frame != phase_frame[ph] + 1) continue;
        if (ph == 2 && s.p2) continue;
        s.forbid = 1;
        if (ph == 1) begin
          mis_syms++;
          mis_cells += s.cd_prog;
        end
        if (ph == 2) data_refused++;
      end
    end
    // the output starts again at the P2 symbol of the first good frame after each pair
    env.sb.restart_frame.push_back(phase_frame[0] + 2);
    env.sb.restart_frame.push_back(phase_frame[1] + 2);
    env.sb.accounting = 0;
    env.allow_drops = 1;
    env.cfg_err_allow = 32'h01;
    env.mismatch_min = mis_syms;
    env.mismatch_max = mis_syms;
    $display("cfg_empty: bad register sets from frames %0d, %0d and %0d, two frames each; %0d mismatched symbols of %0d cells",
             phase_frame[0], phase_frame[1], phase_frame[2], mis_syms, mis_cells);
    run_plan();
    fork
      for (int ph = 0; ph < 3; ph++) begin
        while (!(env.drv.sent >= frame_end_rx(phase_frame[ph] - 1) + 20)) @(negedge clk);
        env.fw.wr(A_CARRIERS, bad_carriers[ph]);
        env.fw.wr(A_CELLS, bad_cells[ph]);
        $display("cfg_empty: CARRIERS 0x%08x CELLS 0x%08x written at input sample %0d", bad_carriers[ph], bad_cells[ph],
                 env.drv.sent);
        while (!(env.drv.sent >= frame_end_rx(phase_frame[ph] + 1) + 20)) @(negedge clk);
        env.fw.load_banked(a);
        $display("cfg_empty: good register set written at input sample %0d", env.drv.sent);
      end
    join_none
    env.wait_done();

    env.apb.read(A_CFG_ERR, cfg_err);
    env.apb.read(A_IRQ_STATUS, irq_st);
    env.apb.read(A_CNT_DROP_SYM, c_dsym);
    env.apb.read(A_CNT_DROP_CELL, c_dcell);
    env.apb.read(A_CNT_MISMATCH, c_mis);
    $display("cfg_empty: CFG_ERR 0x%02x IRQ_STATUS 0x%03x CNT_MISMATCH %0d CNT_DROP_SYM %0d CNT_DROP_CELL %0d",
             cfg_err, irq_st, c_mis, c_dsym, c_dcell);
    tb_check(cfg_err == 32'h01 && irq_st[IRQ_CFG_ERR], $sformatf(
             "cfg_empty: CFG_ERR 0x%02x, IRQ_STATUS 0x%03x, expected CFG_ERR bit 0 (cells) with its interrupt", cfg_err,
             irq_st));
    tb_check(irq_st[IRQ_OUT_DROP] && c_dsym == mis_syms && c_dcell == mis_cells, $sformatf(
             "cfg_empty: CNT_DROP_SYM %0d CNT_DROP_CELL %0d, expected the %0d mismatched symbols of %0d cells", c_dsym,
             c_dcell, mis_syms, mis_cells));
    // every symbol of the good frames from the frame before the first bad pair is output whole
    foreach (env.tx.syms[i]) begin
      dln_sym s = env.tx.syms[i];
      if (s.frame < phase_frame[0] - 1 || s.frame >= total || s.forbid) continue;
      if (!env.sb.done_sent.exists(i)) begin
        not_out++;
        if (not_out <= 5) $display("cfg_empty: symbol frame %0d l %0d not output", s.frame, s.l);
      end
    end
    tb_check(not_out == 0, $sformatf("cfg_empty: %0d symbols of good frames not output", not_out));
  endtask

  // a preamble changes the FFT size from 1K to 2K in tracking
  task automatic t_sizechange();
    dln_cfg a = flat_cfg(10);
    dln_cfg b = flat_cfg(11);
    dln_cfg list[$];
    int change_frame = 8;
    b.gi_frac = 256;
    list = '{a, b};
    env.setup(list, 1);
    env.lock_lost_min = 1;
    env.lock_lost_max = 1;
    env.sb.restart_frame.push_back(change_frame);
    env.tx.add_idle(700);
    add_frames(a, change_frame);
    add_frames(b, frames - 2);
    env.tx.add_frame(b, -1, 1);
    run_plan();
    fork
      begin
        while (!(env.drv.sent >= frame_end_rx(change_frame - 1) + 20)) @(negedge clk);
        env.fw.load_banked(b);
      end
    join_none
    env.wait_done();
    tb_check(env.sb.sizes_seen.exists(1024), "no 1K symbol output");
    tb_check(env.sb.sizes_seen.exists(2048), "no 2K symbol output after the size change");
  endtask

  // DR-2: in tracking a strong decode of an unmapped signature at the same frame length
  task automatic t_dr2();
    dln_cfg c = flat_cfg_2k();
    dln_cfg list[$] = '{c};
    int change_frame = frames - 3;
    int s2 = -1;
    env.setup(list, 1);
    s2 = env.tab.s2_unmapped();
    env.tx.add_idle(700);
    add_frames(c, change_frame);
    add_frames(c, 3, s2);
    foreach (env.tx.syms[i]) if (env.tx.syms[i].frame >= change_frame) env.tx.syms[i].forbid = 1;
    env.lock_lost_min = 1;
    env.lock_lost_max = 1;
    env.decode_err_min = 1;
    env.decode_err_max = 3;
    env.check_words = 0;
    run_plan();
    env.wait_done();
  endtask

  // inside an output symbol, or at 40 % of the input if the output never starts, so that the reset is still tested
  task automatic wait_mid_traffic();
    while (!(env.sb.symbols >= 4 && env.sb.in_sym) && env.drv.sent < env.drv.si.size() * 2 / 5) @(negedge clk);
    if (!(env.sb.symbols >= 4 && env.sb.in_sym))
      tb_error($sformatf("no output before the reset, reset at input sample %0d instead", env.drv.sent));
  endtask

  // hardware reset alone in mid-traffic, tables kept, registers reloaded
  task automatic t_hwreset();
    dln_cfg c = flat_cfg_2k();
    dln_cfg list[$] = '{c};
    longint cells_before;
    int unsigned v;
    bit err;
    env.setup(list, 1);
    env.tx.add_idle(700);
    add_frames(c, frames + 7);
    env.tx.add_frame(c, -1, 1);
    run_plan();
    wait_mid_traffic();
    $display("hwreset: asserting rst_n at cycle %0d, input sample %0d", tif.cycle, env.drv.sent);
    env.sink.suspend = 1;
    env.mon.paused = 1;
    env.hw_reset(6, 1);
    env.sb.restart(1);
    // first access and an input sample in the cycle after the deassertion
    env.apb.acquire();
    env.apb.transfer(0, A_ID, 0, 0, v, err);
    env.apb.busy = 0;
    tb_check(!err && v == (32'h444C4E00 | BUILD_LOG2), $sformatf("first access after reset: ID 0x%08x pslverr %0d", v, err));
    env.sink.suspend = 0;
    env.apb.check(A_CTRL, 0, 32'hFFFF_FFFF, "after reset");
    // the controller's initial values from INIT's reset, 4,095 symbols, IDLE
    env.apb.check(A_STATE, 32'hFFF0_0B00, 32'hFFFF_FFFF, "after reset");
    env.apb.check(A_IRQ_STATUS, 0, 32'hFFFF_FFFF, "after reset");
    env.apb.check(A_CNT_LOCK_LOST, 0, 32'hFFFF_FFFF, "after reset");
    env.apb.check(A_PILOT, 0, 32'hFFFF_FFFF, "after reset");
    // the sample in the first cycle after rst_n rose found the core disabled, so nothing counts it
    env.apb.check(A_CNT_IN_OVF, 0, 32'hFFFF_FFFF, "after reset");
    env.mon.prev_state = 0;
    env.mon.prev_known = 0;
    env.mon.paused = 0;
    cells_before = env.sb.cells;
    // tables are kept across rst_n, registers are not; PRE_INDEX counts from the sample in the
    // first cycle after ENABLE is set
    env.load_registers(c, 1);
    env.wait_done();
    tb_check(env.sb.cells - cells_before >= env.min_cells, $sformatf("only %0d cells after the reset",
                                                                      env.sb.cells - cells_before));
  endtask

  // software reset (or clearing ENABLE for a while) alone in mid-traffic; registers, counters and status kept
  task automatic t_swreset(bit disable_core);
    dln_cfg c = disable_core ? flat_cfg_2k() : flat_cfg(10);
    dln_cfg list[$] = '{c};
    longint cells_before;
    int unsigned v, status_before;
    int first;
    env.setup(list, 1);
    env.lock_lost_max = 1;
    env.tx.add_idle(700);
    add_frames(c, frames + 7);
    env.tx.add_frame(c, -1, 1);
    run_plan();
    wait_mid_traffic();
    env.apb.read(A_IRQ_STATUS, status_before);
    $display("%s: at cycle %0d, input sample %0d", disable_core ? "disable" : "swreset", tif.cycle, env.drv.sent);
    // an input sample and a STATE read in the first cycle after the write
    env.write_first(A_CTRL, disable_core ? 32'h0 : 32'h3, v, first);
    env.sb.restart(0, 0);
    env.mon.track_break(first);
    env.sym_out_slack += ((BUILD_LOG2 > 13) ? 1024 : 512) / c.cd_p2 + 1;
    tb_check(v[2:0] == (disable_core ? ST_IDLE : ST_SEARCH) && v[4] == 0 && v[17:15] == 0, $sformatf(
             "first access after %s: STATE 0x%08x", disable_core ? "clearing ENABLE" : "software reset", v));
    env.mon.prev_state = disable_core ? ST_IDLE : ST_SEARCH;
    env.mon.prev_known = 0;
    if (disable_core) begin
      env.mon.index_valid = 0;
      repeat (3000) @(negedge clk);
      env.apb.check(A_STATE, 32'hFFF0_0B00 | ST_IDLE, 32'hFFFF_FFFF, "while disabled");
      env.write_first(A_CTRL, 32'h1, v, first);
      tb_check(v[2:0] == ST_SEARCH, $sformatf("STATE 0x%08x in the first cycle after ENABLE was set", v));
      env.mon.track_break(first);
    end
    // PRE_INDEX counts from the sample in the first cycle after the reset, or after ENABLE is set
    env.mon.acq_word = 0;
    env.mon.index_base = first;
    env.mon.fe_restart();
    env.mon.index_valid = 1;
    env.apb.check(A_CTRL, 1, 32'hFFFF_FFFF, "after the reset");
    env.apb.check(A_PILOT, c.reg_pilot(), 32'hFFFF_FFFF, "after the reset");
    env.apb.check(A_INIT, 11 | (gi_count << 8), 32'hFFFF_FFFF, "after the reset");
    env.apb.read(A_IRQ_STATUS, v);
    tb_check((v & status_before) == status_before, $sformatf("IRQ_STATUS 0x%03x lost bits of 0x%03x", v, status_before));
    cells_before = env.sb.cells;
    env.wait_done();
    tb_check(env.sb.cells - cells_before >= env.min_cells, $sformatf("only %0d cells after the reset",
                                                                      env.sb.cells - cells_before));
  endtask

  // SIZE RUNS FROM 4K
  // A PRBS period shorter than the carrier count makes the P2 pilots add up to
  // peaks that clip the 12-bit input from 4K on, while the reference receiver
  // sees the signal unclipped, so these runs take a maximal 16-bit PRBS.
  function automatic void long_prbs();
    env.tab.prbs_len = 16;
    env.tab.prbs_taps = maximal_taps(env.rng, 16);
    env.tab.prbs_init = (env.rng.bits32() & 32'hFFFF) | 32'h8000;
    env.tab.compute_w(env.tab.w.size());
  endfunction

  // extended carriers: 2 x extra carriers more, the scattered pilots kept on the normal grid
  function automatic void extend_carriers(dln_cfg c, int extra);
    int nr = c.nr;
    c.c += 2 * extra;
    c.derive(env.rng);
    if (c.nr != nr) $fatal(1, "model: the extended carriers change the interleaver length");
    foreach (c.cd_phase[r])
      if (c.cd_phase[r] != c.cd_data) $fatal(1, "model: extended data-symbol phases differ in cell count");
  endfunction

  // window end to fdi taking the symbol's last carrier, per symbol, once cells flow
  longint window_end[$];
  logic [15:0] window_desc[$];
  longint window_worst = 0;
  int window_symbols = 0;
  bit window_armed = 0;

  // A netlist keeps no inner nets, so gate-level runs leave the window unmeasured.
`ifndef DLN_GATE_LEVEL
  always @(posedge clk) begin
    if (dut.ch_valid && dut.ch_ready && dut.ch_last) window_armed <= 1;
    if (dut.sync_fill_done && window_armed) begin
      window_end.push_back(tif.cycle);
      window_desc.push_back(dut.sync_fill_desc[15:0]);
    end
    if (dut.ch_valid && dut.ch_ready && dut.ch_last) begin
      while (window_desc.size() > 0 && window_desc[0] != dut.ch_desc[15:0]) begin
        void'(window_end.pop_front());
        void'(window_desc.pop_front());
      end
      if (window_desc.size() > 0) begin
        if (tif.cycle - window_end[0] > window_worst) window_worst = tif.cycle - window_end[0];
        window_symbols++;
        void'(window_end.pop_front());
        void'(window_desc.pop_front());
      end
    end
  end
`endif

  // flat channel at 4K to 32K, optionally extended and at an integer offset near the preamble search's edge
  task automatic t_e2e_size(int lg, int extra = 0, int offset = 0);
    dln_cfg c = flat_cfg(lg);
    dln_cfg list[$] = '{c};
    int period;
    // the Dx grid holds 4,864 carriers
    if (lg == 15) begin
      c.dx = 6;
      c.dy = 2;
    end
    // the scattered pilots stay where the normal carrier numbering puts them
    if (extra > 0) c.ksp = (c.dx * c.dy - extra % (c.dx * c.dy)) % (c.dx * c.dy);
    c.cfo_int = offset;
    c.cfo_frac_milli = (offset > 0) ? 300 : (offset < 0) ? -300 : 0;
    // An integer offset moves the input noise into other bins than the reference's own noise draw, so the
    // reference receiver takes the core's 12-bit input with the offset removed, as the CSI bound assumes.
    if (offset != 0) env.ref_from_input = 1;
    env.setup(list, 1);
    long_prbs();
    if (extra > 0) extend_carriers(c, extra);
    env.mer_margin = 0.5;
    env.tx.add_idle(env.rng.range(300, 1500));
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    run_plan();
    env.wait_done();
    period = 7 * (c.n + c.g);
    $display("window end to the last carrier at fdi: worst %0d cycles over %0d symbols, symbol period %0d",
             window_worst, window_symbols, period);
    tb_check(window_symbols > 0 && window_worst <= period, "a symbol took longer than its period to reach fdi");
  endtask
`include "tests_full.svh"

`include "tests_acq.svh"

`include "tests_intoff.svh"

`include "tests_cases.svh"

`include "tests_backoff.svh"

`include "tests_turn.svh"

`include "tests_reset.svh"
`include "tests_release.svh"

`include "tests_faults_in.svh"
`include "tests_split.svh"
`include "tests_faults_out.svh"
`include "tests_bank.svh"
`include "tests_silence.svh"
`include "tests_prelen_miss.svh"
`include "tests_arrival.svh"
`include "tests_jitter.svh"
`include "tests_guard_reject.svh"
`include "tests_guard_power.svh"

  // MAIN
  bit test_known;

  function automatic bit chosen(string name);
    if (name == test) test_known = 1;
    return name == test;
  endfunction

  // Each test runs in a process of its own. In a case statement every test's inlined tasks end up in one
  // function of the C++ model, which then compiles on one core for half an hour in the coverage build.
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "e2e_1k";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 10;
    if (!$value$plusargs("EXPORT_DIR=%s", export_dir)) export_dir = "";
    void'($value$plusargs("GI_COUNT=%d", gi_count));
    $display("test %s seed %0d build 2^%0d", test, seed, BUILD_LOG2);
    env = new(tif, seed, BUILD_LOG2);
    fork
      begin
        fork
          if (chosen("e2e_1k")) t_e2e(10);
          if (chosen("e2e_2k")) t_e2e(11);
          if (chosen("e2e_4k")) t_e2e_size(12);
          if (chosen("e2e_8k")) t_e2e_size(13);
          if (chosen("e2e_16k")) t_e2e_size(14);
          if (chosen("e2e_32k")) t_e2e_size(15);
          if (chosen("e2e_8k_ext")) t_e2e_size(13, 54, 255);
          if (chosen("e2e_16k_ext")) t_e2e_size(14, 150, -511);
          if (chosen("e2e_32k_ext")) t_e2e_size(15, 294, 1023);
          if (chosen("random")) t_random();
          if (chosen("loop_ppm_p50")) t_loop_ppm(500);
          if (chosen("loop_ppm_m50")) t_loop_ppm(-500);
          if (chosen("loop_ramp")) t_loop_ramp();
          if (chosen("loop_dr9")) t_loop_dr9();
          if (chosen("loop_dr13")) t_loop_dr13();
          if (chosen("loop_dr6")) t_loop_dr6();
          if (chosen("warm_frames")) t_warm_frames();
          if (chosen("warm_frames_1k")) t_warm_frames_1k();
          if (chosen("chest")) t_chest();
          if (chosen("turn")) t_turn();
          if (chosen("stall_dr14")) t_stall_dr14();
          if (chosen("overflow_inplace")) t_overflow(0);
          if (chosen("overflow_indep")) t_overflow(1);
          if (chosen("plateau")) t_plateau(10);
          if (chosen("plateau_8k")) t_plateau(13);
          if (chosen("plateau_32k")) t_plateau(15);
          if (chosen("drop")) t_drop();
          if (chosen("mismatch_extra")) t_mismatch(1);
          if (chosen("mismatch_short")) t_mismatch(-1);
          if (chosen("regchange")) t_regchange();
          if (chosen("cfg_empty")) t_cfg_empty();
          if (chosen("sizechange")) t_sizechange();
          if (chosen("dr2")) t_dr2();
          if (chosen("hwreset")) t_hwreset();
          if (chosen("swreset")) t_swreset(0);
          if (chosen("disable")) t_swreset(1);
          if (chosen("mer_8k_flat")) t_full_mer(13, CH_FLAT);
          if (chosen("mer_8k_long")) t_full_mer(13, CH_LONG_ECHO);
          if (chosen("mer_8k_twelve")) t_full_mer(13, CH_TWELVE);
          if (chosen("mer_32k_flat")) t_full_mer(15, CH_FLAT);
          if (chosen("mer_loops_8k_flat")) t_full_mer_loops(13, CH_FLAT);
          if (chosen("mer_loops_8k_long")) t_full_mer_loops(13, CH_LONG_ECHO);
          if (chosen("mer_loops_8k_twelve")) t_full_mer_loops(13, CH_TWELVE);
          if (chosen("mer_loops_32k_flat")) t_full_mer_loops(15, CH_FLAT);
          if (chosen("mer_loops_32k_long")) t_full_mer_loops(15, CH_LONG_ECHO);
          if (chosen("mer_loops_32k_twelve")) t_full_mer_loops(15, CH_TWELVE);
          if (chosen("round_loops_32k")) t_full_mer_loops(15, CH_LONG_ECHO, 200);
          if (chosen("mer_32k_long")) t_full_mer(15, CH_LONG_ECHO);
          if (chosen("mer_32k_twelve")) t_full_mer(15, CH_TWELVE);
          if (chosen("guard_8k_twelve")) t_full_guard(13, CH_TWELVE, FULL_GI_1_128);
          if (chosen("guard_8k_long")) t_full_guard(13, CH_LONG_ECHO, FULL_GI_19_256);
          if (chosen("guard_32k_twelve")) t_full_guard(15, CH_TWELVE, FULL_GI_1_32);
          if (chosen("guard_32k_long")) t_full_guard(15, CH_LONG_ECHO, FULL_GI_19_256);
          if (chosen("rate_32k_inplace")) t_full_rate(0);
          if (chosen("rate_32k_drained")) t_full_rate(1);
          if (chosen("ext_8k")) t_full_extended(13, 1);
          if (chosen("ext_16k")) t_full_extended(14, -1);
          if (chosen("ext_32k")) t_full_extended(15, 1);
          if (chosen("ext_32k_low")) t_full_extended(15, -1);
          if (chosen("dr2_small_16k")) t_full_dr2_small(14);
          if (chosen("dr2_small_32k")) t_full_dr2_small(15);
          if (chosen("round_32k")) t_full_round();
          if (chosen("round_mer_32k")) t_round_mer();
          if (chosen("reset_mode_p40")) t_reset_mode(13, 400);
          if (chosen("acq")) t_acq(CH_FLAT, 0, 1);
          if (chosen("acq_twelve")) t_acq(CH_TWELVE, 1, 0);
          if (chosen("tables")) t_tables();
          if (chosen("hold_size_8k_32k")) t_hold_size(13, 15);
          if (chosen("hold_size_32k_8k")) t_hold_size(15, 13);
          if (chosen("hold_bank_32k")) t_hold_bank(15);
          if (chosen("hold_miss")) t_hold_miss();
          if (chosen("hold_weak")) t_hold_weak();
          if (chosen("hold_stall")) t_hold_stall();
          if (chosen("intoff_1k")) t_intoff(10);
          if (chosen("intoff_8k")) t_intoff(13);
          if (chosen("intoff_32k")) t_intoff(15);
          if (chosen("hold_overlap")) t_hold_overlap();
          if (chosen("case_dr22_tolerance")) t_case_dr22_tolerance();
          if (chosen("case_dr22_warm")) t_case_dr22_warm();
          if (chosen("case_dr23")) t_case_dr23();
          if (chosen("case_cr4_1k")) t_case_cr4(10);
          if (chosen("case_cr4_8k")) t_case_cr4(13);
          if (chosen("case_cr4_stall_1k")) t_case_cr4(10, 1);
          if (chosen("case_dr24_32k_p45")) t_case_dr24(15, 450);
          if (chosen("case_dr24_32k_m50")) t_case_dr24(15, -500);
          if (chosen("case_dr24_16k_p45")) t_case_dr24(14, 450);
          if (chosen("case_dr24_16k_m50")) t_case_dr24(14, -500);
          if (chosen("case_dr13_32k")) t_case_dr13_32k();
          if (chosen("case_dr26")) t_case_dr26();
          if (chosen("case_guard_frac_p50")) t_case_guard_frac(500);
          if (chosen("case_guard_frac_m50")) t_case_guard_frac(-500);
          if (chosen("case_dr17_busy")) t_case_dr17_busy();
          if (chosen("backoff_write_8k")) t_backoff_write(13);
          if (chosen("backoff_write_2k")) t_backoff_write(11);
          if (chosen("release_rr1_1k")) t_release_rr1();
          if (chosen("release_rr2")) t_release_rr2();
          if (chosen("release_rr3_8k")) t_release_rr3(13);
          if (chosen("release_rr3_2k")) t_release_rr3(11);
          if (chosen("release_loops_1k_g8")) t_release_loops(10, 8);
          if (chosen("release_loops_1k_g16")) t_release_loops(10, 16);
          if (chosen("release_loops_2k_g16")) t_release_loops(11, 16);
          if (chosen("burst_pairs")) t_burst_pairs();
          if (chosen("burst_random")) t_burst_random();
          if (chosen("prelen_1k")) t_prelen(10);
          if (chosen("prelen_2k")) t_prelen(11);
          if (chosen("split_1k")) t_split(10);
          if (chosen("split_2k")) t_split(11);
          if (chosen("frame_count")) t_frame_count();
          if (chosen("state_loss")) t_state_loss();
          if (chosen("held_swreset")) t_held_reset(0);
          if (chosen("held_disable")) t_held_reset(1);
          if (chosen("carrier_cut")) t_carrier_cut();
          if (chosen("carrier_none")) t_carrier_none();
          if (chosen("bank_extra")) t_bank_count(1);
          if (chosen("bank_short")) t_bank_count(-1);
          if (chosen("bank_abort")) t_bank_abort();
          if (chosen("bank_swreset")) t_bank_reset(0);
          if (chosen("bank_enable")) t_bank_reset(1);
          if (chosen("bank_miss")) t_bank_miss();
          if (chosen("bank_cut")) t_bank_cut();
          if (chosen("silence_pre")) t_silence_pre();
          if (chosen("prelen_miss_1k")) t_prelen_miss(10);
          if (chosen("prelen_miss_2k")) t_prelen_miss(11);
          // seed 1: TRACK begins about 210 input samples after frame 4's preamble
          if (chosen("arrival_1k")) t_arrival(10, 4500, 0, 2);
          // seed 1: TRACK begins about 250 input samples after frame 5's preamble
          if (chosen("arrival_1k_late")) t_arrival(10, 4500, 24, 6);
          // The lock count and search range at their usual values. Seed 49: every preamble is detected 1 sample
          // late, the symbol timing at lock is 3 samples early against them, and TRACK begins about 4,530 input
          // samples after frame 4's preamble.
          if (chosen("arrival_1k_mid")) t_arrival(10, 4500, 8, 4, -1);
          if (chosen("pre_jitter")) t_pre_jitter();
          if (chosen("reject_noise_low_1k")) t_reject_gap(10, 32, 11.0);
          if (chosen("reject_noise_high_1k")) t_reject_gap(10, 32, 350.0);
          if (chosen("reject_noise_high_2k")) t_reject_gap(11, 128, 700.0);
          if (chosen("reject_zeros_1k")) t_reject_gap(10, 32, 0.0);
          if (chosen("reject_quiet_1k")) t_reject_gap(10, 32, 1.5);
          if (chosen("reject_quiet_2k")) t_reject_gap(11, 32, 1.5);
          if (chosen("reject_step_up_1k")) t_reject_step(10, 32, 70, 700, 0);
          if (chosen("reject_step_down_1k")) t_reject_step(10, 32, 2500, 250, 0);
          if (chosen("reject_step_down_2k")) t_reject_step(11, 128, 1400, 250, 0);
          if (chosen("reject_step_up_2k")) t_reject_step(11, 32, 110, 350, 0);
          if (chosen("reject_step_down_late_2k")) t_reject_step(11, 128, 1400, 250, 2);
          if (chosen("reject_boost_1k_g128")) t_reject_boost(10, 32, 1, 3.0);
          if (chosen("reject_boost_1k_g32")) t_reject_boost(10, 128, 2, 3.0);
          if (chosen("reject_boost_2k_g128")) t_reject_boost(11, 32, 3, 3.0);
          if (chosen("reject_boost_2k_g32")) t_reject_boost(11, 128, 1, 3.0);
          if (chosen("reject_boost_8k_g128")) t_reject_boost(13, 32, 2, 3.0);
          if (chosen("reject_boost_8k_g32")) t_reject_boost(13, 128, 3, 3.0);
          if (chosen("reject_long_8k")) t_reject_boost(13, 1024, 2, 3.0);
          if (chosen("guard_power")) t_guard_power();
          if (chosen("fdi_nr11_inplace_g8")) t_fdi_long(11, 0, 32);
          if (chosen("fdi_nr11_indep_g32")) t_fdi_long(11, 1, 128);
          if (chosen("fdi_nr12_inplace_g8")) t_fdi_long(12, 0, 32);
          if (chosen("fdi_nr12_inplace_g32")) t_fdi_long(12, 0, 128);
          if (chosen("fdi_nr12_indep_g8")) t_fdi_long(12, 1, 32);
          if (chosen("fdi_nr12_indep_g32")) t_fdi_long(12, 1, 128);
          if (chosen("fdi_nr13_inplace_g8")) t_fdi_long(13, 0, 32);
          if (chosen("fdi_nr13_inplace_g32")) t_fdi_long(13, 0, 128);
          if (chosen("fdi_nr13_indep_g8")) t_fdi_long(13, 1, 32);
          if (chosen("fdi_nr13_indep_g32")) t_fdi_long(13, 1, 128);
          if (chosen("fdi_nr14_inplace_g8")) t_fdi_long(14, 0, 32);
          if (chosen("fdi_nr14_inplace_g32")) t_fdi_long(14, 0, 128);
          if (chosen("fdi_nr14_indep_g8")) t_fdi_long(14, 1, 32);
          if (chosen("fdi_nr14_indep_g32")) t_fdi_long(14, 1, 128);
          if (chosen("fdi_nr15_inplace_g8")) t_fdi_long(15, 0, 32);
          if (chosen("fdi_nr15_inplace_g32")) t_fdi_long(15, 0, 128);
          if (chosen("fdi_nr15_indep_g8")) t_fdi_long(15, 1, 32);
          if (chosen("fdi_nr15_indep_g32")) t_fdi_long(15, 1, 128);
          begin
            @(negedge clk);
            if (!test_known) $fatal(1, "unknown test %s", test);
          end
        join
      end
      // from the test's first wait on, as the test sets the cycle limit
      begin
        wait (test_known);
        env.watchdog();
      end
    join_any
    env.done = 1;
    // An APB transfer in flight completes first: a master that withdraws psel after the setup phase leaves
    // pready to a cycle with no access phase.
    env.apb.in_reset = 1;
    for (int wait_cycles = 0; env.apb.busy && wait_cycles < 200; wait_cycles++) @(negedge clk);
    disable fork;
    plan_cov.sample(env.base.fft_log2, env.base.gi_entry(), env.base.dx, env.base.dy, env.base.channel,
                    env.sink.mode, env.sb.missing_syms > 0, env.base.independent);
    env.apb.busy = 0;
    env.apb.in_reset = 0;
    env.apb.idle_bus();
    env.final_checks();
    env.report(test);
    if (n_errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end
endmodule
