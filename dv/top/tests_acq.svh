  // ACQUISITION PERFORMANCE
  // One preamble per slot, each with its own signature and carrier offset. A software reset at the
  // start of every slot returns sig to its full search range and clears the offset words.
  localparam int ACQ_SLOT = 8500;
  localparam int ACQ_INDEX_TOLERANCE = 32;

  // finish a test that makes its own final checks
  task automatic acq_finish();
    env.done = 1;
    env.apb.busy = 0;
    env.apb.in_reset = 0;
    env.apb.idle_bus();
    env.report(test);
    if (n_errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  endtask

  // channel of the plan, a carrier offset per slot, noise and the 12-bit input
  task automatic acq_build(int slot_start[$], real offset[$], real snr_db, int level_rms);
    real mp_re[], mp_im[];
    real sigma, lvl;
    env.ch.set_profile(env.base.channel);
    lvl = level_rms / $sqrt(env.ch.power_sum);
    env.ch.multipath(env.tx.s_re, env.tx.s_im, mp_re, mp_im);
    foreach (slot_start[i]) begin
      int last = (i + 1 < slot_start.size()) ? slot_start[i+1] : mp_re.size();
      real f = offset[i] / 1024.0;
      for (int n = slot_start[i]; n < last; n++) begin
        real a = 2.0 * PI * (f * (n - slot_start[i]) - $floor(f * (n - slot_start[i])));
        real r = mp_re[n] * $cos(a) - mp_im[n] * $sin(a);
        mp_im[n] = (mp_re[n] * $sin(a) + mp_im[n] * $cos(a)) * lvl;
        mp_re[n] = r * lvl;
      end
    end
    // the preamble has unit power before the level, so this is the SNR over the preamble samples
    sigma = level_rms / $sqrt(2.0 * (10.0 ** (snr_db / 10.0)));
    env.drv.si = new[mp_re.size()];
    env.drv.sq = new[mp_re.size()];
    env.clipped = 0;
    foreach (mp_re[n]) begin
      env.drv.si[n] = env.quantize(mp_re[n] + sigma * env.rng.gauss());
      env.drv.sq[n] = env.quantize(mp_im[n] + sigma * env.rng.gauss());
    end
    env.max_cycles = 7 * longint'(env.drv.si.size()) * 13 / 10 + 400000;
    $display("plan: %0d preambles, %0d input samples, %0d clipped, SNR %0.1f dB, channel %0d", slot_start.size(),
             env.drv.si.size(), env.clipped, snr_db, env.base.channel);
  endtask

  // profile 0 flat, 2 twelve taps; one_size keeps every S2 on the 1K entry
  task automatic t_acq(int profile, bit one_size, bit bound);
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    int count = 500;
    int slot_start[$], pre_start[$], s1_sent[$], s2_sent[$];
    real offset[$];
    int decoded = 0, weak_decodes = 0, errs = 0, false_decodes = 0, no_irq = 0;
    int weak_events = 0, busy_events = 0;
    int worst_latency = 0, index_hist[int];
    real frac_err_sum2 = 0.0;
    int unsigned thr_s1 = 40, thr_s2 = 80;
    void'($value$plusargs("PREAMBLES=%d", count));
    c.channel = profile;
    env.setup(list, 1);
    env.mon.enabled = 0;
    env.irq_enable = (1 << IRQ_DECODED) | (1 << IRQ_DECODE_ERR) | (1 << IRQ_WEAK) | (1 << IRQ_PRE_BUSY);

    // slots: software reset, arming time with noise only, preamble, decode time; the first one after bring-up
    env.tx.add_idle(1500);
    for (int i = 0; i < count; i++) begin
      int lead = env.rng.range(3400, 3800);
      int lg = one_size ? 10 : env.rng.range(10, 15);
      slot_start.push_back(env.tx.s_re.size());
      env.tx.add_idle(lead);
      c.s1_index = env.rng.range(0, 7);
      s1_sent.push_back(c.s1_index);
      s2_sent.push_back(env.tab.s2_for_size(lg));
      pre_start.push_back(env.tx.s_re.size());
      env.tx.add_preamble(c, s2_sent[i]);
      env.tx.add_idle(ACQ_SLOT - lead - 2048);
      offset.push_back(env.rng.range(-32, 32) + env.rng.uniform() - 0.5);
    end
    env.tx.add_idle(200);
    acq_build(slot_start, offset, 10.0, c.level_rms);
    env.start();
    env.bring_up();

    for (int i = 0; i < count; i++) begin
      int slot_end = (i + 1 < count) ? slot_start[i+1] - 30 : env.drv.si.size();
      int reset_at;
      bit ok = 0, seen = 0;
      while (env.drv.sent < slot_start[i]) @(negedge clk);
      env.apb.write(A_CTRL, 32'h3);
      reset_at = env.drv.sent;
      while (env.drv.sent < slot_end) begin
        int unsigned st, res, off, idx, frac, freq;
        int index_err, lat, int_off;
        real total, err;
        @(negedge clk);
        if (tif.irq !== 1'b1) continue;
        lat = env.drv.sent - pre_start[i];
        env.apb.read(A_IRQ_STATUS, st);
        env.apb.read(A_SIG_RESULT, res);
        env.apb.read(A_SIG_OFFSET, off);
        env.apb.read(A_PRE_INDEX, idx);
        env.apb.read(A_PRE_FRAC, frac);
        env.apb.read(A_FREQ_WORD, freq);
        env.apb.write(A_IRQ_STATUS, st);
        if (st[IRQ_PRE_BUSY]) begin
          busy_events++;
          $display("slot %0d: PRE_BUSY", i);
        end
        if (st[IRQ_WEAK]) weak_events++;
        if (!(st[IRQ_DECODED] || st[IRQ_WEAK] || st[IRQ_DECODE_ERR])) continue;
        seen = 1;

        // fields that follow from the registers alone
        tb_check(off[20] == (res[14:8] <= thr_s1 && res[24:16] <= thr_s2), $sformatf(
                 "slot %0d: SIG_OFFSET strong %0d with d1 %0d d2 %0d", i, off[20], res[14:8], res[24:16]));
        tb_check(st[IRQ_WEAK] == !off[20], $sformatf("slot %0d: IRQ 0x%03x with strong %0d", i, st, off[20]));
        if (off[20]) begin
          tb_check(off[21] == 1 && off[19:16] == env.tab.size_map[res[7:4]], $sformatf(
                   "slot %0d: S2 %0d gives size valid %0d log2 %0d, SIZE_MAP holds %0d", i, res[7:4], off[21],
                   off[19:16], env.tab.size_map[res[7:4]]));
          tb_check(st[IRQ_DECODED] == off[21], $sformatf("slot %0d: IRQ 0x%03x with size valid %0d", i, st, off[21]));
        end

        // against the transmitter
        index_err = int'(idx) - (pre_start[i] - reset_at);
        int_off = $signed(off[6:0]);
        total = int_off + $signed(frac) / 4194304.0;
        err = total - offset[i];
        if (index_err < -ACQ_INDEX_TOLERANCE || index_err > ACQ_INDEX_TOLERANCE) begin
          false_decodes++;
          $display("slot %0d: decode at PRE_INDEX %0d, preamble sent at %0d", i, idx, pre_start[i] - reset_at);
          continue;
        end
        if (lat > worst_latency) worst_latency = lat;
        index_hist[index_err]++;
        if (!off[20]) begin
          weak_decodes++;
          $display("slot %0d: weak, d1 %0d d2 %0d, offset %0.3f", i, res[14:8], res[24:16], offset[i]);
        end else if (res[2:0] != s1_sent[i] || res[7:4] != s2_sent[i] || off[19:16] != env.tab.size_map[s2_sent[i]] ||
                     rabs(err) >= 0.5) begin
          errs++;
          $display("slot %0d: S1 %0d S2 %0d log2 %0d offset %0d + %0.3f, sent S1 %0d S2 %0d log2 %0d offset %0.3f", i,
                   res[2:0], res[7:4], off[19:16], int_off, $signed(frac) / 4194304.0, s1_sent[i], s2_sent[i],
                   env.tab.size_map[s2_sent[i]], offset[i]);
        end else begin
          ok = 1;
          frac_err_sum2 += err * err;
          if (rabs($signed(freq) / 4194304.0 - total) > 1.0 / 64)
            $display("slot %0d: FREQ_WORD %0d against the decoded offset %0.4f carriers", i, $signed(freq), total);
        end
      end
      if (ok) decoded++;
      else if (!seen) begin
        no_irq++;
        $display("slot %0d: no decode, offset %0.3f", i, offset[i]);
      end
    end

    $display("acquisition: %0d of %0d preambles decoded (%0.1f %%), %0d weak, %0d wrong, %0d without a decode, %0d decodes off every preamble",
             decoded, count, 100.0 * decoded / count, weak_decodes, errs, no_irq, false_decodes);
    $display("acquisition: rms offset error %0.4f preamble carriers, latest interrupt %0d samples after the preamble start",
             (decoded > 0) ? $sqrt(frac_err_sum2 / decoded) : 0.0, worst_latency);
    foreach (index_hist[e]) $display("acquisition: PRE_INDEX off by %0d samples: %0d preambles", e, index_hist[e]);
    if (bound) tb_check(decoded * 100 >= 99 * count, $sformatf("%0d of %0d preambles decoded, 99 %% needed", decoded, count));
    acq_final_counters(weak_events, busy_events);
    acq_finish();
  endtask

  // no symbol path ran, so these counters stay at zero; one slot has at most one weak decode or busy preamble
  task automatic acq_final_counters(int weak_events, int busy_events);
    env.apb.check(A_CNT_IN_OVF, 0, 32'hFFFF_FFFF, "CNT_IN_OVF");
    env.apb.check(A_CNT_DECODE_ERR, 0, 32'hFFFF_FFFF, "CNT_DECODE_ERR, every S2 sent is mapped");
    env.apb.check(A_CNT_MISMATCH, 0, 32'hFFFF_FFFF, "CNT_MISMATCH");
    env.apb.check(A_CNT_DROP_SYM, 0, 32'hFFFF_FFFF, "CNT_DROP_SYM");
    env.apb.check(A_CNT_DROP_CELL, 0, 32'hFFFF_FFFF, "CNT_DROP_CELL");
    env.apb.check(A_CNT_LOCK_LOST, 0, 32'hFFFF_FFFF, "CNT_LOCK_LOST");
    env.apb.check(A_CNT_WEAK, weak_events, 32'hFFFF_FFFF, "CNT_WEAK against the WEAK interrupts served");
    env.apb.check(A_CNT_PRE_BUSY, busy_events, 32'hFFFF_FFFF, "CNT_PRE_BUSY against the PRE_BUSY interrupts served");
  endtask

  // TABLE LOADING
  // Every table with contents the test draws, the entries past each list's length included, read back
  // whole; the chain then runs on them while firmware writes and reads entries that the core reads in
  // tracking. Each such write leaves the core's outcome the same whether the core reads the old or the
  // new entry, so any other value read by the core shows as wrong cells or a lost lock.
  localparam int TAB_BURST = 600;

  function automatic int unsigned sig_word(dln_tables t, int k);
    int unsigned word = 0;
    if (k < 64) for (int i = 0; i < 8; i++) word |= int'(t.s1[i][k]) << i;
    for (int i = 0; i < 16; i++) word |= int'(t.s2[i][k]) << (8 + i);
    return word;
  endfunction

  function automatic int unsigned cp_entry(dln_tables t, int i);
    return t.cp_k[i] | (int'(t.w[t.cp_k[i]]) << 15);
  endfunction

  task automatic table_read_back(int base, int unsigned image[], int unsigned mask, string name);
    int unsigned v;
    int wrong = 0;
    foreach (image[i]) begin
      env.apb.read(base + 4 * i, v);
      if ((v & mask) != (image[i] & mask)) begin
        wrong++;
        if (wrong <= 5)
          tb_error($sformatf("%s entry %0d reads 0x%08x, written 0x%08x", name, i, v & mask, image[i] & mask));
      end
    end
    tb_check(wrong == 0, $sformatf("%s: %0d of %0d entries read back wrong", name, wrong, image.size()));
  endtask

  task automatic table_write_image(int base, int unsigned image[]);
    foreach (image[i]) env.apb.write(base + 4 * i, image[i]);
  endtask

  // write, then read back at once; counts the wait states as evidence of meeting the core's reads
  task automatic table_poke(int addr, int unsigned data, int unsigned mask, ref int waited, ref int worst);
    int unsigned v;
    env.apb.write(addr, data);
    if (env.apb.last_waits > 0) waited++;
    if (env.apb.last_waits > worst) worst = env.apb.last_waits;
    env.apb.read(addr, v);
    if (env.apb.last_waits > 0) waited++;
    if (env.apb.last_waits > worst) worst = env.apb.last_waits;
    tb_check((v & mask) == (data & mask), $sformatf("table 0x%04x reads 0x%08x right after a write of 0x%08x", addr,
                                                   v & mask, data & mask));
  endtask

  task automatic t_tables();
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    int cp_len_max = (BUILD_LOG2 > 13) ? 2048 : 512;
    int tr_len_max = (BUILD_LOG2 > 13) ? 512 : 256;
    int unsigned cp_img[], tr_img[], sig_img[], map_img[];
    int waited = 0, worst = 0, pokes = 0;
    int bursts[6] = '{default: 0};
    int s1t, s2t;
    c.independent = 1;
    c.tr_enable = 1;
    env.setup(list, 1);
    s1t = c.s1_index;
    s2t = c.s2_index;
    env.tx.add_idle(env.rng.range(300, 1500));
    add_frames(c, frames + 6);
    env.tx.add_frame(c, -1, 1);
    env.build();
    env.start();
    repeat (3) @(negedge clk);
    tif.rst_n = 0;
    repeat (6) @(negedge clk);
    tif.rst_n = 1;
    repeat (2) @(negedge clk);

    // images: the plan's tables, random words past each length, random bits 7:0 in the words without S1 bits
    cp_img = new[cp_len_max];
    tr_img = new[tr_len_max];
    sig_img = new[256];
    map_img = new[32];
    foreach (cp_img[i]) cp_img[i] = (i < env.tab.cp_k.size()) ? cp_entry(env.tab, i) : env.rng.bits32();
    foreach (tr_img[i]) tr_img[i] = (i < env.tab.tr_k.size()) ? env.tab.tr_k[i] : env.rng.bits32();
    foreach (sig_img[k]) sig_img[k] = sig_word(env.tab, k) | ((k >= 64) ? (env.rng.bits32() & 32'hFF) : 0);
    foreach (map_img[w]) map_img[w] = env.tab.premap[32*w+:32];
    table_write_image(A_CP_LIST, cp_img);
    table_write_image(A_TR_LIST, tr_img);
    table_write_image(A_SIGNATURES, sig_img);
    table_write_image(A_PREMAP, map_img);
    table_read_back(A_CP_LIST, cp_img, 32'hFFFF, "CP list");
    table_read_back(A_TR_LIST, tr_img, 32'h7FFF, "TR list");
    table_read_back(A_SIGNATURES, sig_img, 32'hFF_FFFF, "signatures");
    table_read_back(A_PREMAP, map_img, 32'hFFFF_FFFF, "preamble map");
    // banked and acquisition registers, each read back after its write
    env.load_registers(c);

    // in tracking, bursts on one entry at a time until the last frame
    while (!env.mon.in_track && env.drv.sent < env.drv.si.size()) @(negedge clk);
    tb_check(env.mon.in_track, "tracking never reached, no table access met the core in tracking");
    while (env.mon.in_track && env.drv.sent < env.mon.frame_rx_start[env.mon.frame_rx_start.size()-1]) begin
      int kind = env.rng.range(0, 5);
      int i, k, j;
      bursts[kind]++;
      case (kind)
        // CP entry in use: its PRBS bit is read only by the integer search, which does not run in tracking
        0: begin
          i = env.rng.range(0, env.tab.cp_k.size() - 1);
          repeat (TAB_BURST / 4) begin
            table_poke(A_CP_LIST + 4 * i, cp_img[i] ^ 32'h8000, 32'hFFFF, waited, worst);
            table_poke(A_CP_LIST + 4 * i, cp_img[i], 32'hFFFF, waited, worst);
          end
        end
        // entries past the list lengths are unused
        1: begin
          i = env.rng.range(env.tab.cp_k.size(), cp_len_max - 1);
          repeat (TAB_BURST / 2) begin
            cp_img[i] = env.rng.bits32();
            table_poke(A_CP_LIST + 4 * i, cp_img[i], 32'hFFFF, waited, worst);
          end
        end
        2: begin
          i = env.rng.range(env.tab.tr_k.size(), tr_len_max - 1);
          repeat (TAB_BURST / 2) begin
            tr_img[i] = env.rng.bits32();
            table_poke(A_TR_LIST + 4 * i, tr_img[i], 32'h7FFF, waited, worst);
          end
        end
        // TR entry and preamble map word in use, rewritten with their own value
        3: begin
          i = env.rng.range(0, env.tab.tr_k.size() - 1);
          repeat (TAB_BURST / 2) table_poke(A_TR_LIST + 4 * i, tr_img[i], 32'h7FFF, waited, worst);
        end
        4: begin
          i = env.rng.range(0, 31);
          repeat (TAB_BURST / 2) table_poke(A_PREMAP + 4 * i, map_img[i], 32'hFFFF_FFFF, waited, worst);
        end
        // a signature word: bits of signatures not sent move away from the sent ones, so the decode stays
        default: begin
          k = env.rng.range(0, 255);
          repeat (TAB_BURST / 2) begin
            j = env.rng.range(0, 15);
            if (j != s2t && env.tab.s2[j][k] == env.tab.s2[s2t][k]) env.tab.s2[j][k] = !env.tab.s2[j][k];
            j = env.rng.range(0, 7);
            if (k < 64 && j != s1t && env.tab.s1[j][k] == env.tab.s1[s1t][k]) env.tab.s1[j][k] = !env.tab.s1[j][k];
            sig_img[k] = sig_word(env.tab, k) | (sig_img[k] & ((k >= 64) ? 32'hFF : 32'h0));
            table_poke(A_SIGNATURES + 4 * k, sig_img[k], 32'hFF_FFFF, waited, worst);
          end
        end
      endcase
      pokes += TAB_BURST;
      // lets the state monitor in between bursts
      repeat (2) @(negedge clk);
    end
    $display("tables: %0d bursts (CP bit 15 %0d, CP unused %0d, TR unused %0d, TR %0d, map %0d, signatures %0d), %0d accesses with wait states, at most %0d",
             bursts.sum(), bursts[0], bursts[1], bursts[2], bursts[3], bursts[4], bursts[5], waited, worst);
    tb_check(bursts.sum() >= 6, $sformatf("only %0d bursts of table accesses in tracking", bursts.sum()));
    env.wait_done();
    table_read_back(A_CP_LIST, cp_img, 32'hFFFF, "CP list after the run");
    table_read_back(A_TR_LIST, tr_img, 32'h7FFF, "TR list after the run");
    table_read_back(A_SIGNATURES, sig_img, 32'hFF_FFFF, "signatures after the run");
    table_read_back(A_PREMAP, map_img, 32'hFFFF_FFFF, "preamble map after the run");
  endtask

  // PREAMBLE-DECODE HOLD
  // frame formats for sizes to 32K: Dx of 6 keeps C / Dx + 1 inside the grid store; two symbols per
  // frame at 32K let the guard correlator adopt 1/16 for a guard of 1/32, so frames carry three
  function automatic dln_cfg hold_cfg(int lg);
    dln_cfg c = flat_cfg(lg);
    if (lg > 11) begin
      c.dx = 6;
      c.gi_frac = 128;
      c.nsym = 3;
    end
    return c;
  endfunction

  // a preamble that changes the FFT size in tracking; the symbols held behind it are discarded
  task automatic t_hold_size(int lg_a, int lg_b);
    dln_cfg a = hold_cfg(lg_a);
    dln_cfg b = hold_cfg(lg_b);
    dln_cfg list[$];
    int change_frame = 8;
    list = '{a, b};
    env.setup(list, 1);
    long_prbs();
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
    tb_check(env.sb.sizes_seen.exists(a.n), $sformatf("no %0d-point symbol output", a.n));
    tb_check(env.sb.sizes_seen.exists(b.n), $sformatf("no %0d-point symbol output after the size change", b.n));
  endtask

  // DR-1 at 32K: banked registers change at a frame boundary with the last symbol in flight
  task automatic t_hold_bank(int lg);
    dln_cfg a = hold_cfg(lg);
    dln_cfg b = hold_cfg(lg);
    dln_cfg list[$];
    int change_frame = frames - 3;
    b.dx = 12;
    b.dy = 2;
    b.dp2 = 6;
    b.qam16 = 0;
    b.independent = 1;
    list = '{a, b};
    env.setup(list, 0);
    long_prbs();
    env.tx.add_idle(700);
    add_frames(a, change_frame);
    add_frames(b, 3);
    env.tx.add_frame(b, -1, 1);
    run_plan();
    fork
      begin
        while (!(env.drv.sent >= frame_end_rx(change_frame - 1) + 20)) @(negedge clk);
        env.fw.load_banked(b);
      end
    join_none
    env.wait_done();
    tb_check(env.sb.symbols > 0 && env.tx.syms[env.sb.last_seq].cfg == b, "no symbol of the second register set output");
  endtask

  // DR-17: frame k is sent without its preamble; its frame start is confirmed at the end of the window,
  // its symbols are output and the miss is counted
  task automatic t_hold_miss();
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    int missing_frame = frames - 2;
    c.gi_frac = 32;
    c.nsym = 20;
    env.setup(list, 1);
    env.tx.add_idle(700);
    add_frames(c, frames);
    env.tx.add_frame(c, -1, 1);
    for (int n = env.tx.frame_start[missing_frame]; n < env.tx.frame_start[missing_frame] + 2048; n++) begin
      env.tx.s_re[n] = 0.0;
      env.tx.s_im[n] = 0.0;
    end
    env.pre_absent[missing_frame] = 1;
    run_plan();
    env.wait_done();
    tb_check(env.mon.in_track, "tracking did not last to the end");
    foreach (env.tx.syms[i])
      if (env.tx.syms[i].frame == missing_frame)
        tb_check(env.tx.syms[i].seq <= env.sb.last_seq, $sformatf(
                 "symbol l %0d of the frame without a preamble is after the last symbol output", env.tx.syms[i].l));
  endtask

  // DR-18: new banked values for frame k, whose preamble decodes weak; its frame start still adopts them
  task automatic t_hold_weak();
    dln_cfg a = flat_cfg(10);
    dln_cfg b = flat_cfg(10);
    dln_cfg list[$];
    int change_frame = frames - 3;
    bit [255:0] kept, sent;
    list = '{a, b};
    env.setup(list, 1);
    env.weak_min = 1;
    env.weak_max = 1;
    env.tx.add_idle(700);
    add_frames(a, change_frame);
    // a signature far from every S2 loaded, so both distances cannot be within their thresholds
    kept = env.tab.s2[b.s2_index];
    for (int w = 0; w < 8; w++) sent[32*w+:32] = env.rng.bits32();
    env.tab.s2[b.s2_index] = sent;
    env.tx.add_frame(b);
    env.tab.s2[b.s2_index] = kept;
    add_frames(b, 3);
    env.tx.add_frame(b, -1, 1);
    foreach (env.tab.s2[j])
      $display("weak: frame %0d carries an S2 at distance %0d from S2 %0d", change_frame, $countones(sent ^ env.tab.s2[j]), j);
    run_plan();
    fork
      begin
        while (!(env.drv.sent >= frame_end_rx(change_frame - 1) + 20)) @(negedge clk);
        $display("weak: second register set written at input sample %0d", env.drv.sent);
        env.fw.load_banked(b);
      end
    join_none
    env.wait_done();
    foreach (env.tx.syms[i])
      if (env.tx.syms[i].frame == change_frame)
        tb_check(env.tx.syms[i].seq <= env.sb.last_seq, $sformatf(
                 "symbol l %0d of the frame with the weak preamble is after the last symbol output", env.tx.syms[i].l));
  endtask

  // DR-19: two symbols per frame at 1K and the shortest guard, the banked values changed for every frame,
  // and output stalls that drop frames across two adoptions; every cell output must match its own frame.
  // One symbol per frame gives the guard correlator no pair of symbol peaks, so acquisition stays in GUARD.
  // Each output symbol is matched to a frame by its cells, since the symbol index repeats every frame.
  task automatic t_hold_stall();
    dln_cfg a = flat_cfg(10);
    dln_cfg b = flat_cfg(10);
    dln_cfg list[$];
    int first_change = 20;
    int total = 44;
    a.gi_frac = 32;
    b.gi_frac = 32;
    a.nsym = 2;
    b.nsym = 2;
    b.qam16 = 0;
    list = '{a, b};
    env.setup(list, 1);
    env.tx.add_idle(700);
    for (int f = 0; f < total; f++) env.tx.add_frame((f >= first_change && f % 2 == 1) ? b : a, -1, f == total - 1);
    env.sink.mode = 3;
    env.sink.stall_cycles = 5 * 7 * a.l_frame;
    env.sink.stall_gap = 8 * 7 * a.l_frame;
    env.sink.stall_count = 2;
    env.sb.max_lag_extra = env.sink.stall_cycles / 7;
    env.sb.match_by_content = 1;
    env.allow_drops = 1;
    env.expect_drops = 1;
    run_plan();
    env.sink.next_stall = env.drv.t0 + 7 * longint'(env.tx.frame_start[first_change + 2]);
    fork
      begin
        for (int f = first_change; f < total; f++) begin
          while (!(env.drv.sent >= frame_end_rx(f - 1) + 20)) @(negedge clk);
          env.fw.load_banked(env.tx.frame_cfg[f]);
        end
      end
    join_none
    env.wait_done();
    tb_check(env.sink.stalls_done == 2, $sformatf("%0d of 2 stalls made", env.sink.stalls_done));
  endtask

  // Two symbols per frame at 1K, GI 1/128, and one frame k sent without its preamble, with TRACK.TOLERANCE
  // set so that k's window ends before the next frame's begins but k's start is confirmed (by the missing
  // preamble's deadline) only after the next frame has started. The symbols of k still held when the fill
  // of their next symbol completes are dropped and counted, the others are output, and the lock holds.
  // +PRE_LC=n writes PRE_LEN with Lc = n while the core is disabled, and the transmitter uses the same split.
  task automatic t_hold_overlap();
    localparam int MISS_DEADLINE = 2048 + 640;  // preamble length and detection latency
    localparam int MARGIN = 256;
    dln_cfg c = flat_cfg(10);
    dln_cfg list[$] = '{c};
    int total = 20;
    int missing_frame = 14;
    int frame_len, tolerance, expect_at, verdict_at, next_end, frames_lo, frames_hi, miss_lo, miss_hi;
    int expect_dropped = 0;
    int dropped[int];
    int lc;
    c.gi_frac = 32;
    c.nsym = 2;
    env.setup(list, 1);
    lc = split_from_plusarg();
    env.tx.add_idle(700);
    add_frames(c, total);
    env.tx.add_frame(c, -1, 1);
    for (int n = env.tx.frame_start[missing_frame]; n < env.tx.frame_start[missing_frame] + 2048; n++) begin
      env.tx.s_re[n] = 0.0;
      env.tx.s_im[n] = 0.0;
    end
    env.pre_absent[missing_frame] = 1;

    run_plan();

    // tolerance halfway between the two bounds
    frame_len = env.tx.frame_start[missing_frame + 1] - env.tx.frame_start[missing_frame];
    tolerance = (frame_len - MISS_DEADLINE + frame_len / 2) / 2;
    if (!(tolerance + MISS_DEADLINE > frame_len + MARGIN && 2 * tolerance < frame_len - MARGIN))
      $fatal(1, "overlap: frame of %0d samples leaves no tolerance that makes the windows overlap in time", frame_len);

    // symbols still held at the fill of their next symbol
    expect_at = frame_end_rx(missing_frame - 1);
    verdict_at = expect_at + tolerance + MISS_DEADLINE;
    foreach (env.tx.syms[i]) begin
      if (env.tx.syms[i].frame != missing_frame || i + 1 >= env.tx.syms.size()) continue;
      next_end = env.tx.syms[i+1].end_rx;
      if (next_end > verdict_at - MARGIN && next_end < verdict_at + MARGIN)
        $fatal(1, "overlap: fill of symbol l %0d ends %0d samples from the verdict", env.tx.syms[i+1].l,
               next_end - verdict_at);
      dropped[env.tx.syms[i].seq] = (next_end < verdict_at);
      expect_dropped += dropped[env.tx.syms[i].seq];
    end
    $display("overlap: frame %0d of %0d samples without its preamble, TRACK.TOLERANCE %0d, expected start %0d, verdict at %0d, %0d symbols to drop",
             missing_frame, frame_len, tolerance, expect_at, verdict_at, expect_dropped);

    env.fw.wr(A_TRACK, (2 << 16) | tolerance);
    env.allow_drops = 1;
    env.expect_drops = 1;
    env.wait_done();

    env.expected_frames(frames_lo, frames_hi, miss_lo, miss_hi);
    tb_check(miss_lo == 1, $sformatf("the frame without a preamble was not surely in TRACK (%0d to %0d)", miss_lo, miss_hi));
    tb_check(env.mon.in_track, "tracking did not last to the end");
    tb_check(env.sb.missing_syms == expect_dropped, $sformatf("%0d symbols missing, expected %0d", env.sb.missing_syms,
                                                              expect_dropped));
    foreach (dropped[seq])
      tb_check(env.sb.done_sent.exists(seq) != dropped[seq], $sformatf("symbol l %0d of frame %0d %s", env.tx.syms[seq].l,
               missing_frame, dropped[seq] ? "output, expected dropped" : "not output"));
  endtask
