  // INPUT BURSTS
  localparam int BURST_IDLE = 70;  // cycles without a sample before each pair of bursts
  localparam int BURST_RUN = 20;  // samples 8 cycles apart after each pair
  localparam int BURST_SETTLE = 30;  // cycles from a pair's last sample to the CNT_IN_OVF read

  // the whole input plan against the sample rule, before it is sent
  function automatic void check_plan(longint plan[]);
    longint history[$];
    foreach (plan[k]) begin
      while (history.size() > 0 && history[0] < plan[k] - 63) void'(history.pop_front());
      if (k > 0 && plan[k] <= plan[k-1]) $fatal(1, "input plan: sample %0d is not after sample %0d", k, k - 1);
      if (!dln_driver::rule_allows(history, plan[k]))
        $fatal(1, "input plan: sample %0d at cycle %0d breaks the sample rule", k, plan[k]);
      history.push_back(plan[k]);
    end
  endfunction

  // After a long idle, 4 samples in consecutive cycles and 4 more from gap cycles after the first, the gap
  // stepping through 5 to 12; then samples 8 cycles apart, the first of them 64 cycles after the pair.
  function automatic void pair_plan(int count, output longint plan[], output int pair_first[$],
                                    output int pair_gap[$], output longint pair_end[$]);
    longint c = 0;
    int k = 0;
    int gap = 5;
    plan = new[count];
    while (k < count) begin
      longint start = c + BURST_IDLE;
      if (k + 8 > count) begin
        plan[k] = c + 8;
        c = plan[k];
        k++;
        continue;
      end
      pair_first.push_back(k);
      pair_gap.push_back(gap);
      for (int j = 0; j < 8; j++) plan[k+j] = start + ((j < 4) ? j : gap + j - 4);
      pair_end.push_back(plan[k+7]);
      k += 8;
      c = start + 56;
      for (int j = 0; j < BURST_RUN && k < count; j++) begin
        c += 8;
        plan[k] = c;
        k++;
      end
      gap = (gap == 12) ? 5 : gap + 1;
    end
  endfunction

  // Bursts of 1 to 4 samples in consecutive cycles, each as early after a random pause as the sample rule allows
  function automatic void random_burst_plan(int count, output longint plan[], output int lengths[4]);
    longint history[$], trial[$];
    longint c = 0;
    int k = 0;
    plan = new[count];
    lengths = '{default: 0};
    while (k < count) begin
      int len = env.rng.range(1, 4);
      longint start = c + env.rng.range(2, 12);
      bit fits;
      if (k + len > count) len = count - k;
      do begin
        trial = history;
        fits = 1;
        for (int j = 0; j < len && fits; j++) begin
          while (trial.size() > 0 && trial[0] < start + j - 63) void'(trial.pop_front());
          fits = dln_driver::rule_allows(trial, start + j);
          trial.push_back(start + j);
        end
        if (!fits) start++;
      end while (!fits);
      for (int j = 0; j < len; j++) begin
        plan[k] = start + j;
        history.push_back(start + j);
        k++;
      end
      while (history.size() > 0 && history[0] < start - 64) void'(history.pop_front());
      lengths[len-1]++;
      c = start + len - 1;
    end
  endfunction

  // the sends of the 64 cycles up to a cycle, as offsets, for a failure case
  function automatic string recent_sends(longint upto);
    string s = "";
    foreach (env.drv.sends[i]) if (env.drv.sends[i] > upto - 64) s = {s, $sformatf(" %0d", env.drv.sends[i] - upto)};
    return s;
  endfunction

  task automatic t_burst_pairs();
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    longint plan[];
    int pair_first[$], pair_gap[$];
    longint pair_end[$];
    int drops[13], pairs[13], first_drop[13];
    int unsigned last = 0, v;
    env.setup(list, 1);
    env.mer_margin = 0.5;
    env.tx.add_idle(env.rng.range(300, 1500));
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    env.build();
    pair_plan(env.drv.si.size(), plan, pair_first, pair_gap, pair_end);
    check_plan(plan);
    env.drv.plan = plan;
    drops = '{default: 0};
    pairs = '{default: 0};
    first_drop = '{default: -1};
    env.start();
    env.bring_up();

    // CNT_IN_OVF after every pair sent with the core enabled
    foreach (pair_first[p]) begin
      if (pair_first[p] < env.mon.index_base) continue;
      while (tif.cycle < env.drv.t0 + pair_end[p] + BURST_SETTLE) @(negedge clk);
      env.apb.read(A_CNT_IN_OVF, v);
      pairs[pair_gap[p]]++;
      if (v != last) begin
        drops[pair_gap[p]] += v - last;
        if (first_drop[pair_gap[p]] < 0) begin
          first_drop[pair_gap[p]] = pair_first[p];
          $display("burst pairs: %0d samples dropped at the pair from input sample %0d, gap %0d, last sample in cycle %0d",
                   v - last, pair_first[p], pair_gap[p], env.drv.t0 + pair_end[p]);
        end
      end
      last = v;
    end
    env.wait_done();
    for (int gap = 5; gap <= 12; gap++)
      tb_check(pairs[gap] > 0 && drops[gap] == 0, $sformatf(
               "burst pairs %0d cycles apart: %0d samples dropped over %0d pairs, the first at the pair from input sample %0d",
               gap, drops[gap], pairs[gap], first_drop[gap]));
  endtask

  task automatic t_burst_random();
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    longint plan[];
    int lengths[4];
    int unsigned v;
    int first_drop = -1;
    env.setup(list, 1);
    env.mer_margin = 0.5;
    env.tx.add_idle(env.rng.range(300, 1500));
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    env.build();
    random_burst_plan(env.drv.si.size(), plan, lengths);
    $display("random bursts: %0d, %0d, %0d and %0d bursts of 1 to 4 samples over %0d cycles", lengths[0], lengths[1],
             lengths[2], lengths[3], plan[plan.size()-1]);
    tb_check(lengths[3] > 0, "test design: no burst of 4 samples");
    check_plan(plan);
    env.drv.plan = plan;
    env.start();
    env.bring_up();

    // the first drop, with the sends before it
    while (env.drv.sent < env.drv.si.size() && first_drop < 0) begin
      repeat (200) @(negedge clk);
      env.apb.read(A_CNT_IN_OVF, v);
      if (v != 0) begin
        first_drop = env.drv.sent;
        $display("random bursts: CNT_IN_OVF %0d at input sample %0d, cycle %0d; sends in the 64 cycles before:%s", v,
                 env.drv.sent, tif.cycle, recent_sends(tif.cycle));
      end
    end
    env.wait_done();
    env.apb.read(A_CNT_IN_OVF, v);
    tb_check(v == 0, $sformatf("random bursts within the sample rule: CNT_IN_OVF %0d, first seen by input sample %0d", v,
                               first_drop));
  endtask

  // PREAMBLE SPLIT
  localparam int SPLIT_NOISE = 4500;  // samples from ENABLE to the first preamble, at least

  // PRE_LEN written with the core disabled, PRE_THR at reset; every preamble from the first on is decoded
  task automatic t_prelen(int lg);
    dln_cfg c = (lg == 11) ? flat_cfg_2k() : flat_cfg(10);
    dln_cfg list[$] = '{c};
    int lc;
    int lead;
    env.setup(list, 1);
    lc = split_from_plusarg();
    env.mer_margin = 0.5;
    // the bring-up takes about 330 samples before ENABLE
    env.tx.add_idle(SPLIT_NOISE + 1500);
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    run_plan();
    lead = env.mon.frame_rx_start[0] - env.mon.index_base;
    $display("split: Lc %0d, Lb %0d, first preamble %0d samples after ENABLE", lc, 1024 - lc, lead);
    tb_check(lead >= SPLIT_NOISE, $sformatf("test design: the first preamble only %0d samples after ENABLE", lead));
    env.wait_done();

    // every preamble whose decode is due before the input ends
    foreach (env.mon.frame_rx_start[f]) begin
      int p = env.mon.frame_rx_start[f];
      bit found = 0;
      if (p + env.mon.decode_end_max(f) + 200 > env.drv.sent) continue;
      foreach (env.mon.pre_pos[i]) if (env.mon.pre_pos[i] >= p - 32 && env.mon.pre_pos[i] <= p + 32) found = 1;
      tb_check(found, $sformatf("Lc %0d: the preamble of frame %0d at input sample %0d was not decoded (state history%s)",
                                lc, f, p, env.mon.history));
    end
    tb_check(env.mon.track_start_sent.size() > 0, $sformatf("Lc %0d: TRACK never reached", lc));
    if (env.sb.first_seq >= 0)
      $display("split: Lc %0d, output from frame %0d l %0d", lc, env.tx.syms[env.sb.first_seq].frame,
               env.tx.syms[env.sb.first_seq].l);
  endtask

  // FRAME COUNT
  localparam int FRAME_CONFIRM = 2048 + 640;  // preamble length and detection latency
  localparam int FRAME_LAG = 40;  // input samples from a core sample index to a counter read

  // 1K, GI 1/32, six symbols a frame. CNT_FRAMES, read every 300 cycles, must step once per frame start in
  // TRACK, between its earliest detection and its latest confirmation, and not for the start whose window is
  // still open when the input stops 64 samples after the last frame.
  task automatic t_frame_count();
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    int tolerance = 64;
    int lc = 542;
    int read_sent[$];
    longint read_cycle[$];
    int unsigned read_value[$];
    int expected[$];
    int next, track_lo, track_hi, counted, end_start, previous, earlier;
    c.gi_frac = 128;
    c.nsym = 6;
    env.setup(list, 1);
    env.mer_margin = 0.5;
    env.tx.add_idle(700);
    add_frames(c, frames);
    end_start = env.tx.s_re.size();
    env.tx.add_idle(200);
    env.build();
    // the channel's resampler ends short of the stream, so the input is cut here
    tb_check(env.drv.si.size() >= end_start + 64, "test design: the input ends too early");
    env.drv.si = new[end_start + 64](env.drv.si);
    env.drv.sq = new[end_start + 64](env.drv.sq);
    env.start();
    env.bring_up();
    fork
      forever begin
        int unsigned v;
        repeat (300) @(negedge clk);
        if (env.done) break;
        env.apb.read(A_CNT_FRAMES, v);
        read_sent.push_back(env.drv.sent);
        read_cycle.push_back(tif.cycle);
        read_value.push_back(v);
      end
    join_none
    env.wait_done();

    tb_check(env.mon.track_in_lo.size() == 1 && env.mon.in_track, $sformatf(
             "frame count: tracking entered %0d times, held to the end %0d (state history%s)",
             env.mon.track_in_lo.size(), env.mon.in_track, env.mon.history));
    if (env.mon.track_in_lo.size() == 0) return;
    track_lo = env.mon.track_in_lo[0];
    track_hi = env.mon.track_in_hi[0];

    // frame starts surely in TRACK; the start after the last frame is never confirmed
    foreach (env.mon.frame_rx_start[f]) begin
      int p = env.mon.frame_rx_start[f];
      if (p - 2 * tolerance > track_hi) expected.push_back(p);
      else
        tb_check(p + 2 * tolerance + FRAME_CONFIRM + FRAME_LAG < track_lo, $sformatf(
                 "test design: TRACK entered between input samples %0d and %0d, inside the window of the frame start at %0d",
                 track_lo, track_hi, p));
    end
    $display("frame count: TRACK from input sample %0d to %0d, %0d frame starts in it, input ends %0d samples after the last frame",
             track_lo, track_hi, expected.size(), env.drv.si.size() - end_start);

    // each step between the earliest detection and the latest confirmation of its frame start
    next = 0;
    counted = 0;
    foreach (read_value[k]) begin
      previous = (k == 0) ? 0 : read_value[k-1];
      earlier = (k == 0) ? 0 : read_sent[k-1];
      if (read_value[k] == previous) begin
        if (next < expected.size() && earlier > expected[next] + 2 * tolerance + FRAME_CONFIRM + FRAME_LAG) begin
          tb_check(0, $sformatf(
                   "CNT_FRAMES still %0d at input sample %0d (cycle %0d), the frame start at %0d was due by %0d",
                   read_value[k], read_sent[k], read_cycle[k], expected[next],
                   expected[next] + 2 * tolerance + FRAME_CONFIRM));
          next++;
        end
        continue;
      end
      tb_check(read_value[k] == previous + 1, $sformatf("CNT_FRAMES went from %0d to %0d at input sample %0d (cycle %0d)",
                                                      previous, read_value[k], read_sent[k], read_cycle[k]));
      counted += read_value[k] - previous;
      if (next >= expected.size()) begin
        tb_check(0, $sformatf(
                 "CNT_FRAMES stepped to %0d at input sample %0d (cycle %0d) with no frame start left to confirm (last frame ends at %0d)",
                 read_value[k], read_sent[k], read_cycle[k], end_start));
        continue;
      end
      tb_check(read_sent[k] >= expected[next] + lc, $sformatf(
               "CNT_FRAMES stepped to %0d by input sample %0d (cycle %0d) for the frame start at %0d, whose preamble cannot be detected before %0d",
               read_value[k], read_sent[k], read_cycle[k], expected[next], expected[next] + lc));
      tb_check(earlier <= expected[next] + 2 * tolerance + FRAME_CONFIRM + FRAME_LAG, $sformatf(
               "CNT_FRAMES stepped to %0d only after input sample %0d for the frame start at %0d", read_value[k],
               earlier, expected[next]));
      next++;
    end
    tb_check(counted == expected.size() && read_value.size() > 0 && read_value[$] == expected.size(), $sformatf(
             "CNT_FRAMES ends at %0d, %0d frame starts confirmed in TRACK", (read_value.size() > 0) ? read_value[$] : -1,
             expected.size()));
  endtask

  // STATE AT A LOSS OF LOCK
  localparam int LATE_FRAME = 5;
  localparam int LATE_SAMPLES = 300;

  // the one STATE value that a state allows here, the size known throughout
  function automatic int unsigned state_expected(int st, dln_cfg c, int init_guard);
    bit [2:0] known = (st == ST_GUARD) ? 3'b001 : (st == ST_FRAME) ? 3'b011 : 3'b111;
    int guard = known[1] ? c.gi_entry() : init_guard;
    int count = known[2] ? c.nsym : 4095;
    bit lock = (st == ST_OFFSET || st == ST_TRACK);
    return st | (int'(lock) << 4) | (c.fft_log2 << 8) | (guard << 12) | (int'(known) << 15) | (count << 20);
  endfunction

  // 1K, GI 1/32, six symbols a frame; frame 5 comes 300 samples late, a timing miss. STATE is read every other
  // cycle, with the parity of the read cycle changed every 32 reads, from before that preamble until SYNC.
  task automatic t_state_loss();
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    int init_guard = 0;
    int reads = 0, bad = 0;
    int seen_state[8];
    int parity[2];
    int unsigned v, cause;
    bit err;
    c.gi_frac = 128;
    c.nsym = 6;
    env.setup(list, 1);
    env.mer_margin = 0.5;
    env.lock_lost_min = 1;
    env.lock_lost_max = 1;
    env.sb.restart_frame.push_back(LATE_FRAME);
    // the start of the late frame is confirmed as a miss when its window passes before the decode ends tracking
    env.pre_absent[LATE_FRAME] = 1;
    env.tx.add_idle(SPLIT_NOISE + 1500);
    add_frames(c, LATE_FRAME);
    env.tx.add_idle(LATE_SAMPLES);
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    foreach (env.tx.syms[i]) if (env.tx.syms[i].frame == LATE_FRAME) env.tx.syms[i].forbid = 1;
    run_plan();

    while (env.drv.sent < env.mon.frame_rx_start[LATE_FRAME] - LATE_SAMPLES - 500) @(negedge clk);
    tb_check(env.mon.in_track, $sformatf("test design: not in TRACK before the late preamble (state history%s)",
                                         env.mon.history));
    env.apb.acquire();
    parity = '{0, 0};
    seen_state = '{default: 0};
    forever begin
      if (reads % 32 == 31) @(negedge clk);
      env.apb.transfer(0, A_STATE, 0, 0, v, err, 1);
      reads++;
      seen_state[v[2:0]]++;
      if (v[2:0] == ST_GUARD) parity[tif.cycle % 2]++;
      if (v != state_expected(v[2:0], c, init_guard) || v[2:0] < ST_GUARD) begin
        bad++;
        tb_error_limited($sformatf(
                         "STATE 0x%08x at cycle %0d, input sample %0d: state %0d allows only 0x%08x", v, tif.cycle,
                         env.drv.sent, v[2:0], state_expected(v[2:0], c, init_guard)), bad <= 10);
      end
      env.mon.note(v);
      if (v[2:0] == ST_SYNC || env.drv.sent >= env.drv.si.size()) break;
    end
    env.apb.busy = 0;
    $display("loss of lock: %0d STATE reads, %0d in GUARD (%0d on even cycles, %0d on odd), %0d in FRAME, %0d in SYNC, %0d wrong",
             reads, seen_state[ST_GUARD], parity[0], parity[1], seen_state[ST_FRAME], seen_state[ST_SYNC], bad);
    tb_check(bad == 0, $sformatf("%0d STATE reads out of %0d mix the values of two states", bad, reads));
    tb_check(parity[0] > 0 && parity[1] > 0 && seen_state[ST_FRAME] > 0 && seen_state[ST_SYNC] > 0, $sformatf(
             "test design: GUARD read on %0d even and %0d odd cycles, FRAME %0d times, SYNC %0d times", parity[0],
             parity[1], seen_state[ST_FRAME], seen_state[ST_SYNC]));
    env.wait_done();
    env.apb.read(A_LOCK_CAUSE, cause);
    tb_check(cause[2:0] == 1, $sformatf("LOCK_CAUSE %0d after the late preamble, expected 1 (timing miss)", cause[2:0]));
  endtask
