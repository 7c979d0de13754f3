// Directed tests of shadow-bank use with the banked registers changed every frame

// REGISTER SETS
// Three sets of the common format that differ in C and K0, the pilot pattern, Dp2, PN, boosts, CSI shift and
// the interleaver taps and permutations, so that a cell read with another frame's bank is wrong at the
// scoreboard. From frame bank_from on, no two consecutive frames share a set.
localparam int BANK_FROM = 5;
localparam int BANK_FRAMES = 14;
localparam int BANK_ODD_FRAME = 8;

dln_cfg bank_sets[$];
int bank_from;
int unsigned bank_cells[int];  // written for a frame after its own set
int unsigned bank_carriers[int];
int unsigned bank_tables[int];

// the first cut of C, of those given, that keeps every data-symbol phase at one count
function automatic void bank_narrow(dln_cfg c, int amounts[$]);
  int full = c.c;
  foreach (amounts[i]) begin
    bit equal = 1;
    c.c = full - amounts[i];
    c.derive(env.rng);
    foreach (c.cd_phase[r]) if (c.cd_phase[r] != c.cd_data) equal = 0;
    if (equal) return;
  end
  $fatal(1, "model: no cut of the carriers leaves the data-symbol phases equal");
endfunction

function automatic void bank_setup(int from);
  dln_cfg a = out_cfg();
  dln_cfg b = out_cfg();
  dln_cfg c = out_cfg();
  dln_cfg list[$];
  b.dx = 6;
  b.dy = 2;
  b.dp2 = 6;
  b.qam16 = 0;
  c.dp2 = 2;
  list = '{a, b, c};
  env.setup(list, 1);
  bank_narrow(b, '{12, 24, 36, 48, 60});
  bank_narrow(c, '{24, 36, 48, 60, 72});
  bank_sets = list;
  bank_from = from;
  foreach (list[i]) $display("bank: set %0d %s PN 0x%04x FDI taps 0x%04x/0x%04x", i, list[i].describe(), list[i].pn_taps,
                             list[i].taps_even, list[i].taps_odd);
endfunction

function automatic dln_cfg bank_set_of(int f);
  return (f < bank_from) ? bank_sets[0] : bank_sets[(f - bank_from + 1) % 3];
endfunction

// frames 0 to count - 1 and a tail frame
function automatic void bank_frames(int count);
  env.tx.add_idle(700);
  for (int f = 0; f <= count; f++) env.tx.add_frame(bank_set_of(f), -1, f == count);
endfunction

// Each frame's registers are written once the previous frame's last symbol is received: after the previous
// frame's adoption and before the frame's own start is confirmed.
task automatic bank_writer();
  for (int f = (bank_from > 1) ? bank_from : 1; f < env.tx.frame_cfg.size(); f++) begin
    int at = frame_end_rx(f - 1) + 20;
    while (env.drv.sent < at) @(negedge clk);
    env.fw.load_banked(env.tx.frame_cfg[f]);
    if (bank_carriers.exists(f)) env.fw.wr(A_CARRIERS, bank_carriers[f]);
    if (bank_tables.exists(f)) env.fw.wr(A_TABLES, bank_tables[f]);
    if (bank_cells.exists(f)) env.fw.wr(A_CELLS, bank_cells[f]);
  end
endtask

function automatic int bank_first_frame();
  return (env.sb.first_seq >= 0) ? env.tx.syms[env.sb.first_seq].frame : 1 << 20;
endfunction

// COUNT MISMATCH
// Frame BANK_ODD_FRAME is programmed with one cell fewer (extra > 0) or one more (extra < 0) than its symbols
// carry, in CELLS.DATA and CELLS.P2. Each of its symbols is dropped whole, and every other frame is output.
task automatic t_bank_count(int extra);
  string what = (extra > 0) ? "bank_extra" : "bank_short";
  int odd = BANK_ODD_FRAME;
  int odd_syms = 0, odd_cells = 0, first;
  int unsigned status, drop_sym, drop_cell, mismatch;
  dln_cfg c;
  bank_setup(BANK_FROM);
  bank_frames(BANK_FRAMES);
  c = env.tx.frame_cfg[odd];
  bank_cells[odd] = ((c.cd_data - extra) & 32'h7FFF) | (((c.cd_p2 - extra) & 32'h7FFF) << 16);
  foreach (env.tx.syms[i])
    if (env.tx.syms[i].frame == odd) begin
      env.tx.syms[i].cd_prog = env.tx.syms[i].cd - extra;
      env.tx.syms[i].expect_drop = 1;
      odd_syms++;
      odd_cells += env.tx.syms[i].cd_prog;
    end
  // the output symbol after the dropped ones shares their symbol index
  env.sb.match_by_content = 1;
  env.allow_drops = 1;
  env.mismatch_min = odd_syms;
  env.mismatch_max = odd_syms;
  $display("%s: frame %0d programmed with CELLS 0x%08x, its symbols carry %0d/%0d cells", what, odd, bank_cells[odd],
           c.cd_data, c.cd_p2);
  run_plan();
  fork
    bank_writer();
  join_none
  env.wait_done();

  first = bank_first_frame();
  tb_check(first < odd, $sformatf("%s: output starts at frame %0d, not before frame %0d", what, first, odd));
  tb_check(out_frames_whole(what, first, odd - 1) == 0, $sformatf("%s: symbols before frame %0d not output", what, odd));
  tb_check(out_frames_whole(what, odd + 1, env.tx.frame_cfg.size() - 2) == 0,
           $sformatf("%s: symbols after frame %0d not output", what, odd));
  out_counters(status, drop_sym, drop_cell, mismatch);
  $display("%s: CNT_MISMATCH %0d CNT_DROP_SYM %0d CNT_DROP_CELL %0d IRQ_STATUS 0x%03x", what, mismatch, drop_sym, drop_cell,
           status);
  tb_check(mismatch == odd_syms && status[IRQ_MISMATCH], $sformatf("%s: CNT_MISMATCH %0d MISMATCH %0d, expected %0d",
                                                                   what, mismatch, status[IRQ_MISMATCH], odd_syms));
  tb_check(drop_sym == odd_syms && drop_cell == odd_cells && status[IRQ_OUT_DROP], $sformatf(
           "%s: CNT_DROP_SYM %0d CNT_DROP_CELL %0d OUT_DROP %0d, expected the %0d symbols of frame %0d with %0d programmed cells",
           what, drop_sym, drop_cell, status[IRQ_OUT_DROP], odd_syms, odd, odd_cells));
endtask

// STALL
// tready low for two frame periods from the P2 window of frame BANK_ODD_FRAME, then high again. The readouts
// that cannot finish are abandoned, and held symbols whose adoption waits are dropped at their next fill. Every
// symbol not output must be counted as a drop, and every frame that starts after the stall is output whole.
task automatic t_bank_abort();
  int stall = BANK_ODD_FRAME;
  int stall_cycles, stall_at, end_at, first, whole_to = -1, whole_from = -1;
  int unsigned status, drop_sym, drop_cell, mismatch;
  bank_setup(BANK_FROM);
  bank_frames(BANK_FRAMES + 2);
  stall_cycles = 2 * 7 * (env.tx.frame_start[1] - env.tx.frame_start[0]);
  // whole frames may be dropped, so the symbol index alone cannot name the frame
  env.sb.match_by_content = 1;
  env.sb.max_lag_extra = stall_cycles / 7 + 1;
  env.allow_drops = 1;
  env.expect_drops = 1;
  run_plan();
  fork
    bank_writer();
  join_none

  while (env.drv.sent < env.mon.frame_rx_start[stall] + 2048 + 1000) @(negedge clk);
  tb_check(env.sb.symbols > 0, "bank_abort: no output before the stall");
  stall_at = env.drv.sent;
  env.sink.hold = 1;
  repeat (stall_cycles) @(negedge clk);
  env.sink.hold = 0;
  end_at = env.drv.sent;
  $display("bank_abort: tready low from input sample %0d to %0d", stall_at, end_at);
  env.wait_done();

  // frames received whole before the stall, with their output lag, and frames that start after it
  foreach (env.tx.frame_cfg[f]) begin
    if (frame_end_rx(f) + 2 * (env.base.n + env.base.g) + 1000 < stall_at) whole_to = f;
    if (whole_from < 0 && env.mon.frame_rx_start[f] >= end_at) whole_from = f;
  end
  first = bank_first_frame();
  tb_check(first < stall, $sformatf("bank_abort: output starts at frame %0d, not before the stall", first));
  tb_check(out_frames_whole("bank_abort", first, whole_to) == 0, "bank_abort: symbols before the stall not output");
  tb_check(whole_from > 0 && out_frames_whole("bank_abort", whole_from, env.tx.frame_cfg.size() - 2) == 0,
           "bank_abort: symbols of the frames after the stall not output");
  out_counters(status, drop_sym, drop_cell, mismatch);
  $display("bank_abort: frames %0d to %0d whole before the stall, from %0d after it; %0d symbols of %0d cells not output; CNT_DROP_SYM %0d CNT_DROP_CELL %0d CNT_MISMATCH %0d IRQ_STATUS 0x%03x",
           first, whole_to, whole_from, env.sb.missing_syms, env.sb.missing_cells, drop_sym, drop_cell, mismatch, status);
  tb_check(env.sb.opt_syms == 0 && drop_sym == env.sb.missing_syms && drop_cell == env.sb.missing_cells, $sformatf(
           "bank_abort: CNT_DROP_SYM %0d CNT_DROP_CELL %0d, expected the %0d symbols of %0d cells not output", drop_sym,
           drop_cell, env.sb.missing_syms, env.sb.missing_cells));
  tb_check(mismatch == 0, $sformatf("bank_abort: CNT_MISMATCH %0d", mismatch));
endtask

// RESETS AT TEN POINTS OF A FRAME
// A software reset (or ENABLE cleared for 200 cycles) at a tenth of a frame further on each time, in the frame
// after the one that starts the output of each tracking, with the registers changed for every frame from frame
// 1 on. Every symbol of each tracking received up to the lag of its output before the next reset is output
// whole, and nothing counts as a drop.
localparam int BANK_RESETS = 10;

task automatic t_bank_reset(bit disable_core);
  string what = disable_core ? "bank_enable" : "bank_swreset";
  int reset_sent[$], out_from[$];
  int frame_len, frame, at, first, lag, missed = 0;
  int unsigned status, drop_sym, drop_cell, mismatch, v;
  bank_setup(1);
  bank_frames(8 + 8 * BANK_RESETS);
  frame_len = env.tx.frame_start[1] - env.tx.frame_start[0];
  lag = 2 * (env.base.n + env.base.g) + 1000;
  // a software reset or ENABLE cleared in TRACK is not a loss of lock
  env.lock_lost_max = 0;
  env.sb.match_by_content = 1;
  run_plan();
  fork
    bank_writer();
  join_none

  while (env.sb.symbols == 0 && env.drv.sent < env.drv.si.size()) @(negedge clk);
  if (env.sb.symbols > 0) out_from.push_back(env.tx.syms[env.sb.last_seq].frame);
  for (int k = 0; k < BANK_RESETS && out_from.size() == k + 1; k++) begin
    int symbols;
    frame = out_from[k] + 1;
    if (frame + 8 >= env.tx.frame_cfg.size()) begin
      tb_error($sformatf("%s: the input ends before reset %0d", what, k));
      break;
    end
    at = env.mon.frame_rx_start[frame] + k * frame_len / BANK_RESETS + 37;
    while (env.drv.sent < at) @(negedge clk);
    $display("%s: reset %0d at input sample %0d, %0d after the start of frame %0d (cycle %0d)", what, k, env.drv.sent,
             env.drv.sent - env.mon.frame_rx_start[frame], frame, tif.cycle);
    reset_sent.push_back(env.drv.sent);

    env.write_first(A_CTRL, disable_core ? 32'h0 : 32'h3, v, first);
    env.sb.restart(0, 0);
    env.mon.track_break(first);
    env.sym_out_slack += ((BUILD_LOG2 > 13) ? 1024 : 512) / env.base.cd_p2 + 1;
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

    symbols = env.sb.symbols;
    while (env.sb.symbols == symbols && env.drv.sent < env.drv.si.size()) @(negedge clk);
    if (env.sb.symbols == symbols) begin
      tb_error($sformatf("%s: no output after reset %0d", what, k));
      break;
    end
    out_from.push_back(env.tx.syms[env.sb.last_seq].frame);
    $display("%s: output again from frame %0d l %0d", what, out_from[$], env.tx.syms[env.sb.last_seq].l);
  end
  env.wait_done();

  // every symbol of each tracking that its output lag leaves before the next reset
  foreach (out_from[k]) begin
    int m = 0;
    foreach (env.tx.syms[i]) begin
      dln_sym s = env.tx.syms[i];
      if (s.frame < out_from[k] || s.tail || s.end_rx > env.drv.sent) continue;
      if (k < reset_sent.size() && s.end_rx + lag > reset_sent[k]) continue;
      if (k + 1 < out_from.size() && s.frame >= out_from[k+1]) continue;
      n_checks++;
      if (env.sb.done_sent.exists(i)) continue;
      m++;
      if (m <= 6) tb_error($sformatf("%s: tracking %0d, symbol frame %0d l %0d not output", what, k, s.frame, s.l));
    end
    $display("%s: tracking %0d from frame %0d, %0d symbols not output", what, k, out_from[k], m);
    missed += m;
  end
  tb_check(reset_sent.size() == BANK_RESETS && out_from.size() == BANK_RESETS + 1, $sformatf(
           "%s: %0d of %0d resets done, %0d trackings output", what, reset_sent.size(), BANK_RESETS, out_from.size()));
  tb_check(missed == 0, $sformatf("%s: %0d symbols of the trackings not output", what, missed));
  out_counters(status, drop_sym, drop_cell, mismatch);
  tb_check(drop_sym == 0 && drop_cell == 0 && !status[IRQ_OUT_DROP] && mismatch == 0, $sformatf(
           "%s: CNT_DROP_SYM %0d CNT_DROP_CELL %0d CNT_MISMATCH %0d IRQ_STATUS 0x%03x, expected no drop", what, drop_sym,
           drop_cell, mismatch, status));
endtask

// MISSING PREAMBLE
// Frame 5, the first with a register set of its own and the first frame start in TRACK, is sent with silence
// in place of its preamble. Its start is confirmed at the end of its window with CNT_PRE_MISS, it adopts its
// registers, tracking holds, and every frame from the first output on is output whole.
task automatic t_bank_miss();
  int miss = BANK_FROM;
  int first, frames_lo, frames_hi, miss_lo, miss_hi;
  int unsigned status, drop_sym, drop_cell, mismatch, pre_miss, lock_lost;
  bank_setup(BANK_FROM);
  bank_frames(BANK_FRAMES);
  for (int n = env.tx.frame_start[miss]; n < env.tx.frame_start[miss] + 2048; n++) begin
    env.tx.s_re[n] = 0.0;
    env.tx.s_im[n] = 0.0;
  end
  env.pre_absent[miss] = 1;
  run_plan();
  fork
    bank_writer();
  join_none
  env.wait_done();

  env.expected_frames(frames_lo, frames_hi, miss_lo, miss_hi);
  tb_check(miss_lo == 1, $sformatf("bank_miss: frame %0d was not surely in TRACK (%0d to %0d misses)", miss, miss_lo,
                                   miss_hi));
  tb_check(env.mon.in_track && env.mon.track_out_lo.size() == 0, "bank_miss: tracking did not hold to the end");
  first = bank_first_frame();
  tb_check(first <= miss, $sformatf("bank_miss: output starts at frame %0d, after frame %0d", first, miss));
  tb_check(out_frames_whole("bank_miss", first, env.tx.frame_cfg.size() - 2) == 0, "bank_miss: symbols not output");
  out_counters(status, drop_sym, drop_cell, mismatch);
  env.apb.read(A_CNT_PRE_MISS, pre_miss);
  env.apb.read(A_CNT_LOCK_LOST, lock_lost);
  $display("bank_miss: output from frame %0d, CNT_PRE_MISS %0d CNT_LOCK_LOST %0d CNT_DROP_SYM %0d IRQ_STATUS 0x%03x",
           first, pre_miss, lock_lost, drop_sym, status);
  tb_check(pre_miss == 1 && lock_lost == 0 && !status[IRQ_LOCK_LOST], $sformatf(
           "bank_miss: CNT_PRE_MISS %0d CNT_LOCK_LOST %0d LOCK_LOST %0d, expected 1, 0, 0", pre_miss, lock_lost,
           status[IRQ_LOCK_LOST]));
  tb_check(drop_sym == 0 && drop_cell == 0 && !status[IRQ_OUT_DROP] && mismatch == 0, $sformatf(
           "bank_miss: CNT_DROP_SYM %0d CNT_DROP_CELL %0d CNT_MISMATCH %0d IRQ_STATUS 0x%03x, expected no drop",
           drop_sym, drop_cell, mismatch, status));
endtask

// NO DATA CELL
// Frames BANK_ODD_FRAME and the one after are programmed with two carriers, both pilots, and no cell of either
// kind. Every symbol of the two frames is refused before its readout with CFG_ERR bit 0, no cell and no drop,
// and the frames before and after them are output whole.
task automatic t_bank_cut();
  int cut = BANK_ODD_FRAME;
  int cut_syms = 0, first, cp = 0, tr = 0;
  int unsigned status, drop_sym, drop_cell, mismatch, cfg_err;
  bank_setup(BANK_FROM);
  bank_frames(BANK_FRAMES);
  foreach (env.tab.cp_k[j]) if (env.tab.cp_k[j] < 2) cp++;
  foreach (env.tab.tr_k[j]) if (env.tab.tr_k[j] < 2) tr++;
  for (int f = cut; f < cut + 2; f++) begin
    bank_carriers[f] = ((env.base.n - 2) / 2) | (2 << 16);
    bank_tables[f] = cp | (tr << 16);
    bank_cells[f] = 0;
  end
  foreach (env.tx.syms[i])
    if (env.tx.syms[i].frame == cut || env.tx.syms[i].frame == cut + 1) begin
      env.tx.syms[i].forbid = 1;
      cut_syms++;
    end
  // the output starts again at the P2 symbol of the frame after the two
  env.sb.restart_frame.push_back(cut + 2);
  env.sb.accounting = 0;
  env.cfg_err_allow = 32'h01;
  run_plan();
  fork
    bank_writer();
  join_none
  env.wait_done();

  first = bank_first_frame();
  tb_check(first < cut, $sformatf("bank_cut: output starts at frame %0d, not before frame %0d", first, cut));
  tb_check(out_frames_whole("bank_cut", first, cut - 1) == 0, "bank_cut: symbols before the two frames not output");
  tb_check(out_frames_whole("bank_cut", cut + 2, env.tx.frame_cfg.size() - 2) == 0,
           "bank_cut: symbols after the two frames not output");
  out_counters(status, drop_sym, drop_cell, mismatch);
  env.apb.read(A_CFG_ERR, cfg_err);
  $display("bank_cut: %0d symbols refused; CFG_ERR 0x%02x CNT_MISMATCH %0d CNT_DROP_SYM %0d CNT_DROP_CELL %0d IRQ_STATUS 0x%03x",
           cut_syms, cfg_err, mismatch, drop_sym, drop_cell, status);
  tb_check(cfg_err == 32'h01 && status[IRQ_CFG_ERR], $sformatf(
           "bank_cut: CFG_ERR 0x%02x CFG_ERR interrupt %0d, expected bit 0 (cells)", cfg_err, status[IRQ_CFG_ERR]));
  tb_check(drop_sym == 0 && drop_cell == 0 && !status[IRQ_OUT_DROP] && mismatch == 0 && !status[IRQ_MISMATCH], $sformatf(
           "bank_cut: CNT_DROP_SYM %0d CNT_DROP_CELL %0d CNT_MISMATCH %0d IRQ_STATUS 0x%03x, expected no drop or mismatch",
           drop_sym, drop_cell, mismatch, status));
endtask
