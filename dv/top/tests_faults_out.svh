// Directed tests of symbols lost while the output runs

// COMMON FORMAT
// 1K, GI 1/32, six symbols a frame, NP2 1, flat, no warm frame, tready high
function automatic dln_cfg out_cfg();
  dln_cfg c = flat_cfg(10);
  c.gi_frac = 128;
  c.nsym = 6;
  c.np2 = 1;
  return c;
endfunction

function automatic dln_sym out_symbol(int frame, int l);
  foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == frame && env.tx.syms[i].l == l) return env.tx.syms[i];
  return null;
endfunction

// Every symbol of frames first to last, all received, must have been output whole. Returns the misses.
function automatic int out_frames_whole(string what, int first, int last);
  int missed = 0;
  foreach (env.tx.syms[i]) begin
    dln_sym s = env.tx.syms[i];
    if (s.frame < first || s.frame > last || s.tail || s.end_rx > env.drv.sent) continue;
    n_checks++;
    if (env.sb.done_sent.exists(i)) continue;
    missed++;
    if (missed <= 6) tb_error($sformatf("%s: symbol frame %0d l %0d (%0d cells) not output", what, s.frame, s.l, s.cd));
  end
  return missed;
endfunction

task automatic out_counters(output int unsigned status, output int unsigned drop_sym, output int unsigned drop_cell,
                            output int unsigned mismatch);
  env.apb.read(A_IRQ_STATUS, status);
  env.apb.read(A_CNT_DROP_SYM, drop_sym);
  env.apb.read(A_CNT_DROP_CELL, drop_cell);
  env.apb.read(A_CNT_MISMATCH, mismatch);
endtask

// WINDOW FILLS
// input sample count at each completed fill, as the bench sees it
int out_fill_sent[$];
`ifndef DLN_GATE_LEVEL
always @(posedge clk) if (env != null && dut.sync_fill_done === 1'b1) out_fill_sent.push_back(env.drv.sent);
`endif

// Input sample count at which the P2 window of a frame completes its fill. The window's last sample is
// W samples before the end of the useful part, and the front end needs 8 samples more.
task automatic out_p2_fill(int frame, output int at);
  dln_sym p2 = out_symbol(frame, 0);
  int expected = p2.start_tx + p2.cfg.n - p2.cfg.window_offset() + 8;
  int seen;
  while (env.drv.sent < expected - 64) @(negedge clk);
  at = expected;
`ifndef DLN_GATE_LEVEL
  seen = out_fill_sent.size();
  while (out_fill_sent.size() == seen && env.drv.sent < expected + 64) @(negedge clk);
  if (out_fill_sent.size() > seen) at = out_fill_sent[seen];
  else tb_error($sformatf("no window fill seen near input sample %0d, the P2 window of frame %0d", expected, frame));
`endif
endtask

// RESET OVER A HELD SYMBOL
// A software reset, or ENABLE cleared for 200 cycles, a few samples after the P2 window of a frame in
// tracking is filled, while that symbol waits for its frame's verdict. Each later tracking must output every
// frame whole. One reset per offset, each once the previous tracking has output five frames.
task automatic t_held_reset(bit disable_core);
  string what = disable_core ? "held_disable" : "held_swreset";
  dln_cfg c = out_cfg();
  dln_cfg list[$] = '{c};
  int offsets[$] = '{5, 100, 330};
  int reset_frame[$], out_from[$];
  int unsigned status_before, drop_sym_before, drop_cell_before, mismatch_before;
  int unsigned status, drop_sym, drop_cell, mismatch;
  int frame, fill, first, symbols, last_frame, missed = 0;
  int unsigned v;
  env.setup(list, 1);
  // a software reset or ENABLE cleared in TRACK is not a loss of lock
  env.lock_lost_max = 0;
  // whole frames are dropped, so the symbol index alone cannot name the frame
  env.sb.match_by_content = 1;
  env.tx.add_idle(700);
  add_frames(c, 8 + 3 * 12 + 2);
  env.tx.add_frame(c, -1, 1);
  run_plan();

  while (env.sb.symbols < c.nsym && env.drv.sent < env.drv.si.size()) @(negedge clk);
  tb_check(env.sb.symbols >= c.nsym, $sformatf("%s: no frame output before the first reset", what));
  frame = env.tx.syms[env.sb.last_seq].frame + 2;
  out_counters(status_before, drop_sym_before, drop_cell_before, mismatch_before);

  foreach (offsets[k]) begin
    if (out_symbol(frame, 0) == null || out_symbol(frame + 6, 0) == null) begin
      tb_error($sformatf("%s: the input ends before the reset at frame %0d", what, frame));
      break;
    end
    out_p2_fill(frame, fill);
    while (env.drv.sent < fill + offsets[k]) @(negedge clk);
    $display("%s: reset at input sample %0d, %0d after the P2 window of frame %0d was filled (cycle %0d)", what,
             env.drv.sent, env.drv.sent - fill, frame, tif.cycle);
    reset_frame.push_back(frame);

    // reset and restart of the monitor
    env.write_first(A_CTRL, disable_core ? 32'h0 : 32'h3, v, first);
    env.sb.restart(0, 0);
    env.mon.track_break(first);
    env.sym_out_slack += ((BUILD_LOG2 > 13) ? 1024 : 512) / c.cd_p2 + 1;
    tb_check(v[2:0] == (disable_core ? ST_IDLE : ST_SEARCH) && v[4] == 0 && v[17:15] == 0, $sformatf(
             "%s: first access after the reset: STATE 0x%08x", what, v));
    env.mon.prev_state = disable_core ? ST_IDLE : ST_SEARCH;
    env.mon.prev_known = 0;
    if (disable_core) begin
      env.mon.index_valid = 0;
      repeat (200) @(negedge clk);
      env.write_first(A_CTRL, 32'h1, v, first);
      tb_check(v[2:0] == ST_SEARCH, $sformatf("%s: STATE 0x%08x in the first cycle after ENABLE was set", what, v));
      env.mon.track_break(first);
    end
    env.mon.acq_word = 0;
    env.mon.index_base = first;
    env.mon.fe_restart();
    env.mon.index_valid = 1;

    // the first symbol of the new tracking
    symbols = env.sb.symbols;
    while (env.sb.symbols == symbols && env.drv.sent < env.drv.si.size()) @(negedge clk);
    if (env.sb.symbols == symbols) begin
      tb_error($sformatf("%s: no output after the reset at frame %0d", what, frame));
      break;
    end
    out_from.push_back(env.tx.syms[env.sb.last_seq].frame);
    $display("%s: output again from frame %0d l %0d", what, out_from[$], env.tx.syms[env.sb.last_seq].l);
    frame = out_from[$] + 5;
  end
  env.wait_done();

  // every frame of each tracking after a reset, up to the next reset
  last_frame = env.tx.frame_cfg.size() - 2;
  foreach (out_from[k]) begin
    int upto = (k + 1 < reset_frame.size()) ? reset_frame[k+1] - 1 : last_frame;
    int m = out_frames_whole($sformatf("%s, tracking after reset %0d", what, k), out_from[k], upto);
    $display("%s: tracking after reset %0d, frames %0d to %0d, %0d symbols not output", what, k, out_from[k], upto, m);
    missed += m;
  end
  tb_check(out_from.size() == offsets.size(), $sformatf("%s: %0d of %0d resets done", what, out_from.size(),
                                                        offsets.size()));
  tb_check(missed == 0, $sformatf("%s: %0d symbols of the trackings after the resets not output", what, missed));

  out_counters(status, drop_sym, drop_cell, mismatch);
  tb_check(drop_sym == drop_sym_before && drop_cell == drop_cell_before && !status[IRQ_OUT_DROP], $sformatf(
           "%s: CNT_DROP_SYM %0d CNT_DROP_CELL %0d OUT_DROP %0d after the resets, %0d %0d %0d before", what,
           drop_sym, drop_cell, status[IRQ_OUT_DROP], drop_sym_before, drop_cell_before,
           status_before[IRQ_OUT_DROP]));
endtask

// CARRIER COUNT CUT IN TRACKING
// From frame OUT_CUT_FRAME on, every other frame has fewer carriers, by 24 to 60, with K0 moved up by half
// of that, and the frames between have the full count. CARRIERS, TABLES and CELLS are written 300 samples
// before each frame's expected start. Whether the first readout with a smaller count meets a written sample
// early enough depends on the plan, so the cut is repeated.
localparam int OUT_CUT_FRAME = 6;
localparam int OUT_CUT_TIMES = 24;

task automatic t_carrier_cut();
  dln_cfg a = out_cfg();
  dln_cfg list[$] = '{a};
  dln_cfg cut[$], plan[$];
  int amounts[$] = '{24, 36, 48, 60};
  int unsigned tables[$], plan_tables[$];
  int unsigned status, drop_sym, drop_cell, mismatch;
  int at, first;
  env.setup(list, 1);
  // a count at which the continual pilots would leave the data-symbol phases unequal is not used
  foreach (amounts[i]) begin
    dln_cfg b = out_cfg();
    bit equal = 1;
    int cp = 0, tr = 0;
    b.tab = env.tab;
    b.c = a.c - amounts[i];
    b.taps_even = a.taps_even;
    b.perm_even = a.perm_even;
    b.taps_odd = a.taps_odd;
    b.perm_odd = a.perm_odd;
    b.pn_len = a.pn_len;
    b.pn_taps = a.pn_taps;
    b.pn_init = a.pn_init;
    b.boost_val = a.boost_val;
    b.derive(env.rng);
    foreach (b.cd_phase[r]) if (b.cd_phase[r] != b.cd_data) equal = 0;
    if (!equal) continue;
    if (b.k0 != a.k0 + amounts[i] / 2 || b.nr != a.nr) $fatal(1, "model: K0 %0d and Nr %0d after the cut", b.k0, b.nr);
    foreach (env.tab.cp_k[j]) if (env.tab.cp_k[j] < b.c - 1) cp++;
    foreach (env.tab.tr_k[j]) if (env.tab.tr_k[j] < b.c - 1) tr++;
    cut.push_back(b);
    tables.push_back(cp | (tr << 16));
  end
  if (cut.size() == 0) $fatal(1, "model: no cut of 24 to 60 carriers leaves the data-symbol phases equal");
  for (int i = 0; i < OUT_CUT_TIMES; i++) begin
    plan.push_back(cut[i%cut.size()]);
    plan_tables.push_back(tables[i%cut.size()]);
    plan.push_back(a);
    plan_tables.push_back(a.reg_tables());
  end
  env.tx.add_idle(700);
  add_frames(a, OUT_CUT_FRAME);
  foreach (plan[i]) add_frames(plan[i], 1);
  add_frames(a, 2);
  env.tx.add_frame(a, -1, 1);
  run_plan();

  // CHEST keeps its CSI_SHIFT, so the CSI scale of the smaller counts is taken at it
  foreach (cut[i]) begin
    cut[i].csi_mean *= 2.0 ** (cut[i].csi_shift - a.csi_shift);
    cut[i].csi_shift = a.csi_shift;
  end

  foreach (plan[i]) begin
    at = env.mon.frame_rx_start[OUT_CUT_FRAME+i] - 300;
    while (env.drv.sent < at) @(negedge clk);
    if (i == 0) tb_check(env.sb.symbols > 0, "carrier_cut: no output before the first cut");
    env.fw.wr(A_CARRIERS, plan[i].reg_carriers());
    env.fw.wr(A_TABLES, plan_tables[i]);
    env.fw.wr(A_CELLS, plan[i].reg_cells());
    $display("carrier_cut: frame %0d C %0d K0 %0d TABLES 0x%08x CELLS %0d/%0d written at input sample %0d, frame expected from %0d",
             OUT_CUT_FRAME + i, plan[i].c, plan[i].k0, plan_tables[i], plan[i].cd_data, plan[i].cd_p2, at,
             env.mon.frame_rx_start[OUT_CUT_FRAME+i]);
  end
  env.wait_done();

  first = (env.sb.first_seq >= 0) ? env.tx.syms[env.sb.first_seq].frame : OUT_CUT_FRAME;
  tb_check(first < OUT_CUT_FRAME, $sformatf("carrier_cut: output starts at frame %0d, not before the cuts", first));
  tb_check(out_frames_whole("carrier_cut", first, env.tx.frame_cfg.size() - 2) == 0,
           "carrier_cut: symbols around the cuts not output");
  out_counters(status, drop_sym, drop_cell, mismatch);
  tb_check(drop_sym == 0 && drop_cell == 0 && !status[IRQ_OUT_DROP] && mismatch == 0, $sformatf(
           "carrier_cut: CNT_DROP_SYM %0d CNT_DROP_CELL %0d CNT_MISMATCH %0d IRQ_STATUS 0x%03x, expected no drop",
           drop_sym, drop_cell, mismatch, status));
endtask

// Two frames programmed with two carriers, both pilots, and one cell of each kind: all twelve symbols are count
// mismatches, dropped whole. The good registers come back for the frames after.
task automatic t_carrier_none();
  dln_cfg a = out_cfg();
  dln_cfg list[$] = '{a};
  int bad = OUT_CUT_FRAME + 2;
  int unsigned status, drop_sym, drop_cell, mismatch;
  int bad_syms = 0, first;
  env.setup(list, 1);
  env.tx.add_idle(700);
  add_frames(a, bad + 6);
  env.tx.add_frame(a, -1, 1);
  foreach (env.tx.syms[i])
    if (env.tx.syms[i].frame == bad || env.tx.syms[i].frame == bad + 1) begin
      env.tx.syms[i].forbid = 1;
      bad_syms++;
    end
  env.sb.restart_frame.push_back(bad + 2);
  env.sb.accounting = 0;
  env.allow_drops = 1;
  env.mismatch_min = bad_syms;
  env.mismatch_max = bad_syms;
  run_plan();

  while (env.drv.sent < frame_end_rx(bad - 1) - 2000) @(negedge clk);
  tb_check(env.sb.symbols > 0, "carrier_none: no output before the registers are written");
  env.fw.wr(A_CARRIERS, (a.reg_carriers() & 32'h7FFF) | (2 << 16));
  env.fw.wr(A_CELLS, 1 | (1 << 16));
  $display("carrier_none: two carriers and one cell written at input sample %0d, in frame %0d", env.drv.sent, bad - 1);
  while (env.drv.sent < frame_end_rx(bad + 1) - 2000) @(negedge clk);
  env.fw.wr(A_CARRIERS, a.reg_carriers());
  env.fw.wr(A_CELLS, a.reg_cells());
  $display("carrier_none: good registers written at input sample %0d, in frame %0d", env.drv.sent, bad + 1);
  env.wait_done();

  first = (env.sb.first_seq >= 0) ? env.tx.syms[env.sb.first_seq].frame : bad;
  tb_check(first < bad, $sformatf("carrier_none: output starts at frame %0d, not before the bad frames", first));
  tb_check(out_frames_whole("carrier_none", first, bad - 1) == 0, "carrier_none: symbols before the bad frames not output");
  tb_check(out_frames_whole("carrier_none", bad + 2, env.tx.frame_cfg.size() - 2) == 0,
           "carrier_none: symbols after the bad frames not output");
  out_counters(status, drop_sym, drop_cell, mismatch);
  $display("carrier_none: CNT_MISMATCH %0d CNT_DROP_SYM %0d CNT_DROP_CELL %0d IRQ_STATUS 0x%03x", mismatch, drop_sym,
           drop_cell, status);
  tb_check(mismatch == bad_syms && status[IRQ_MISMATCH], $sformatf(
           "carrier_none: CNT_MISMATCH %0d, expected the %0d symbols of the two frames", mismatch, bad_syms));
  tb_check(drop_sym == bad_syms && drop_cell == bad_syms && status[IRQ_OUT_DROP], $sformatf(
           "carrier_none: CNT_DROP_SYM %0d CNT_DROP_CELL %0d, expected %0d symbols of one programmed cell", drop_sym,
           drop_cell, bad_syms));
endtask

// LONG INTERLEAVERS
// Nr of 11 to 15 for about 700 data cells, maximal taps and random permutations in both sequences
task automatic t_fdi_long(int nr, bit independent, int gi_frac);
  dln_cfg c = out_cfg();
  dln_cfg list[$] = '{c};
  int unsigned status, drop_sym, drop_cell, mismatch;
  int first;
  string what = $sformatf("fdi Nr %0d independent GI 1/%0d", nr, 4096 / gi_frac);
  if (!independent) what = $sformatf("fdi Nr %0d in place GI 1/%0d", nr, 4096 / gi_frac);
  c.gi_frac = gi_frac;
  c.independent = independent;
  env.setup(list, 1);
  c.nr = nr;
  c.taps_even = maximal_taps(env.rng, nr - 1);
  c.perm_even = dln_cfg::random_perm(env.rng, nr - 1);
  c.taps_odd = maximal_taps(env.rng, nr - 1);
  c.perm_odd = dln_cfg::random_perm(env.rng, nr - 1);
  c.make_sequences();
  if (!is_permutation(c.h_even_data) || !is_permutation(c.h_odd_data) || !is_permutation(c.h_even_p2) ||
      !is_permutation(c.h_odd_p2))
    $fatal(1, "model: an interleaver sequence of Nr %0d is no permutation", nr);
  if (lfsr_period(c.taps_even, nr - 1, 1 << nr) != (1 << (nr - 1)) - 1 ||
      lfsr_period(c.taps_odd, nr - 1, 1 << nr) != (1 << (nr - 1)) - 1)
    $fatal(1, "model: taps 0x%04x and 0x%04x are not both of maximal length", c.taps_even, c.taps_odd);
  $display("%s: taps 0x%04x and 0x%04x", what, c.taps_even, c.taps_odd);
  env.tx.add_idle(700);
  add_frames(c, frames);
  env.tx.add_frame(c, -1, 1);
  run_plan();
  env.wait_done();

  first = (env.sb.first_seq >= 0) ? env.tx.syms[env.sb.first_seq].frame : frames;
  tb_check(first < frames - 1, $sformatf("%s: output starts at frame %0d", what, first));
  tb_check(out_frames_whole(what, first, frames - 1) == 0, $sformatf("%s: symbols not output", what));
  out_counters(status, drop_sym, drop_cell, mismatch);
  tb_check(drop_sym == 0 && drop_cell == 0 && !status[IRQ_OUT_DROP], $sformatf(
           "%s: CNT_DROP_SYM %0d CNT_DROP_CELL %0d IRQ_STATUS 0x%03x with tready high", what, drop_sym, drop_cell,
           status));
endtask
