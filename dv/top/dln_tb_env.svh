// Input driver, AXI4-Stream sink, APB firmware model, state monitor and scoreboard

// REGISTER MAP
localparam int A_ID = 'h000;
localparam int A_CTRL = 'h004;
localparam int A_IRQ_STATUS = 'h008;
localparam int A_IRQ_ENABLE = 'h00C;
localparam int A_CFG_ERR = 'h010;
localparam int A_INIT = 'h040;
localparam int A_GI01 = 'h044;
localparam int A_PRE_LEN = 'h054;
localparam int A_PRE_THR = 'h058;
localparam int A_SIG = 'h05C;
localparam int A_SIG_SCR = 'h060;
localparam int A_SIZE_MAP0 = 'h064;
localparam int A_SIZE_MAP1 = 'h068;
localparam int A_NP2 = 'h06C;
localparam int A_SYNC = 'h070;
localparam int A_TRACK = 'h074;
localparam int A_TRK = 'h078;
localparam int A_MER_CTRL = 'h07C;
localparam int A_PILOT = 'h100;
localparam int A_CARRIERS = 'h104;
localparam int A_SPOFF = 'h108;
localparam int A_CELLS = 'h10C;
localparam int A_TABLES = 'h110;
localparam int A_PRBS = 'h114;
localparam int A_PN = 'h118;
localparam int A_LFSR_LEN = 'h11C;
localparam int A_BOOST01 = 'h120;
localparam int A_BOOST23 = 'h124;
localparam int A_CHEST = 'h128;
localparam int A_FDI = 'h12C;
localparam int A_FDI_TAPS = 'h130;
localparam int A_PERM_E0 = 'h134;
localparam int A_PERM_E1 = 'h138;
localparam int A_PERM_O0 = 'h13C;
localparam int A_PERM_O1 = 'h140;
localparam int A_STATE = 'h200;
localparam int A_GUARD_LEN = 'h204;
localparam int A_FREQ_WORD = 'h208;
localparam int A_PHASE_WORD = 'h20C;
localparam int A_RATE_WORD = 'h210;
localparam int A_PRE_FRAC = 'h214;
localparam int A_SIG_RESULT = 'h218;
localparam int A_SIG_OFFSET = 'h21C;
localparam int A_GI_FRAC = 'h220;
localparam int A_TRK_OFFSET = 'h224;
localparam int A_PRE_INDEX = 'h228;
localparam int A_MER = 'h22C;
localparam int A_LOCK_CAUSE = 'h230;
localparam int A_CNT_IN_OVF = 'h240;
localparam int A_CNT_PRE_BUSY = 'h244;
localparam int A_CNT_WEAK = 'h248;
localparam int A_CNT_DECODE_ERR = 'h24C;
localparam int A_CNT_MISMATCH = 'h250;
localparam int A_CNT_DROP_SYM = 'h254;
localparam int A_CNT_DROP_CELL = 'h258;
localparam int A_CNT_LOCK_LOST = 'h25C;
localparam int A_CNT_SYM_OUT = 'h260;
localparam int A_CNT_FRAMES = 'h264;
localparam int A_CNT_PRE_MISS = 'h268;
localparam int A_CP_LIST = 'h2000;
localparam int A_TR_LIST = 'h4000;
localparam int A_SIGNATURES = 'h5000;
localparam int A_PREMAP = 'h5400;

// interrupt bits
localparam int IRQ_IN_OVF = 0;
localparam int IRQ_DECODED = 1;
localparam int IRQ_DECODE_ERR = 2;
localparam int IRQ_LOCK = 3;
localparam int IRQ_LOCK_LOST = 4;
localparam int IRQ_CFG_ERR = 5;
localparam int IRQ_MISMATCH = 6;
localparam int IRQ_OUT_DROP = 7;
localparam int IRQ_PRE_BUSY = 8;
localparam int IRQ_WEAK = 9;

// states
localparam int ST_IDLE = 0;
localparam int ST_SEARCH = 1;
localparam int ST_GUARD = 2;
localparam int ST_FRAME = 3;
localparam int ST_SYNC = 4;
localparam int ST_OFFSET = 5;
localparam int ST_TRACK = 6;

// DECISION CHECK LIMITS
localparam real NOTCH_RATIO = 0.0031623;  // 25 dB under the mean |H|^2
localparam real LOOP_ACC_FREQ = 0.002;  // carriers, RMS after settling (Tracking loops)
localparam real LOOP_ACC_RATE = 2.0;  // ppm
localparam int LOOP_SETTLE = 60;  // pairs

// APB FIRMWARE MODEL
class dln_apb;
  virtual dln_tb_if vif;
  bit busy;
  bit in_reset;
  int last_waits;  // wait states of the last transfer

  function new(virtual dln_tb_if v);
    vif = v;
    busy = 0;
    in_reset = 0;
  endfunction

  task idle_bus();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
  endtask

  task acquire();
    while (busy || in_reset) @(negedge vif.clk);
    busy = 1;
  endtask

  // one transfer; the setup phase starts at the next falling edge unless now is set
  task transfer(input bit wr, input int addr, input int unsigned wdata, input bit [3:0] strb,
                output int unsigned rdata, output bit err, input bit now = 0);
    int waits = 0;
    int reg_waits;
    if (!now) @(negedge vif.clk);
    // a setup phase in the cycle that begins with the first rising edge after
    // rst_n rises completes with one wait state (specification, Resets)
    reg_waits = (vif.edges_since_release == 1) ? 1 : 0;
    // and a CTRL write with one more (APB4)
    if (wr && addr == 'h004) reg_waits++;
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = wr;
    vif.paddr = addr[15:0];
    vif.pwdata = wdata;
    vif.pstrb = wr ? strb : 4'h0;
    vif.pprot = 3'b000;
    @(negedge vif.clk);
    vif.penable = 1;
    forever begin
      #4;
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits > 64) begin
        tb_error($sformatf("APB %s 0x%04x: no pready after 64 wait states", wr ? "write" : "read",
                           addr), "apb");
        break;
      end
      @(negedge vif.clk);
    end
    rdata = vif.prdata;
    err = vif.pslverr;
    last_waits = waits;
    if (addr < 'h2000)
      tb_check(waits == reg_waits, $sformatf("APB register 0x%04x took %0d wait states, expected %0d", addr,
                                             waits, reg_waits), "apb");
    else tb_check(waits <= 16, $sformatf("APB table 0x%04x took %0d wait states", addr, waits), "apb");
    @(negedge vif.clk);
    idle_bus();
  endtask

  task write(int addr, int unsigned data, bit exp_err = 0, bit [3:0] strb = 4'hF);
    int unsigned rd;
    bit err;
    acquire();
    transfer(1, addr, data, strb, rd, err);
    busy = 0;
    tb_check(err === exp_err, $sformatf("APB write 0x%04x: pslverr %0d, expected %0d", addr, err,
                                        exp_err), "apb");
  endtask

  task read(int addr, output int unsigned data, input bit exp_err = 0);
    bit err;
    acquire();
    transfer(0, addr, 0, 4'h0, data, err);
    busy = 0;
    tb_check(err === exp_err, $sformatf("APB read 0x%04x: pslverr %0d, expected %0d", addr, err,
                                        exp_err), "apb");
    if (exp_err) tb_check(data == 0, $sformatf("APB failed read 0x%04x returned 0x%08x", addr, data), "apb");
  endtask

  task check(int addr, int unsigned exp, int unsigned mask = 32'hFFFF_FFFF, string what = "");
    int unsigned v;
    read(addr, v);
    tb_check((v & mask) == (exp & mask), $sformatf("register 0x%04x %s reads 0x%08x, expected 0x%08x", addr,
                                                   what, v & mask, exp & mask), "register");
  endtask
endclass

class dln_fw;
  dln_apb apb;
  bit verify;
  int warm_pairs;  // pairs that the warm frames give the loops before the output
  bit trk_at_reset;  // TRK and MER_CTRL are left at their reset values, which must equal the configuration's
  bit mer_ctrl_at_reset;
  int pre_lc;  // PRE_LEN's Lc, Lb the rest of 1024

  function new(dln_apb a);
    apb = a;
    pre_lc = 542;
    verify = 1;
    warm_pairs = 10;
    trk_at_reset = 0;
    mer_ctrl_at_reset = 0;
  endfunction

  // TRACK[23:20]: with the loops on, the whole warm frames that hold the recommended pairs of the frame's
  // format; with the loops off, or frames too short for a pair, none
  function int warm_frames(dln_cfg cfg);
    int pairs = cfg.nsym - cfg.np2 - 1;
    int w;
    if (cfg.trk_loops[9] == 1'b0 || pairs <= 0) return 0;
    w = (warm_pairs + pairs - 1) / pairs;
    return (w > 15) ? 15 : w;
  endfunction

  task wr(int addr, int unsigned data);
    apb.write(addr, data);
    if (verify) apb.check(addr, data);
  endtask

  task load_tables(dln_tables tab);
    int unsigned word;
    foreach (tab.cp_k[i]) apb.write(A_CP_LIST + 4 * i, tab.cp_k[i] | (int'(tab.w[tab.cp_k[i]]) << 15));
    foreach (tab.tr_k[i]) apb.write(A_TR_LIST + 4 * i, tab.tr_k[i]);
    for (int k = 0; k < 256; k++) begin
      word = 0;
      if (k < 64) for (int i = 0; i < 8; i++) word |= int'(tab.s1[i][k]) << i;
      for (int i = 0; i < 16; i++) word |= int'(tab.s2[i][k]) << (8 + i);
      apb.write(A_SIGNATURES + 4 * k, word);
    end
    for (int w = 0; w < 32; w++) apb.write(A_PREMAP + 4 * w, tab.premap[32*w+:32]);
    // spot read-back of each table
    if (tab.cp_k.size() > 0) begin
      int last = tab.cp_k.size() - 1;
      apb.check(A_CP_LIST + 4 * last, tab.cp_k[last] | (int'(tab.w[tab.cp_k[last]]) << 15), 32'hFFFF, "CP");
    end
    if (tab.tr_k.size() > 0) apb.check(A_TR_LIST, tab.tr_k[0], 32'h7FFF, "TR");
    apb.check(A_PREMAP + 4 * 31, tab.premap[992+:32], 32'hFFFF_FFFF, "map");
  endtask

  task load_acq(dln_cfg cfg);
    int unsigned np2 = 0;
    int unsigned map0 = 0, map1 = 0;
    for (int s = 0; s < 6; s++) np2 |= (cfg.np2 & 32'hF) << (4 * s);
    for (int j = 0; j < 8; j++) map0 |= (cfg.tab.size_map[j] & 32'hF) << (4 * j);
    for (int j = 0; j < 8; j++) map1 |= (cfg.tab.size_map[8+j] & 32'hF) << (4 * j);
    wr(A_INIT, 11 | (0 << 4) | (gi_count << 8));
    for (int i = 0; i < 4; i++) wr(A_GI01 + 4 * i, GI_LIST[2*i] | (GI_LIST[2*i+1] << 16));
    wr(A_PRE_LEN, pre_lc | ((1024 - pre_lc) << 16));
    wr(A_PRE_THR, 32'h0040300A);
    wr(A_SIG, 32 | (40 << 8) | (80 << 16));
    wr(A_SIG_SCR, cfg.tab.scr_taps | (cfg.tab.scr_init << 16));
    wr(A_SIZE_MAP0, map0);
    wr(A_SIZE_MAP1, map1);
    wr(A_NP2, np2);
    wr(A_SYNC, cfg.sync_lock_count | (8 << 8) | (cfg.backoff << 16));
    wr(A_TRACK, 32'h00020040 | (warm_frames(cfg) << 20));
    if (trk_at_reset) apb.check(A_TRK, cfg.trk_range | (int'(cfg.trk_search) << 8) | cfg.trk_loops, 32'hFFFF_FFFF, "TRK at reset");
    else wr(A_TRK, cfg.trk_range | (int'(cfg.trk_search) << 8) | cfg.trk_loops);
    if (mer_ctrl_at_reset) apb.check(A_MER_CTRL, cfg.mer_ctrl, 32'hFFFF_FFFF, "MER_CTRL at reset");
    else wr(A_MER_CTRL, cfg.mer_ctrl);
  endtask

  task load_banked(dln_cfg cfg);
    wr(A_PILOT, cfg.reg_pilot());
    wr(A_CARRIERS, cfg.reg_carriers());
    wr(A_SPOFF, cfg.ksp);
    wr(A_CELLS, cfg.reg_cells());
    wr(A_TABLES, cfg.reg_tables());
    wr(A_PRBS, cfg.tab.prbs_taps | (cfg.tab.prbs_init << 16));
    wr(A_PN, cfg.pn_taps | (cfg.pn_init << 16));
    wr(A_LFSR_LEN, cfg.tab.prbs_len | (cfg.pn_len << 8));
    wr(A_BOOST01, cfg.boost_val[0] | (cfg.boost_val[1] << 16));
    wr(A_BOOST23, cfg.boost_val[2] | (cfg.boost_val[3] << 16));
    wr(A_CHEST, cfg.reg_chest());
    wr(A_FDI, cfg.nr | (int'(cfg.independent) << 4));
    wr(A_FDI_TAPS, cfg.taps_even | (cfg.taps_odd << 16));
    wr(A_PERM_E0, cfg.reg_perm(cfg.perm_even, 0));
    wr(A_PERM_E1, cfg.reg_perm(cfg.perm_even, 1));
    wr(A_PERM_O0, cfg.reg_perm(cfg.perm_odd, 0));
    wr(A_PERM_O1, cfg.reg_perm(cfg.perm_odd, 1));
  endtask

  task enable(bit on);
    apb.write(A_CTRL, int'(on));
  endtask
endclass

// INPUT DRIVER
// One sample per 7 cycles on average, bursts of up to 4 within the 64-cycle rule
class dln_driver;
  virtual dln_tb_if vif;
  dln_rng rng;
  int si[], sq[];
  int sent;
  real burst_prob;
  longint t0;
  longint sends[$];
  int bursts;
  int burst_end;
  longint plan[];  // cycle of each sample after t0, in place of the nominal timing

  function new(virtual dln_tb_if v, dln_rng r);
    vif = v;
    rng = r;
    sent = 0;
    burst_prob = 1.0 / 60;
    bursts = 0;
    burst_end = 0;
  endfunction

  function longint due(int k);
    return t0 + 7 * longint'(k);
  endfunction

  // Sample input rule: at most 9 samples in any 64 cycles, at most 4 in consecutive cycles
  static function bit rule_allows(longint history[$], longint c);
    int recent = 0;
    int run = 0;
    foreach (history[i]) if (history[i] >= c - 63 && history[i] < c) recent++;
    for (int i = history.size() - 1; i >= 0 && history[i] == c - 1 - run; i--) run++;
    return recent < 9 && run < 4;
  endfunction

  // Cycle in which the next sample is sent, from cycle from on, unless a burst starts at it. The rule
  // is that of run: due, not in a burst and allowed by the input rule.
  function longint next_send(longint from);
    longint c;
    if (plan.size() > 0) return (sent < plan.size()) ? t0 + plan[sent] : -1;
    c = (sent < burst_end) ? due(burst_end - 1) : due(sent);
    if (c < from) c = from;
    while (!rule_allows(sends, c)) c++;
    return c;
  endfunction

  task run();
    int decided = -1;
    longint ready_at;
    longint cyc;
    vif.in_valid = 0;
    vif.in_i = 0;
    vif.in_q = 0;
    @(negedge vif.clk);
    t0 = vif.cycle;
    while (sent < si.size()) begin
      cyc = vif.cycle;
      vif.in_valid = 0;
      if (plan.size() == 0 && decided != sent) begin
        decided = sent;
        if (burst_end <= sent && rng.uniform() < burst_prob && sent + 4 <= si.size()) begin
          burst_end = sent + 4;
          bursts++;
        end
      end
      if (plan.size() > 0) ready_at = t0 + plan[sent];
      else ready_at = (sent < burst_end) ? due(burst_end - 1) : due(sent);
      while (sends.size() > 0 && sends[0] < cyc - 63) void'(sends.pop_front());
      // A planned sample that breaks the rule is an error of the test, and it is held until the rule allows it.
      if (plan.size() > 0 && cyc == ready_at && !rule_allows(sends, cyc))
        tb_error($sformatf("input plan breaks the sample rule at sample %0d, cycle %0d", sent, cyc));
      if (cyc >= ready_at && rule_allows(sends, cyc)) begin
        vif.in_valid = 1;
        vif.in_i = si[sent][11:0];
        vif.in_q = sq[sent][11:0];
        sends.push_back(cyc);
        sent++;
      end
      @(negedge vif.clk);
    end
    vif.in_valid = 0;
  endtask
endclass

// OUTPUT SINK AND SCOREBOARD
class dln_sb;
  dln_tx tx;
  dln_driver drv;
  dln_sym cur;
  int q;
  bit in_sym;
  int last_seq;
  bit resync;
  bit lock_lost;  // tracking ended; the output resumes at a P2 symbol of a later frame
  bit accounting;
  int first_seq;
  // tolerances
  real tol_sigma, tol_model, tol_fixed, tol_csi;
  real csi_worst;  // largest CSI deviation as a part of its tolerance
  string csi_worst_at;
  // results
  longint cells;
  int symbols;
  int missing_syms, missing_cells;
  int opt_syms, opt_cells;
  int cell_errors, csi_errors, field_errors;
  int orphan_beats;
  int max_lag_symbols;  // output lag allowed, in symbol periods
  int max_lag_extra;  // and in samples, for sink stalls
  int sym_errors;  // wrong cells of the current symbol
  int bad_symbols;
  real sum_v2, sum_e_dut, sum_e_model, sum_e_dm;
  // per symbol, by sequence number: error sums and the input sample count at its tlast
  real sym_v2, sym_e_dut, sym_e_model, sym_e_dec;
  real done_v2[int], done_e_dut[int], done_e_model[int], done_e_dec[int];
  // the same sums over the cells whose |H|^2 is more than 25 dB under the symbol mean
  real sym_notch_v2, sym_notch_dut, sym_notch_dec;
  real done_notch_v2[int], done_notch_dut[int], done_notch_dec[int];
  int sym_notch_cells, done_notch_cells[int];
  int no_window;  // output symbols whose window the monitor did not see
  int done_sent[int];
  int done_bad[int];  // wrong cells of each suspect symbol output
  int suspect_good, suspect_bad, suspect_bad_syms;
  int sizes_seen[int];
  // a beat offered at a software reset may complete
  bit after_soft_reset;
  int soft_allow;
  string first_failure;
  // frames whose preamble ends tracking: the output resumes at a P2 symbol of a later frame, and the
  // symbols from that frame on until then are not drops
  int restart_frame[$];
  // several received symbols that the output may be share a symbol index (one symbol per frame with
  // drops): each output symbol is buffered whole and matched to the candidate its cells are nearest
  // Windows of a silent gap in TRACK match no symbol sent, and a frame start without a preamble still outputs
  // them. Such a symbol is taken whole when its first cell is output while the input count is within one of
  // these ranges and no window of the core covered a symbol sent with its index, and only its fields are
  // checked.
  int silent_from[$], silent_to[$];
  int silent_syms, silent_left, silent_idx;
  bit match_by_content;
  bit [31:0] held_data[$];
  bit [13:0] held_user[$];
  bit held_last[$];
  dln_sym forced;

  function new(dln_tx t, dln_driver d);
    tx = t;
    drv = d;
    last_seq = -1;
    resync = 1;
    lock_lost = 0;
    accounting = 1;
    first_seq = -1;
    in_sym = 0;
    tol_sigma = 6.0;
    tol_model = 3.0;
    tol_fixed = 0.1;
    // the estimate's error bound relative to the mean |H| (specification, Cell output)
    tol_csi = 0.076;
    csi_worst = 0.0;
    csi_worst_at = "";
    max_lag_symbols = 8;
    silent_syms = 0;
    silent_left = 0;
    max_lag_extra = 0;
    first_failure = "";
  endfunction

  function void note_failure(string msg);
    if (first_failure == "") first_failure = msg;
  endfunction

  // first frame of a restart between the last symbol output and the first cell of symbol index idx
  function int restart_between(int idx);
    int last_frame = (last_seq >= 0) ? tx.syms[last_seq].frame : -1;
    if (idx != 0) return -1;
    foreach (restart_frame[i])
      if (restart_frame[i] > last_frame && tx.frame_start[restart_frame[i]] <= drv.sent) return restart_frame[i];
    return -1;
  endfunction

  // candidate whose cells are nearest to the held beats; a partial group (cut by a reset) matches on its start
  function dln_sym nearest(int idx, int count, bit partial = 0);
    dln_sym best = null;
    real best_err = 0.0;
    foreach (tx.syms[i]) begin
      dln_sym s = tx.syms[i];
      real e = 0.0;
      if (s.l != idx || s.seq <= last_seq || s.end_rx > drv.sent) continue;
      if (partial ? (s.cd < count) : (s.cd != count)) continue;
      if (drv.sent - s.end_rx > max_lag_symbols * (s.cfg.n + s.cfg.g) + 2048 + max_lag_extra) continue;
      foreach (held_data[q]) begin
        e += ($signed(held_data[q][11:0]) / 512.0 - s.v_re[q]) ** 2;
        e += ($signed(held_data[q][23:12]) / 512.0 - s.v_im[q]) ** 2;
      end
      if (best == null || e < best_err) begin
        best = s;
        best_err = e;
      end
    end
    return best;
  endfunction

  // matching symbol of a first beat: the latest when resynchronizing, else the next one
  function dln_sym find(int idx);
    dln_sym best = null;
    if (forced != null) return forced;
    foreach (tx.syms[i]) begin
      dln_sym s = tx.syms[i];
      if (s.l != idx || s.seq <= last_seq || s.end_rx > drv.sent) continue;
      // a symbol received longer ago than the output can lag is never the one
      if (drv.sent - s.end_rx > max_lag_symbols * (s.cfg.n + s.cfg.g) + 2048 + max_lag_extra) continue;
      if (resync) best = s;
      else if (best == null) best = s;
    end
    return best;
  endfunction

  // a reset ends the current segment; the symbol in progress may stop
  function void restart(bit hard, bit cleared_optional = 1);
    // beats taken before the reset belong to the symbol it cut, so they are checked before the state changes
    if (held_data.size() > 0) check_held(1);
    if (hard) begin
      in_sym = 0;
      cur = null;
      // the counters start again from zero
      missing_syms = 0;
      missing_cells = 0;
      opt_syms = 0;
      opt_cells = 0;
    end else if (accounting && cleared_optional) begin
      // The symbols a software reset clears are no drops, but a received symbol not yet output, or the one
      // cut short, may have been dropped before it; cleared_optional lets each be counted.
      for (int s = last_seq + (in_sym ? 0 : 1); s < tx.syms.size(); s++) begin
        if (s < 0 || tx.syms[s].end_rx > drv.sent) continue;
        opt_syms++;
        opt_cells += tx.syms[s].cd_prog;
      end
    end
    resync = 1;
    after_soft_reset = !hard;
    soft_allow = 1;
  endfunction

  function void beat(bit [31:0] data, bit [13:0] user, bit last);
    if (match_by_content && forced == null) begin
      // the beat offered at a software reset continues the symbol checked at the reset
      if (after_soft_reset && !user[12] && held_data.size() == 0) begin
        beat_one(data, user, last);
        return;
      end
      held_data.push_back(data);
      held_user.push_back(user);
      held_last.push_back(last);
      if (!last) return;
      check_held(0);
      return;
    end
    beat_one(data, user, last);
  endfunction

  function bit silent_output();
    foreach (silent_from[i]) if (drv.sent >= silent_from[i] && drv.sent <= silent_to[i]) return 1;
    return 0;
  endfunction

  // While a gap's windows may be output, a symbol sent before the gap is taken only where it continues the
  // output, or starts it at a P2 symbol that a window of the core covered. A symbol sent after the gap is
  // always taken, so that one output against the rules is reported as such.
  function bit continues_before_gap(dln_sym s);
    bit sent_before = 0;
    if (s == null) return 0;
    foreach (silent_from[i]) if (drv.sent >= silent_from[i] && drv.sent <= silent_to[i] && s.start_tx < silent_from[i])
      sent_before = 1;
    if (!sent_before) return 1;
    if (!resync) return s.seq == last_seq + 1;
    return s.l == 0 && (!dln_decisions::present || s.dec_valid);
  endfunction

  // an output symbol is in progress, its held beats included
  function bit out_in_sym();
    return in_sym || held_data.size() > 0;
  endfunction

  // cells of the output symbol in progress, its held beats included
  function int out_cells();
    return (held_data.size() > 0) ? held_data.size() : q;
  endfunction

  function void check_held(bit partial);
    forced = held_user[0][12] ? nearest(held_user[0][11:0], held_data.size(), partial) : null;
    foreach (held_data[q]) beat_one(held_data[q], held_user[q], held_last[q]);
    forced = null;
    held_data.delete();
    held_user.delete();
    held_last.delete();
  endfunction

  function void beat_one(bit [31:0] data, bit [13:0] user, bit last);
    int idx = user[11:0];
    bit first = user[12];
    bit p2f = user[13];
    real yi, yq, er, ei, e2, me2, de2, tol, d2;
    real dr, di, dh2;
    int csi, csi_lo, csi_hi;
    real csi_real, csi_d, csi_t, csi_part;
    int restart_at;
    string where;

    if (after_soft_reset) begin
      if (first) begin
        after_soft_reset = 0;
        in_sym = 0;
      end else if (soft_allow > 0 && in_sym) begin
        // the beat offered at the reset may still complete
        soft_allow--;
      end else begin
        tb_error($sformatf("beat after software reset is not a first cell (tuser 0x%04x)", user), "field");
        note_failure($sformatf("beat tuser 0x%04x followed a software reset", user));
        field_errors++;
        return;
      end
    end

    // After a loss of lock the core skips the frames of the new acquisition,
    // so the first P2 symbol after it is matched like the start of the output.
    if (first && lock_lost && idx == 0 && restart_frame.size() == 0) begin
      lock_lost = 0;
      resync = 1;
    end

    if (silent_left > 0) begin
      silent_left--;
      if (first || idx != silent_idx || last != (silent_left == 0)) begin
        field_errors++;
        tb_error($sformatf("silent symbol index %0d: beat with tuser 0x%04x tlast %0d, %0d beats to go", silent_idx,
                           user, last, silent_left), "field");
        note_failure($sformatf("silent symbol index %0d: tuser 0x%04x tlast %0d with %0d beats to go", silent_idx,
                               user, last, silent_left));
        silent_left = 0;
      end
      if (!first) return;
    end

    if (first) begin
      if (in_sym) begin
        tb_error($sformatf("symbol seq %0d frame %0d l %0d cut short at cell %0d of %0d", cur.seq, cur.frame,
                           cur.l, q, cur.cd), "field");
        note_failure($sformatf("symbol frame %0d l %0d ended after %0d of %0d cells", cur.frame, cur.l, q, cur.cd));
        field_errors++;
      end
      restart_at = resync ? -1 : restart_between(idx);
      if (restart_at >= 0) resync = 1;
      cur = find(idx);
      if (silent_output() && !continues_before_gap(cur)) begin
        dln_cfg c = tx.frame_cfg[0];
        cur = null;
        silent_syms++;
        silent_idx = idx;
        silent_left = c.programmed_cells(idx < c.np2) - 1;
        in_sym = 0;
        $display("silent symbol index %0d output from input sample %0d, first cell (%0d, %0d) CSI %0d", idx, drv.sent,
                 $signed(data[11:0]), $signed(data[23:12]), data[31:24]);
        if (p2f != (idx < c.np2) || (last != (silent_left == 0))) begin
          field_errors++;
          tb_error($sformatf("silent symbol index %0d: first beat with P2 %0d tlast %0d", idx, p2f, last), "field");
        end
        return;
      end
      if (cur == null) begin
        tb_error($sformatf("first cell of symbol index %0d (P2 %0d) at input sample %0d matches no received symbol",
                           idx, p2f, drv.sent), "field");
        note_failure($sformatf("first cell with symbol index %0d at input sample %0d matches no symbol", idx, drv.sent));
        field_errors++;
        in_sym = 0;
        orphan_beats = last ? 0 : 1;
        return;
      end
      if (restart_at >= 0 && accounting) begin
        for (int s = last_seq + 1; s < cur.seq; s++) begin
          // symbols held behind the ending preamble are discarded, which is not a drop
          if (tx.syms[s].forbid || tx.syms[s].frame >= restart_at) continue;
          missing_syms++;
          missing_cells += tx.syms[s].cd_prog;
          if (missing_syms <= 10) $display("symbol frame %0d l %0d missing before the restart", tx.syms[s].frame, tx.syms[s].l);
        end
      end
      if (!resync && accounting) begin
        for (int s = last_seq + 1; s < cur.seq; s++) begin
          missing_syms++;
          missing_cells += tx.syms[s].cd_prog;
          if (missing_syms <= 10) $display("symbol frame %0d l %0d missing from the output", tx.syms[s].frame, tx.syms[s].l);
        end
      end
      if (resync && first_seq < 0) begin
        first_seq = cur.seq;
        for (int s = 0; s < cur.seq; s++) if (tx.syms[s].expect_drop) begin
          opt_syms++;
          opt_cells += tx.syms[s].cd_prog;
        end
      end
      if (resync && cur.l != 0) begin
        tb_error($sformatf("output starts with symbol index %0d, not with the first P2 symbol", cur.l), "field");
        note_failure($sformatf("output started with frame %0d l %0d instead of l 0", cur.frame, cur.l));
        field_errors++;
      end
      resync = 0;
      last_seq = cur.seq;
      in_sym = 1;
      q = 0;
      sym_errors = 0;
      sym_v2 = 0.0;
      sym_e_dut = 0.0;
      sym_e_model = 0.0;
      sym_e_dec = 0.0;
      sym_notch_v2 = 0.0;
      sym_notch_dut = 0.0;
      sym_notch_dec = 0.0;
      sym_notch_cells = 0;
      if (dln_decisions::present && !cur.dec_valid && !cur.suspect) begin
        no_window++;
        tb_error_limited($sformatf("symbol frame %0d l %0d is output, but no window of the core matched it",
                                   cur.frame, cur.l), no_window <= 5, "window");
        note_failure($sformatf("symbol frame %0d l %0d has no window of the core", cur.frame, cur.l));
      end
      if (cur.forbid) begin
        tb_error($sformatf("symbol frame %0d l %0d follows the preamble that ended tracking and is output",
                           cur.frame, cur.l), "field");
        note_failure($sformatf("symbol frame %0d l %0d after the tracking-ending preamble was output", cur.frame, cur.l));
        field_errors++;
      end
      if (cur.expect_drop) begin
        tb_error($sformatf("symbol frame %0d l %0d has %0d data cells against %0d programmed and is output",
                           cur.frame, cur.l, cur.cd, cur.cd_prog), "field");
        note_failure($sformatf("count-mismatch symbol frame %0d l %0d was output", cur.frame, cur.l));
        field_errors++;
      end
    end else if (!in_sym) begin
      // the rest of an unmatched symbol is counted, and reported once at its tlast
      if (orphan_beats > 0) begin
        orphan_beats++;
        field_errors++;
        tb_count_error("field");
        if (last) begin
          $display("ERROR [field]: the unmatched symbol had %0d beats", orphan_beats);
          orphan_beats = 0;
        end
        return;
      end
      tb_error($sformatf("beat outside a symbol (tuser 0x%04x)", user), "field");
      field_errors++;
      return;
    end

    where = $sformatf("frame %0d l %0d q %0d", cur.frame, cur.l, q);
    if (q < cur.cd) where = {where, $sformatf(" (carrier %0d)", cur.dpos[cur.h[q]])};
    if (q >= cur.cd) begin
      tb_error($sformatf("%s: more cells than the symbol's %0d", where, cur.cd), "field");
      field_errors++;
      in_sym = 0;
      return;
    end
    if (idx != cur.l || p2f != cur.p2 || first != (q == 0) || last != (q == cur.cd - 1)) begin
      field_errors++;
      tb_error($sformatf("%s: tuser index %0d P2 %0d first %0d tlast %0d, expected %0d %0d %0d %0d", where,
                         idx, p2f, first, last, cur.l, cur.p2, q == 0, q == cur.cd - 1), "field");
      note_failure($sformatf("%s: tuser index %0d P2 %0d first %0d tlast %0d, expected %0d %0d %0d %0d", where,
                             idx, p2f, first, last, cur.l, cur.p2, q == 0, q == cur.cd - 1));
    end

    // cell value
    yi = $signed(data[11:0]) / 512.0;
    yq = $signed(data[23:12]) / 512.0;
    csi = data[31:24];
    er = yi - cur.v_re[q];
    ei = yq - cur.v_im[q];
    e2 = er * er + ei * ei;
    // The bounds take the reference receiver on the core's window and words; the MER of requirement 3(b)
    // takes it on the true timing and offsets.
    me2 = (cur.m_re[q] - cur.v_re[q]) ** 2 + (cur.m_im[q] - cur.v_im[q]) ** 2;
    dr = cur.dec_valid ? cur.d_re[q] : cur.m_re[q];
    di = cur.dec_valid ? cur.d_im[q] : cur.m_im[q];
    dh2 = cur.dec_valid ? cur.d_h2[q] : cur.h2[q];
    de2 = (dr - cur.v_re[q]) ** 2 + (di - cur.v_im[q]) ** 2;
    d2 = (yi - dr) ** 2 + (yq - di) ** 2;
    tol = tol_sigma * $sqrt(cur.sig2[q]) + tol_model * $sqrt(de2) + tol_fixed;
    sym_v2 += cur.v_re[q] ** 2 + cur.v_im[q] ** 2;
    sym_e_dut += e2;
    sym_e_model += me2;
    sym_e_dec += de2;
    if (dh2 / (2.0 ** cur.cfg.csi_shift) < cur.cfg.csi_mean * NOTCH_RATIO) begin
      sym_notch_v2 += cur.v_re[q] ** 2 + cur.v_im[q] ** 2;
      sym_notch_dut += e2;
      sym_notch_dec += de2;
      sym_notch_cells++;
    end
    if (cur.suspect) begin
      // good only against the noise alone, never by the reference receiver's own error
      if ($sqrt(e2) > tol_sigma * $sqrt(cur.sig2[q]) + tol_fixed) begin
        suspect_bad++;
        sym_errors++;
      end else suspect_good++;
      q++;
      if (last || q == cur.cd) begin
        if (sym_errors > 0) suspect_bad_syms++;
        if (q == cur.cd) symbols++;
        done_sent[cur.seq] = drv.sent;
        done_bad[cur.seq] = sym_errors;
        in_sym = 0;
      end
      return;
    end
    sum_v2 += cur.v_re[q] ** 2 + cur.v_im[q] ** 2;
    sum_e_dut += e2;
    sum_e_model += me2;
    sum_e_dm += d2;
    cells++;
    n_checks++;
    if ($sqrt(e2) > tol) begin
      cell_errors++;
      sym_errors++;
      tb_error_limited($sformatf("%s: cell (%0.4f, %0.4f), expected (%0.4f, %0.4f), reference receiver (%0.4f, %0.4f), tolerance %0.3f",
                         where, yi, yq, cur.v_re[q], cur.v_im[q], dr, di, tol), cell_errors <= 10, "cell");
      note_failure($sformatf("%s: cell (%0.4f, %0.4f), expected (%0.4f, %0.4f), tolerance %0.3f", where, yi,
                             yq, cur.v_re[q], cur.v_im[q], tol));
    end

    // channel-state weight against the reference receiver's estimate
    // |H|^2 moves by at most 2 d sqrt(C) + d^2 in CSI units for an error of d in sqrt-CSI units
    csi_real = dh2 / (2.0 ** cur.cfg.csi_shift);
    csi_d = tol_csi * $sqrt(cur.cfg.csi_mean);
    csi_t = 2.0 * csi_d * $sqrt(csi_real) + csi_d * csi_d;
    csi_lo = (csi_real - csi_t >= 255.0) ? 255 : (csi_real - csi_t < 0.0) ? 0 : int'($floor(csi_real - csi_t));
    csi_hi = (csi_real + csi_t >= 255.0) ? 255 : int'($floor(csi_real + csi_t));
    csi_part = (csi_real >= 255.0 && csi == 255) ? 0.0 : rabs(csi - $floor(csi_real)) / (csi_t + 1.0);
    if (csi_part > csi_worst) begin
      csi_worst = csi_part;
      csi_worst_at = $sformatf("%s: CSI %0d, %0.2f from the reference estimate, allowed %0d to %0d", where, csi,
                               csi_real, csi_lo, csi_hi);
    end
    if (csi < csi_lo || csi > csi_hi) begin
      csi_errors++;
      tb_error_limited($sformatf("%s: CSI %0d, %0.2f from the reference estimate, allowed %0d to %0d", where, csi,
                                 csi_real, csi_lo, csi_hi), csi_errors <= 5, "csi");
      note_failure($sformatf("%s: CSI %0d, expected %0d to %0d", where, csi, csi_lo, csi_hi));
    end

    q++;
    if ((last || q == cur.cd) && sym_errors > 0) begin
      bad_symbols++;
      if (bad_symbols <= 12)
        $display("symbol frame %0d l %0d (%0d-point): %0d of %0d cells wrong", cur.frame, cur.l, cur.cfg.n, sym_errors,
                 cur.cd);
    end
    if (last || q == cur.cd) begin
      if (q == cur.cd) begin
        symbols++;
        sizes_seen[cur.cfg.n]++;
        done_v2[cur.seq] = sym_v2;
        done_e_dut[cur.seq] = sym_e_dut;
        done_e_model[cur.seq] = sym_e_model;
        if (cur.dec_valid) begin
          done_e_dec[cur.seq] = sym_e_dec;
          done_notch_v2[cur.seq] = sym_notch_v2;
          done_notch_dut[cur.seq] = sym_notch_dut;
          done_notch_dec[cur.seq] = sym_notch_dec;
          done_notch_cells[cur.seq] = sym_notch_cells;
        end
        done_sent[cur.seq] = drv.sent;
      end else note_failure($sformatf("%s: tlast before the last cell", where));
      in_sym = 0;
    end
  endfunction

  // symbols after the last output one: received ones count as dropped unless optional
  function void close();
    if (!accounting || first_seq < 0) return;
    for (int s = last_seq + 1; s < tx.syms.size(); s++) begin
      if (tx.syms[s].end_rx > drv.sent || tx.syms[s].forbid) continue;
      if (tx.syms[s].tail) begin
        opt_syms++;
        opt_cells += tx.syms[s].cd_prog;
      end else begin
        missing_syms++;
        missing_cells += tx.syms[s].cd_prog;
        if (missing_syms <= 10) $display("symbol frame %0d l %0d missing at the end", tx.syms[s].frame, tx.syms[s].l);
      end
    end
  endfunction

  function real mer(real e);
    return (e <= 0.0) ? 999.0 : 10.0 * $log10(sum_v2 / e);
  endfunction
endclass

class dln_sink;
  virtual dln_tb_if vif;
  dln_rng rng;
  dln_sb sb;
  int mode;  // 0 ready, 1 random, 2 random with stalls, 3 long stalls for drops
  real p_ready;
  int stall_left;
  int stall_min, stall_max;  // mode 2, cycles
  real stall_rate;  // mode 2, stalls per cycle
  int stall_cycles;  // mode 3
  int stall_gap;
  int stall_count;
  int stalls_done;
  longint next_stall;
  bit prev_pending;
  bit [31:0] prev_data;
  bit [13:0] prev_user;
  bit prev_last;
  longint last_beat_cycle;
  bit suspend;  // while rst_n is low
  bit hold;  // tready low while a test sets it
  int tlast_taken;  // since the last rst_n, for CNT_SYM_OUT

  function new(virtual dln_tb_if v, dln_rng r, dln_sb s);
    vif = v;
    rng = r;
    sb = s;
    mode = 0;
    p_ready = 0.75;
    stall_left = 0;
    stall_min = 100;
    stall_max = 1500;
    stall_rate = 1.0 / 4000;
    stalls_done = 0;
    prev_pending = 0;
    last_beat_cycle = 0;
    suspend = 0;
    hold = 0;
  endfunction

  function bit next_ready();
    if (hold) return 0;
    case (mode)
      0: return 1;
      1: return rng.uniform() < p_ready;
      2: begin
        if (stall_left > 0) begin
          stall_left--;
          return 0;
        end
        if (rng.uniform() < stall_rate) stall_left = rng.range(stall_min, stall_max);
        return rng.uniform() < p_ready;
      end
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          return 0;
        end
        if (stalls_done < stall_count && sb.symbols >= 2 && vif.cycle >= next_stall) begin
          stall_left = stall_cycles - 1;
          stalls_done++;
          next_stall = vif.cycle + stall_cycles + stall_gap;
          return 0;
        end
        return rng.uniform() < 0.9;
      end
    endcase
  endfunction

  task run();
    bit taken;
    vif.tready = 0;
    forever begin
      @(negedge vif.clk);
      vif.tready = suspend ? 1'b0 : next_ready();
      #4;
      if (suspend || vif.rst_n !== 1'b1) begin
        prev_pending = 0;
        continue;
      end
      // a beat once offered stays unchanged until taken
      if (prev_pending) begin
        if (vif.tvalid !== 1'b1 || vif.tdata !== prev_data || vif.tuser !== prev_user || vif.tlast !== prev_last) begin
          tb_error($sformatf("AXI4-Stream beat changed or withdrawn before it was taken (cycle %0d)", vif.cycle), "stream");
          sb.note_failure($sformatf("AXI4-Stream beat 0x%08x changed before it was taken at cycle %0d", prev_data, vif.cycle));
        end
      end
      if (vif.tvalid === 1'b1) begin
        if ($isunknown({vif.tdata, vif.tuser, vif.tlast})) tb_error("AXI4-Stream beat has unknown bits", "stream");
        taken = (vif.tready === 1'b1);
        prev_pending = !taken;
        prev_data = vif.tdata;
        prev_user = vif.tuser;
        prev_last = vif.tlast;
        if (taken) begin
          last_beat_cycle = vif.cycle;
          if (vif.tlast === 1'b1) tlast_taken++;
          sb.beat(vif.tdata, vif.tuser, vif.tlast);
        end
      end else prev_pending = 0;
    end
  endtask
endclass

// ACQUISITION RATE RULE
localparam real RATE_SPAN_MIN = 262144.0;  // samples
localparam real RATE_JITTER = 2.0;  // samples of span, flat channel
localparam real RATE_JITTER_LONG = 10.0;  // one start up to 9 samples late on the echo, the other on the first path
localparam real RATE_JITTER_TWELVE = 8.0;  // two starts of up to 4 samples each
localparam real RATE_DRIFT_MIN = 12.0;  // smallest drift of a nonzero estimate
localparam int DECODE_END_MIN = 1566;  // parts C and A
// Detection is armed about 3,072 samples after a reset or a change of PRE_LEN, and a preamble already
// under way then may be missed.
localparam int PRE_ARM_SAMPLES = 3072 + 2048;

// STATE MONITOR
// Polls STATE and checks that parameters are adopted only in the controller's order
class dln_monitor;
  dln_sb sb;
  dln_apb apb;
  dln_tx tx;
  dln_driver drv;
  int frame_rx_start[$];
  int prev_state;
  int prev_known;
  int prev_lg;
  bit prev_lock;
  bit enabled;
  bit paused;
  int period;
  string history;
  bit reported[string];
  int unsigned last_pre_index;
  int index_base;  // input sample at which the core was enabled
  // The sample index counts front-end output samples, so a rate word turns it away from the input count.
  real fe_lag;  // input samples less front-end samples since index_base
  int fe_sent;  // input count at the last RATE_WORD reading
  int unsigned fe_rate;
  bit index_valid;
  int preambles_decoded;
  dln_cfg base;
  bit words_on_track;
  bit rate_on_track;  // the sample-clock estimate is checked too
  int track_start_sent[$], track_end_sent[$];  // input sample counts at which TRACK was seen to start and end
  int pre_error[$];  // each decoded preamble's index less the nearest preamble sent
  int pre_pos[$];  // input sample of each decoded preamble's start
  int burst_start[$];  // input samples of preamble-like bursts that a test adds to the channel
  int state_seq[$];  // every STATE.STATE value seen, in order, each change once
  virtual dln_tb_if vif;
  // entries into and exits from TRACK, each between the input samples of two polls
  int track_in_lo[$], track_in_hi[$], track_out_lo[$], track_out_hi[$];
  // entries into FRAME and SYNC, the adoptions of the guard and of the symbol count, likewise
  int frame_in_lo[$], frame_in_hi[$], sync_in_lo[$], sync_in_hi[$];
  int frame_in_guard[$];  // guard entry read at each entry into FRAME
  bit in_track;
  int poll_sent;
  // acquisition rate estimate: input samples of the last restart of acquisition, from which detection is
  // surely armed, and of the polls around the first size adoption after it and the last rise of STATE.LOCK
  int acq_lo, acq_hi, armed_at;
  int guard_lo, guard_hi;
  bit guard_seen;
  int lock_lo, lock_hi;
  int unsigned acq_word;  // RATE_WORD in acquisition, to which the estimate is added
  bit estimate_zero;  // the estimate at the last start of TRACK was 0, where the rule allows it
  int tracks_seen;  // starts of TRACK at which the estimate was read

  function new(virtual dln_tb_if v, dln_apb a, dln_tx t, dln_driver d);
    vif = v;
    apb = a;
    tx = t;
    drv = d;
    prev_state = 0;
    prev_known = 0;
    enabled = 1;
    paused = 0;
    period = 512;
    void'($value$plusargs("POLL=%d", period));
    history = "";
  endfunction

  // a frame's format counts as seen once its preamble has been sent
  function bit seen(int lg, int gi, int nsym, bit [2:0] known);
    foreach (tx.frame_cfg[f]) begin
      dln_cfg c = tx.frame_cfg[f];
      if (frame_rx_start[f] > drv.sent) continue;
      if (known[0] && c.fft_log2 != lg) continue;
      if (known[1] && c.gi_entry() != gi) continue;
      if (known[2] && c.nsym != nsym) continue;
      return 1;
    end
    return 0;
  endfunction

  // each distinct finding once
  function void check_once(bit ok, string msg, string id = "state");
    n_checks++;
    if (ok || reported.exists(msg)) return;
    reported[msg] = 1;
    tb_error($sformatf("cycle %0d: %s", vif.cycle, msg), id);
  endfunction

  function void note(int unsigned v);
    int st = v[2:0];
    bit lock = v[4];
    int lg = v[11:8];
    int gi = v[14:12];
    bit [2:0] known = v[17:15];
    int nsym = v[31:20];
    bit ok;
    int last_poll = poll_sent;
    if ((prev_state == ST_OFFSET || prev_state == ST_TRACK) && st != ST_OFFSET && st != ST_TRACK)
      acq_restart(last_poll, drv.sent, last_poll);
    else if (known[0] && prev_known[0] && lg != prev_lg) acq_restart(last_poll, drv.sent, last_poll);
    if (st >= ST_GUARD && prev_state <= ST_SEARCH && !guard_seen) begin
      guard_lo = last_poll;
      guard_hi = drv.sent;
      guard_seen = 1;
    end
    if (lock && !prev_lock) begin
      lock_lo = last_poll;
      lock_hi = drv.sent;
    end
    if (st == ST_TRACK && !in_track) begin
      track_in_lo.push_back(poll_sent);
      track_in_hi.push_back(drv.sent);
      in_track = 1;
    end
    if (st == ST_FRAME && prev_state != ST_FRAME) begin
      frame_in_lo.push_back(poll_sent);
      frame_in_hi.push_back(drv.sent);
      frame_in_guard.push_back(gi);
    end
    if (st == ST_SYNC && prev_state != ST_SYNC) begin
      sync_in_lo.push_back(poll_sent);
      sync_in_hi.push_back(drv.sent);
    end
    if (st != ST_TRACK && in_track) begin
      track_out_lo.push_back(poll_sent);
      track_out_hi.push_back(drv.sent);
      in_track = 0;
    end
    poll_sent = drv.sent;
    if (st != prev_state) begin
      history = {history, $sformatf(" %0d@%0d", st, vif.cycle)};
      state_seq.push_back(st);
      if ((prev_state == ST_OFFSET || prev_state == ST_TRACK) && st == ST_GUARD && sb != null)
        sb.lock_lost = 1;
      ok = 0;
      if (st == ST_IDLE || st == ST_SEARCH || st == ST_GUARD) ok = 1;
      if (st == prev_state + 1 && prev_state >= ST_SEARCH) ok = 1;
      if (prev_state == ST_SYNC && st == ST_TRACK) ok = 1;
      if (st == ST_GUARD && prev_state == ST_IDLE) ok = 0;
      check_once(ok, $sformatf("STATE went from %0d to %0d", prev_state, st));
    end
    case (st)
      ST_IDLE, ST_SEARCH: ok = (known == 3'b000);
      ST_GUARD: ok = (known == 3'b001);
      ST_FRAME: ok = (known == 3'b011);
      default: ok = (known == 3'b111);
    endcase
    check_once(ok, $sformatf("STATE %0d with KNOWN %03b", st, known));
    check_once(lock == (st == ST_OFFSET || st == ST_TRACK), $sformatf("STATE %0d with LOCK %0d", st, lock));
    if (known != 0)
      check_once(seen(lg, gi, nsym, known), $sformatf(
               "adopted size 2^%0d guard entry %0d count %0d (known %03b) matches no frame sent", lg, gi, nsym, known));
    if (known[0] && !prev_known[0] && st != ST_GUARD) check_once(0, "size adopted outside GUARD");
    if (st == ST_TRACK && prev_state != ST_TRACK) track_start_sent.push_back(drv.sent);
    if (st != ST_TRACK && prev_state == ST_TRACK) track_end_sent.push_back(drv.sent);
    prev_state = st;
    prev_known = known;
    prev_lg = lg;
    prev_lock = lock;
  endfunction

  // a reset ends TRACK at a known input sample
  function void track_break(int at);
    if (in_track) begin
      track_out_lo.push_back(at);
      track_out_hi.push_back(at);
      in_track = 0;
    end
    poll_sent = at;
    prev_lock = 0;
    acq_restart(at, at, at + PRE_ARM_SAMPLES);
  endfunction

  // acquisition restarts between input samples lo and hi, and every preamble that starts from armed on is detected
  function void acq_restart(int lo, int hi, int armed);
    acq_lo = lo;
    acq_hi = hi;
    armed_at = armed;
    guard_seen = 0;
  endfunction

  // a decoded preamble's index against the preambles sent
  function void note_preamble(int unsigned idx);
    int best = 1 << 30;
    int pos = int'(idx) + index_base + int'(fe_lag);
    foreach (frame_rx_start[f]) begin
      int d = pos - frame_rx_start[f];
      if ((d < 0 ? -d : d) < (best < 0 ? -best : best)) best = d;
    end
    foreach (burst_start[b]) begin
      int d = pos - burst_start[b];
      if ((d < 0 ? -d : d) < (best < 0 ? -best : best)) best = d;
    end
    preambles_decoded++;
    pre_pos.push_back(pos);
    if (index_valid) pre_error.push_back(best);
    $display("cycle %0d: preamble decoded, PRE_INDEX %0d (input sample %0d), %0d samples from the nearest preamble sent",
             vif.cycle, idx, pos, best);
    if (index_valid)
      check_once(best >= -32 && best <= 32, $sformatf("PRE_INDEX %0d is %0d samples from every preamble sent", idx, best));
  endfunction

  // front-end samples between two RATE_WORD readings, at the rate read first
  function void fe_advance(int unsigned rate);
    real r = $signed(fe_rate) / 4294967296.0;
    fe_lag += (drv.sent - fe_sent) * r / (1.0 + r);
    fe_sent = drv.sent;
    fe_rate = rate;
  endfunction

  function void fe_restart();
    fe_lag = 0.0;
    fe_sent = drv.sent;
    fe_rate = 0;
  endfunction

  // The rule's increment of RATE_WORD for the preamble starts of frames f0 and f1, with the span off by
  // jitter samples, and 0 wherever the rule gives 0. The span counts front-end samples, which the word
  // held in acquisition turns away from the input count.
  function int rule_estimate(int f0, int f1, real jitter);
    real clock = 1.0 + base.ppm_tenths * 1e-7;
    real word = $signed(acq_word) / 4294967296.0;
    real frame_len = tx.frame_cfg[f1].l_frame;
    real span, frames, drift, value;
    if (f1 <= f0) return 0;
    span = (tx.frame_start[f1] - tx.frame_start[f0]) * clock / (1.0 + word) + jitter;
    frames = $floor((span + $floor(frame_len / 2.0)) / frame_len);
    drift = span - frames * frame_len;
    if (span < RATE_SPAN_MIN || frames == 0.0 || frames > 255.0 || rabs(drift) >= 65536.0 || rabs(drift) < RATE_DRIFT_MIN) return 0;
    value = $floor(rabs(drift) * 4294967296.0 / span);
    if (value >= 524288.0) return 0;
    return (drift < 0.0) ? -int'(value) : int'(value);
  endfunction

  // Outcomes of the rule for frames f0 and f1 over every span error from -jitter to +jitter. The error moves
  // the span and the drift together, and the estimate is monotonic in it wherever it is nonzero, so each sign's
  // range is bounded by the ends of the error range and by the errors at which the drift crosses the floor of
  // RATE_DRIFT_MIN samples; a fine sweep adds the span floor, the drift and estimate ceilings and a change of K.
  function void rule_range(int f0, int f1, real jitter, output bit may_zero, output int pos_lo, output int pos_hi,
                           output int neg_lo, output int neg_hi);
    real clock = 1.0 + base.ppm_tenths * 1e-7;
    real word = $signed(acq_word) / 4294967296.0;
    real frame_len = tx.frame_cfg[f1].l_frame;
    real span = (tx.frame_start[f1] - tx.frame_start[f0]) * clock / (1.0 + word);
    real drift = span - $floor((span + $floor(frame_len / 2.0)) / frame_len) * frame_len;
    real errors[$];
    may_zero = 0;
    pos_lo = 1 << 30;
    pos_hi = 0;
    neg_lo = 0;
    neg_hi = -(1 << 30);
    for (int i = 0; i <= 64; i++) errors.push_back(-jitter + 2.0 * jitter * i / 64.0);
    // just past the floor, so that rounding leaves the drift at the floor
    if (rabs(RATE_DRIFT_MIN - drift) < jitter) errors.push_back(RATE_DRIFT_MIN - drift + 1e-7);
    if (rabs(-RATE_DRIFT_MIN - drift) < jitter) errors.push_back(-RATE_DRIFT_MIN - drift - 1e-7);
    foreach (errors[i]) begin
      int v = rule_estimate(f0, f1, errors[i]);
      if (v == 0) may_zero = 1;
      else if (v > 0) begin
        if (v < pos_lo) pos_lo = v;
        if (v > pos_hi) pos_hi = v;
      end else begin
        if (v < neg_lo) neg_lo = v;
        if (v > neg_hi) neg_hi = v;
      end
    end
  endfunction

  // latest input sample after a preamble's start at which its decode ends, from the hold window of its size
  function int decode_end_max(int f);
    int lg = tx.frame_cfg[f].fft_log2;
    return (lg <= 13) ? 4400 : (lg == 14) ? 5600 : 11000;
  endfunction

  // Outcomes of the rule at the last rise of STATE.LOCK, as RATE_WORD less the word held in acquisition.
  // Every preamble that starts once detection is armed decodes strongly at the SNR of these tests, so the
  // anchor is the first preamble whose decode can end after the restart, and the end the last one whose
  // decode ends before LOCK rises. A decode ends between DECODE_END_MIN and decode_end_max() samples after
  // its preamble starts. In SEARCH the first accepted decode adopts the size, so the polls around the
  // entry into GUARD bound the anchor both ways. Where the polls leave either preamble open, every pair is
  // allowed, each with the stated jitter of the span either way, so an estimate may be 0 or nonzero, or
  // nonzero from either span.
  function void rate_outcomes(output bit may_zero, output int lo[$], output int hi[$]);
    int first0 = -1, last0 = -1, first1 = -1, last1 = -1, adopted = -1;
    real jitter = (base.channel == CH_TWELVE) ? RATE_JITTER_TWELVE :
        (base.channel == CH_LONG_ECHO) ? RATE_JITTER_LONG : RATE_JITTER;
    may_zero = 0;
    lo.delete();
    hi.delete();
    foreach (frame_rx_start[f]) begin
      int p = frame_rx_start[f];
      if (first0 < 0 && p + decode_end_max(f) >= acq_lo && !(guard_seen && p + decode_end_max(f) < guard_lo))
        first0 = f;
      if (last0 < 0 && p >= armed_at && p + DECODE_END_MIN > acq_hi) last0 = f;
      if (guard_seen && p + DECODE_END_MIN <= guard_hi) adopted = f;
      if (p + DECODE_END_MIN < lock_hi) last1 = f;
      if (p + decode_end_max(f) <= lock_lo) first1 = f;
    end
    // the decode that adopted the size is the anchor or follows it
    if (adopted >= 0 && (last0 < 0 || adopted < last0)) last0 = adopted;
    // no preamble certainly decoded: the anchor may be missing
    if (first0 < 0 || last1 < first0 || last0 < 0 || first1 < first0) may_zero = 1;
    if (first0 < 0 || last1 < 0) return;
    if (last0 < 0 || last0 > last1) last0 = last1;
    if (first1 < first0) first1 = first0;
    for (int f0 = first0; f0 <= last0; f0++)
      for (int f1 = first1; f1 <= last1; f1++) begin
        bit zero;
        int pos_lo, pos_hi, neg_lo, neg_hi;
        rule_range(f0, f1, jitter, zero, pos_lo, pos_hi, neg_lo, neg_hi);
        if (zero) may_zero = 1;
        if (pos_lo <= pos_hi) begin
          lo.push_back(pos_lo);
          hi.push_back(pos_hi);
        end
        if (neg_lo <= neg_hi) begin
          lo.push_back(neg_lo);
          hi.push_back(neg_hi);
        end
      end
    $display("cycle %0d: rate rule: anchor frame %0d to %0d, end frame %0d to %0d (restart at input %0d to %0d, armed %0d, LOCK at %0d to %0d)",
             vif.cycle, first0, last0, first1, last1, acq_lo, acq_hi, armed_at, lock_lo, lock_hi);
  endfunction

  // RATE_WORD at the start of TRACK against the rule; with the check off the outcome still decides whether
  // the estimate was 0
  task check_rate(int unsigned rate, int st);
    bit may_zero, ok;
    int lo[$], hi[$];
    int step = $signed(rate) - $signed(acq_word);
    string allowed = "";
    rate_outcomes(may_zero, lo, hi);
    ok = (step == 0 && may_zero);
    foreach (lo[i]) begin
      if (step >= lo[i] && step <= hi[i]) ok = 1;
      allowed = {allowed, $sformatf(" %0d..%0d (%0.2f..%0.2f ppm)", lo[i], hi[i], lo[i] / 4294.967296, hi[i] / 4294.967296)};
    end
    if (may_zero) allowed = {allowed, " 0"};
    $display("cycle %0d: RATE_WORD %0d, %0d from the word in acquisition, the rule allows%s", vif.cycle, $signed(rate),
             step, allowed);
    estimate_zero = (step == 0 && may_zero);
    tracks_seen++;
    if (rate_on_track && words_on_track)
      check_once(ok, $sformatf("RATE_WORD %0d at STATE %0d, %0d from the word in acquisition, where the rule allows%s",
                               $signed(rate), st, step, allowed), "words");
  endtask

  // offset words once tracking starts, against the channel
  task check_words(int st);
    int unsigned freq, rate;
    real carrier_word = 4294967296.0 / base.n;
    real exp_freq = (base.cfo_int + base.cfo_frac_milli / 1000.0) * carrier_word;
    real exp_rate = base.ppm_tenths / 10.0 * 4294.967296;
    apb.read(A_FREQ_WORD, freq);
    apb.read(A_RATE_WORD, rate);
    $display("cycle %0d: STATE %0d, FREQ_WORD %0d (%0.3f carriers off the channel), RATE_WORD %0d (%0.2f ppm off)", vif.cycle,
             st, $signed(freq), ($signed(freq) - exp_freq) / carrier_word, $signed(rate), ($signed(rate) - exp_rate) / 4294.967296);
    if (words_on_track)
      check_once(rabs($signed(freq) - exp_freq) < 0.1 * carrier_word, $sformatf(
                 "FREQ_WORD %0d at STATE %0d, channel offset %0.0f", $signed(freq), st, exp_freq), "words");
    check_rate(rate, st);
  endtask

  task run();
    int unsigned v, idx, rate;
    int state_before;
    forever begin
      repeat (period) @(negedge vif.clk);
      if (!enabled || paused || apb.in_reset) continue;
      apb.read(A_STATE, v);
      state_before = prev_state;
      if (!paused && !apb.in_reset) note(v);
      if (v[2:0] != state_before && v[2:0] == ST_TRACK) check_words(v[2:0]);
      if (v[2:0] != state_before && v[2:0] >= ST_SEARCH && v[2:0] < ST_SYNC) apb.read(A_RATE_WORD, acq_word);
      if (base != null && base.ppm_tenths != 0 && (v[2:0] >= ST_SYNC || fe_rate != 0) && !paused && !apb.in_reset) begin
        apb.read(A_RATE_WORD, rate);
        fe_advance(rate);
      end
      if (!enabled || paused || apb.in_reset) continue;
      apb.read(A_PRE_INDEX, idx);
      if (!paused && !apb.in_reset && idx != last_pre_index) note_preamble(idx);
      last_pre_index = idx;
    end
  endtask
endclass

// ENVIRONMENT
// Builds the streams of a test plan, runs the components and makes the final checks
class dln_env;
  virtual dln_tb_if vif;
  int seed;
  int build_log2;
  dln_rng rng;
  dln_tx tx;
  dln_channel ch;
  dln_rx rx;
  dln_apb apb;
  dln_fw fw;
  dln_driver drv;
  dln_sink sink;
  dln_sb sb;
  dln_monitor mon;
  dln_tables tab;
  dln_cfg base;
  real ref_re[], ref_im[];
  bit ref_from_input;  // reference input from the core's 12-bit input, offsets removed
  bit cp_wide;  // continual pilots over the widest band of the plan, not the narrowest
  real lvl;
  int clipped;
  longint max_cycles;
  int min_cells;
  bit allow_drops, expect_drops;
  int lock_lost_min, lock_lost_max;
  int decode_err_min, decode_err_max;
  int mismatch_min, mismatch_max;
  int weak_min, weak_max;
  int busy_min, busy_max;
  int stats_from;  // input sample from which the counters count, the last rst_n
  int first_after;  // input sample in the first cycle after the last write_first
  // symbols whose tlast may have entered the output buffer that a software reset cleared; whether
  // CNT_SYM_OUT counted them is left open
  int sym_out_slack;
  bit pre_absent[int];  // frames sent without their preamble
  int phantom_start[$];  // frame starts that the core expects in a silent gap, input samples
  int pre_miss_extra;  // frame starts whose preamble may go undetected at a low SNR, on top of CNT_PRE_MISS's range
  int silent_lo[$], silent_hi[$];  // stretches of the transmitted stream sent as zeros, noise included
  real mer_margin;
  bit check_words;
  bit check_out_start;  // the output starts where the warm frames after the first TRACK end, unless drops are allowed
  int rate_from;  // input sample from which the final RATE_WORD check holds
  int unsigned irq_enable;
  int unsigned cfg_err_allow;  // CFG_ERR causes that a test expects
  bit done;

  function new(virtual dln_tb_if v, int s, int lg);
    vif = v;
    seed = s;
    build_log2 = lg;
    rng = new(s);
    tx = new(rng);
    ch = new(rng);
    rx = new;
    apb = new(v);
    fw = new(apb);
    drv = new(v, rng);
    sb = new(tx, drv);
    sink = new(v, rng, sb);
    mon = new(v, apb, tx, drv);
    mon.sb = sb;
    min_cells = 2000;
    allow_drops = 0;
    expect_drops = 0;
    lock_lost_min = 0;
    lock_lost_max = 0;
    decode_err_min = 0;
    decode_err_max = 0;
    mismatch_min = 0;
    mismatch_max = 0;
    weak_min = 0;
    weak_max = 0;
    busy_min = 0;
    busy_max = 0;
    pre_miss_extra = 0;
    stats_from = 0;
    sym_out_slack = 0;
    mer_margin = 1.5;
    check_words = 1;
    check_out_start = 0;
    irq_enable = 32'h3FF;
    cfg_err_allow = 0;
    done = 0;
    void'($value$plusargs("TOL_FIXED=%f", sb.tol_fixed));
  endfunction

  function dln_cfg new_cfg();
    dln_cfg c = new;
    return c;
  endfunction

  static function int gcd(int a, int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // tables shared by every configuration of the plan, then each configuration's registers
  function void setup(dln_cfg cfgs[$], bit grid_cp, int mismatch = 0);
    int modulus = 1;
    int c_min = 1 << 20;
    int c_max = 0;
    int dx_list[$];
    bit found;
    foreach (cfgs[i]) begin
      int m = cfgs[i].dx * cfgs[i].dy;
      modulus = modulus / gcd(modulus, m) * m;
    end
    foreach (cfgs[i]) begin
      cfgs[i].c = dln_cfg::carriers_for(cfgs[i].fft_log2, modulus, cfgs[i].extended);
      if (cfgs[i].c < c_min) c_min = cfgs[i].c;
      if (cfgs[i].c > c_max) c_max = cfgs[i].c;
      found = 0;
      foreach (dx_list[j]) if (dx_list[j] == cfgs[i].dx) found = 1;
      if (!found) dx_list.push_back(cfgs[i].dx);
    end
    tab = new;
    if (!cp_wide) c_max = c_min;
    tab.make(rng, c_min, cfgs[0].ksp, dx_list, cfgs[0].dx * cfgs[0].dy, cfgs[0].dy, grid_cp,
             c_max / 24, c_min / 64, mismatch, c_max);
    foreach (cfgs[i]) begin
      cfgs[i].tab = tab;
      cfgs[i].derive(rng);
      if (mismatch == 0) begin
        foreach (cfgs[i].cd_phase[r])
          if (cfgs[i].cd_phase[r] != cfgs[i].cd_data)
            $fatal(1, "model: phase %0d has %0d data cells, phase 0 has %0d", r, cfgs[i].cd_phase[r],
                   cfgs[i].cd_data);
      end
    end
    base = cfgs[0];
    mon.base = base;
    mon.words_on_track = 1;
    mon.rate_on_track = 1;
    rate_from = 0;
  endfunction

  // channel, quantized input and the reference receiver over the whole plan
  function void build();
    real mp_re[], mp_im[], d_re[], d_im[];
    real sigma, f, ppm;
    string dump;
    int len, v;
    int maxdelay;
    ch.set_profile(base.channel);
    maxdelay = ch.delay[ch.delay.size()-1];
    lvl = base.level_rms / $sqrt(ch.power_sum);
    ch.multipath(tx.s_re, tx.s_im, mp_re, mp_im);
    foreach (mp_re[i]) begin
      mp_re[i] *= lvl;
      mp_im[i] *= lvl;
    end
    sigma = base.level_rms / $sqrt(2.0 * (10.0 ** (base.snr_db / 10.0)));
    ppm = base.ppm_tenths / 10.0;
    ch.resample(ppm, mp_re, mp_im, d_re, d_im);
    f = (base.cfo_int + base.cfo_frac_milli / 1000.0) / base.n;
    ch.rotate(f, d_re, d_im);
    len = (d_re.size() > mp_re.size()) ? d_re.size() : mp_re.size();
    ref_re = new[mp_re.size()];
    ref_im = new[mp_re.size()];
    drv.si = new[d_re.size()];
    drv.sq = new[d_re.size()];
    clipped = 0;
    for (int n = 0; n < len; n++) begin
      real wr = sigma * rng.gauss();
      real wi = sigma * rng.gauss();
      if (n < mp_re.size()) begin
        ref_re[n] = mp_re[n] + wr;
        ref_im[n] = mp_im[n] + wi;
      end
      if (n < d_re.size()) begin
        drv.si[n] = quantize(d_re[n] + wr);
        drv.sq[n] = quantize(d_im[n] + wi);
      end
    end

    // silence at the input, not the channel's noise
    foreach (silent_lo[i]) begin
      int lo = int'($ceil(silent_lo[i] * (1.0 + ppm * 1e-6))) + maxdelay;
      int hi = int'($floor(silent_hi[i] * (1.0 + ppm * 1e-6)));
      for (int n = lo; n < hi; n++) begin
        if (n < drv.si.size()) begin
          drv.si[n] = 0;
          drv.sq[n] = 0;
        end
        if (n < ref_re.size()) begin
          ref_re[n] = 0.0;
          ref_im[n] = 0.0;
        end
      end
    end

    // The reference input is the core's own 12-bit input with the offsets removed, so that both see the same
    // noise, and a peak that the input clips is clipped for both. With a clock offset the shared draw above
    // lands on the core's input after the resampling and on the reference's before it, so the two noise
    // sequences slip apart (127 samples by the end of the 32K plan at 20 ppm). Such a plan always takes the
    // core's input.
    if (ppm != 0.0) ref_from_input = 1;
    if (ref_from_input) begin
      real x_re[], x_im[], clean_re[], clean_im[];
      int valid;
      x_re = new[d_re.size()];
      x_im = new[d_re.size()];
      for (int n = 0; n < d_re.size(); n++) begin
        x_re[n] = drv.si[n];
        x_im[n] = drv.sq[n];
      end
      ch.rotate(f, x_re, x_im, -1.0);
      clean_re = ref_re;
      clean_im = ref_im;
      ch.resample((1.0 / (1.0 + ppm * 1e-6) - 1.0) * 1e6, x_re, x_im, ref_re, ref_im);
      // Each resampling pass ends a kernel length short, which would leave zeros in the last window. The
      // offset-free samples with their own noise fill the rest.
      valid = ref_re.size();
      if (valid < clean_re.size()) begin
        ref_re = new[clean_re.size()](ref_re);
        ref_im = new[clean_im.size()](ref_im);
        for (int n = valid; n < clean_re.size(); n++) begin
          ref_re[n] = clean_re[n];
          ref_im[n] = clean_im[n];
        end
      end
    end

    // the reference receiver on the core's decisions, replayed as the monitor reports each window
    dln_decisions::replay = new(tx, ch, ppm, lvl, sigma);
    dln_decisions::replay.in_re = new[drv.si.size()];
    dln_decisions::replay.in_im = new[drv.sq.size()];
    foreach (drv.si[n]) begin
      dln_decisions::replay.in_re[n] = drv.si[n];
      dln_decisions::replay.in_im[n] = drv.sq[n];
    end

    // CSI scale and the reference receiver
    foreach (tx.frame_cfg[i]) begin
      dln_cfg c = tx.frame_cfg[i];
      real mean_h2 = (real'(c.n) * base.level_rms * FE_GAIN) ** 2 / tx.symbol_power(c);
      c.csi_shift = int'($floor($ln(mean_h2) / $ln(2.0))) - 6;
      if (c.csi_shift < 0) c.csi_shift = 0;
      if (c.csi_shift > 63) c.csi_shift = 63;
      c.csi_mean = mean_h2 / (2.0 ** c.csi_shift);
    end
    foreach (tx.syms[i]) begin
      dln_sym s = tx.syms[i];
      real gain = s.cfg.n * lvl * s.scale;
      rx.run_symbol(s, ref_re, ref_im, gain, s.cfg.n * 2.0 * sigma * sigma, ch);
      s.end_rx = int'($ceil((s.start_tx + s.cfg.n) * (1.0 + ppm * 1e-6))) + maxdelay + 40;
      if (s.end_rx > drv.si.size()) s.end_rx = drv.si.size();
    end
    mon.frame_rx_start.delete();
    foreach (tx.frame_start[i]) mon.frame_rx_start.push_back(int'($ceil(tx.frame_start[i] * (1.0 + ppm * 1e-6))));
    max_cycles = 7 * longint'(drv.si.size()) * 13 / 10 + 400000;
    if ($value$plusargs("DUMP_INPUT=%s", dump)) begin
      // input samples as "I Q" per line, for unit testbenches and offline checks
      int fd = $fopen(dump, "w");
      foreach (drv.si[n]) $fdisplay(fd, "%0d %0d", drv.si[n], drv.sq[n]);
      $fclose(fd);
    end
    $display("plan: %0d frames, %0d symbols, %0d input samples, %0d clipped; %s", tx.frame_cfg.size(),
             tx.syms.size(), drv.si.size(), clipped, base.describe());
  endfunction

  function int quantize(real x);
    int v = int'($floor(x + 0.5));
    if (v > 2047) begin
      v = 2047;
      clipped++;
    end
    if (v < -2048) begin
      v = -2048;
      clipped++;
    end
    return v;
  endfunction

  // MER of the reference receiver alone over every symbol of the plan
  function real model_mer();
    real se = 0.0, sv = 0.0;
    foreach (tx.syms[i]) begin
      dln_sym s = tx.syms[i];
      for (int q = 0; q < s.cd; q++) begin
        sv += s.v_re[q] ** 2 + s.v_im[q] ** 2;
        se += (s.m_re[q] - s.v_re[q]) ** 2 + (s.m_im[q] - s.v_im[q]) ** 2;
      end
    end
    return 10.0 * $log10(sv / se);
  endfunction

  // With first_sample set, rst_n rises so that an input sample falls in the first cycle after it.
  task hw_reset(int cycles, bit first_sample = 0);
    longint target;
    apb.acquire();
    if (first_sample) begin
      forever begin
        #1;
        target = vif.cycle + cycles + 2;
        if (drv.next_send(vif.cycle + 1) == target) break;
        @(negedge vif.clk);
      end
      fork
        begin
          while (vif.cycle != target) @(negedge vif.clk);
          #1;
          tb_check(drv.sends.size() > 0 && drv.sends[$] == target,
                   $sformatf("no input sample in cycle %0d, the first after rst_n rose", target), "reset");
        end
      join_none
    end
    apb.in_reset = 1;
    @(negedge vif.clk);
    vif.rst_n = 0;
    apb.idle_bus();
    repeat (cycles) begin
      #4;
      tb_check(vif.tvalid === 1'b0 && vif.pready === 1'b0 && vif.pslverr === 1'b0 && vif.irq === 1'b0,
               $sformatf("outputs not low in reset: tvalid %b pready %b pslverr %b irq %b", vif.tvalid,
                         vif.pready, vif.pslverr, vif.irq), "reset");
      @(negedge vif.clk);
    end
    vif.rst_n = 1;
    apb.in_reset = 0;
    apb.busy = 0;
    mon.track_break(drv.sent);
    stats_from = drv.sent;
    sink.tlast_taken = 0;
    sym_out_slack = 0;
  endtask

  // A register write timed so that an input sample falls in the first cycle after the write's access
  // cycle, in which a STATE read also starts. first is that sample's index in the input.
  task write_first(int addr, int unsigned data, output int unsigned state, output int first);
    longint target;
    int unsigned v;
    bit err;
    apb.acquire();
    // the setup phase is one falling edge on, the access phase two, the first cycle after it three
    forever begin
      #1;
      target = vif.cycle + 3;
      if (drv.next_send(vif.cycle + 1) == target) break;
      @(negedge vif.clk);
    end
    first_after = -1;
    fork
      begin
        while (vif.cycle != target) @(negedge vif.clk);
        #1;
        if (drv.sends.size() > 0 && drv.sends[$] == target) first_after = drv.sent - 1;
      end
    join_none
    apb.transfer(1, addr, data, 4'hF, v, err);
    tb_check(!err, $sformatf("write 0x%04x: pslverr", addr), "apb");
    apb.transfer(0, A_STATE, 0, 0, state, err, 1);
    apb.busy = 0;
    tb_check(!err, "STATE read in the first cycle after the write: pslverr", "apb");
    first = first_after;
    tb_check(first >= 0, $sformatf("no input sample in cycle %0d, the first after the write", target), "reset");
  endtask

  task start();
    // The design starts from random values, so the reset is asserted with an edge after time 0.
    if ($time == 0) #1;
    vif.rst_n = 0;
    apb.idle_bus();
    vif.in_valid = 0;
    vif.tready = 0;
    fork
      drv.run();
      sink.run();
      mon.run();
    join_none
  endtask

  // With first_sample set, the enabling write has an input sample and a STATE read in the first cycle
  // after it, and PRE_INDEX is checked from that sample on.
  task load_registers(dln_cfg cfg, bit first_sample = 0);
    int prelen_at;
    int first;
    int unsigned state;
    fw.load_acq(cfg);
    prelen_at = drv.sent;
    fw.load_banked(cfg);
    apb.write(A_IRQ_ENABLE, irq_enable);
    if (first_sample) begin
      write_first(A_CTRL, 32'h1, state, first);
      tb_check(state[2:0] == ST_SEARCH, $sformatf("STATE 0x%08x in the first cycle after ENABLE was set", state),
               "register");
    end else begin
      fw.enable(1);
      first = drv.sent;
    end
    mon.acq_restart(first, first, prelen_at + PRE_ARM_SAMPLES);
    mon.acq_word = 0;
    mon.index_base = first;
    mon.fe_restart();
    mon.index_valid = 1;
    mon.last_pre_index = 0;
  endtask

  // reset, an access in the first cycle after it, tables, registers, enable
  task bring_up();
    int unsigned v;
    bit err;
    repeat (3) @(negedge vif.clk);
    vif.rst_n = 0;
    repeat (5) begin
      @(negedge vif.clk);
      #4;
      tb_check(vif.tvalid === 1'b0 && vif.pready === 1'b0 && vif.pslverr === 1'b0 && vif.irq === 1'b0,
               $sformatf("outputs not low in reset: tvalid %b pready %b pslverr %b irq %b", vif.tvalid,
                         vif.pready, vif.pslverr, vif.irq), "reset");
    end
    @(negedge vif.clk);
    vif.rst_n = 1;
    apb.acquire();
    apb.transfer(0, A_ID, 0, 0, v, err);
    apb.busy = 0;
    tb_check(!err && v == (32'h444C4E00 | build_log2), $sformatf("ID reads 0x%08x", v), "register");
    apb.check(A_INIT, 32'h10B, 32'hFFFF_FFFF, "reset value");
    apb.check(A_PRE_LEN, 32'h01E2021E, 32'hFFFF_FFFF, "reset value");
    apb.write(A_ID, 32'h12345678, 1);
    apb.check(A_ID, 32'h444C4E00 | build_log2, 32'hFFFF_FFFF, "after a refused write");
    apb.read('h0030, v, 1);
    // refused accesses, byte strobes, reserved bits
    apb.write(A_STATE, 32'h1, 1);
    apb.read(A_PREMAP + 4 * 32, v, 1);
    apb.read(A_TR_LIST + 4 * ((build_log2 > 13) ? 512 : 256), v, 1);
    apb.write(A_CP_LIST + 4 * ((build_log2 > 13) ? 2048 : 512) - 4, 32'h0, 0);
    apb.write(A_IRQ_ENABLE, 32'h0000_0155);
    apb.write(A_IRQ_ENABLE, 32'h0000_03AA, 0, 4'b0010);
    apb.check(A_IRQ_ENABLE, 32'h0000_0355, 32'hFFFF_FFFF, "after a write of byte 1 only");
    apb.write(A_IRQ_ENABLE, 32'h0);
    apb.write(A_PRE_LEN, 32'hFFFF_FFFF);
    apb.check(A_PRE_LEN, 32'h07FF_07FF, 32'hFFFF_FFFF, "reserved bits");
    fw.load_tables(tab);
    load_registers(base);
  endtask

  // the input has ended and the output has been quiet for a while
  task wait_done();
    longint quiet = 7 * longint'(base.n + base.g) * 6 + 20000;
    while (!(drv.sent >= drv.si.size())) @(negedge vif.clk);
    sink.last_beat_cycle = vif.cycle;
    while (vif.cycle - sink.last_beat_cycle < quiet) @(negedge vif.clk);
  endtask

  task watchdog();
    while (vif.cycle < max_cycles && !done) @(negedge vif.clk);
    if (!done) begin
      tb_error($sformatf("watchdog: test not finished after %0d cycles (input %0d of %0d, %0d symbols out, state history%s)",
                         max_cycles, drv.sent, drv.si.size(), sb.symbols, mon.history), "watchdog");
      sb.note_failure("hang: watchdog expired");
    end
  endtask

  // Once the output runs in the last tracking, it must reach the last symbol before the tail. A core that stops
  // short of it has hung although the output went quiet before the watchdog expired. Where drops are allowed and
  // counted, the drop count check covers a missing symbol.
  function void watchdog_last_symbol();
    int last = -1;
    if (!mon.in_track || mon.track_start_sent.size() == 0 || sb.last_seq < 0) return;
    if (tx.syms[sb.last_seq].start_tx < mon.track_start_sent[$]) return;
    for (int s = tx.syms.size() - 1; s >= 0 && last < 0; s--)
      if (!tx.syms[s].tail && !tx.syms[s].forbid && !tx.syms[s].suspect && !tx.syms[s].expect_drop &&
          tx.syms[s].end_rx <= drv.sent)
        last = s;
    if (last < 0 || (allow_drops && sb.accounting)) return;
    n_checks++;
    if (sb.done_sent.exists(last)) return;
    tb_error($sformatf("watchdog: the last symbol before the end, frame %0d l %0d, was not output (%0d symbols out, last frame %0d l %0d)",
                       tx.syms[last].frame, tx.syms[last].l, sb.symbols, tx.syms[sb.last_seq].frame, tx.syms[sb.last_seq].l), "watchdog");
    sb.note_failure($sformatf("hang: frame %0d l %0d, the last symbol before the end, not output", tx.syms[last].frame,
                              tx.syms[last].l));
  endfunction

  // Frame starts in TRACK, and those of frames sent without a preamble or expected inside a silent gap. The
  // core's frame-start event for a preamble sent at input sample p lies between p and the end of its window,
  // at most FRAME_EVENT_SPAN later, so a start that close to an entry into or exit from TRACK may count or not.
  localparam int FRAME_EVENT_SPAN = 6000;

  function void expected_frames(output int lo, output int hi, output int miss_lo, output int miss_hi);
    int span = (base.fft_log2 > 13) ? 2 * FRAME_EVENT_SPAN : FRAME_EVENT_SPAN;
    int starts[$];
    bit absent[$];
    lo = 0;
    hi = 0;
    miss_lo = 0;
    miss_hi = 0;
    foreach (mon.frame_rx_start[f]) begin
      starts.push_back(mon.frame_rx_start[f]);
      absent.push_back(pre_absent.exists(f));
    end
    foreach (phantom_start[i]) begin
      starts.push_back(phantom_start[i]);
      absent.push_back(1);
    end
    foreach (starts[f]) begin
      int p = starts[f];
      bit surely = 0, maybe = 0;
      if (p < stats_from || p >= drv.sent) continue;
      foreach (mon.track_in_lo[i]) begin
        int out_lo = (i < mon.track_out_lo.size()) ? mon.track_out_lo[i] : 32'h7FFF_FFFF;
        int out_hi = (i < mon.track_out_hi.size()) ? mon.track_out_hi[i] : 32'h7FFF_FFFF;
        if (mon.track_in_hi[i] < p && out_lo > p + span) surely = 1;
        else if (mon.track_in_lo[i] <= p + span && out_hi >= p) maybe = 1;
      end
      if (surely || maybe) begin
        hi++;
        if (absent[f]) miss_hi++;
      end
      if (surely) begin
        lo++;
        if (absent[f]) miss_lo++;
      end
    end
    // the start expected after the last frame falls at the end of the input
    if (mon.in_track) hi++;
    miss_hi += pre_miss_extra;
  endfunction

  function bit seen_guard(int glen);
    foreach (tx.frame_cfg[i]) if (tx.frame_cfg[i].g == glen) return 1;
    return 0;
  endfunction

  // WARM FRAMES
  // Frame whose first P2 symbol would start the output after an entry into TRACK at input sample at, with no
  // warm frame: the first whose P2 window is filled in TRACK. With the integer search the windows are being
  // filled already; without it the fill starts after the first window to end in TRACK.
  function int out_frame_after(int at);
    foreach (tx.syms[i]) begin
      dln_sym s = tx.syms[i];
      int advance, lead;
      if (s.l != 0 || i == 0) continue;
      advance = s.cfg.g / 4;
      if (advance > 32) advance = 32;
      lead = (advance + s.cfg.backoff > s.cfg.g) ? s.cfg.g : advance + s.cfg.backoff;
      if (s.cfg.trk_search ? (s.end_rx - s.cfg.n + 1 - lead > at) : (tx.syms[i-1].end_rx - lead > at)) return s.frame;
    end
    return -1;
  endfunction

  // The first output symbol is the first P2 symbol of the frame that follows the warm frames of the first TRACK.
  // An entry into TRACK near a P2 window, within a poll and the sample index's drift, may take either frame.
  function void check_output_start();
    int warm = fw.warm_frames(base);
    int slack, lo, hi, got;
    if (mon.track_in_lo.size() == 0 || sb.first_seq < 0) begin
      if (check_out_start && !allow_drops) tb_error("output start: no output after an entry into TRACK", "output_start");
      return;
    end
    slack = 64 + int'(60.0e-6 * mon.track_in_hi[0]);
    lo = out_frame_after(mon.track_in_lo[0] - slack);
    hi = out_frame_after(mon.track_in_hi[0] + slack);
    got = tx.syms[sb.first_seq].frame;
    $display("output start: TRACK entered between input samples %0d and %0d, %0d warm frames, output from frame %0d l %0d, expected frame %0d to %0d",
             mon.track_in_lo[0], mon.track_in_hi[0], warm, got, tx.syms[sb.first_seq].l, lo + warm, hi + warm);
    if (check_out_start && !allow_drops)
      tb_check(lo >= 0 && got >= lo + warm && got <= hi + warm && tx.syms[sb.first_seq].l == 0, $sformatf(
               "output starts with frame %0d l %0d, expected the first P2 symbol of frame %0d to %0d after %0d warm frames",
               got, tx.syms[sb.first_seq].l, lo + warm, hi + warm, warm), "output_start");
  endfunction

  task final_checks();
    int unsigned st, irq_st, cfg_err, c_ovf, c_busy, c_weak, c_dec, c_mis, c_dsym, c_dcell, c_ll;
    int unsigned freq, rate, trk_off, sig_res, sig_off, glen;
    int unsigned c_out, c_frames, c_miss;
    int frames_lo, frames_hi, miss_lo, miss_hi;
    real mer_dut, mer_model, mer_dm, exp_freq, exp_rate, carrier_word;
    mon.enabled = 0;
    sb.close();
    watchdog_last_symbol();
    check_output_start();
    apb.read(A_STATE, st);
    apb.read(A_IRQ_STATUS, irq_st);
    apb.read(A_CFG_ERR, cfg_err);
    apb.read(A_CNT_IN_OVF, c_ovf);
    apb.read(A_CNT_PRE_BUSY, c_busy);
    apb.read(A_CNT_WEAK, c_weak);
    apb.read(A_CNT_DECODE_ERR, c_dec);
    apb.read(A_CNT_MISMATCH, c_mis);
    apb.read(A_CNT_DROP_SYM, c_dsym);
    apb.read(A_CNT_DROP_CELL, c_dcell);
    apb.read(A_CNT_LOCK_LOST, c_ll);
    apb.read(A_CNT_SYM_OUT, c_out);
    apb.read(A_CNT_FRAMES, c_frames);
    apb.read(A_CNT_PRE_MISS, c_miss);
    apb.read(A_FREQ_WORD, freq);
    apb.read(A_RATE_WORD, rate);
    apb.read(A_TRK_OFFSET, trk_off);
    apb.read(A_SIG_RESULT, sig_res);
    apb.read(A_SIG_OFFSET, sig_off);
    apb.read(A_GUARD_LEN, glen);
    #4;
    tb_check(vif.irq === ((irq_st & irq_enable) != 0), $sformatf("irq pin %b with status 0x%03x", vif.irq, irq_st), "interrupt");

    $display("counters: in_ovf %0d pre_busy %0d weak %0d decode_err %0d mismatch %0d drop_sym %0d drop_cell %0d lock_lost %0d",
             c_ovf, c_busy, c_weak, c_dec, c_mis, c_dsym, c_dcell, c_ll);
    expected_frames(frames_lo, frames_hi, miss_lo, miss_hi);
    $display("counters: sym_out %0d frames %0d pre_miss %0d; testbench: %0d tlast beats, %0d to %0d frame starts in TRACK, %0d to %0d of them without a preamble",
             c_out, c_frames, c_miss, sink.tlast_taken, frames_lo, frames_hi, miss_lo, miss_hi);
    tb_check(c_out >= sink.tlast_taken && c_out <= sink.tlast_taken + sym_out_slack, $sformatf(
             "CNT_SYM_OUT %0d, %0d symbols ended with tlast (%0d more allowed)", c_out, sink.tlast_taken, sym_out_slack),
             "counter");
    tb_check(c_frames >= frames_lo && c_frames <= frames_hi, $sformatf("CNT_FRAMES %0d, expected %0d to %0d", c_frames,
                                                                       frames_lo, frames_hi), "counter");
    tb_check(c_miss >= miss_lo && c_miss <= miss_hi, $sformatf("CNT_PRE_MISS %0d, expected %0d to %0d", c_miss, miss_lo,
                                                               miss_hi), "counter");
    tb_check(c_weak >= weak_min && c_weak <= weak_max, $sformatf("CNT_WEAK %0d, expected %0d to %0d", c_weak, weak_min,
                                                                 weak_max), "counter");
    tb_check(c_busy >= busy_min && c_busy <= busy_max, $sformatf("CNT_PRE_BUSY %0d, expected %0d to %0d", c_busy,
                                                                 busy_min, busy_max), "counter");
    if (st[16]) tb_check(seen_guard(glen), $sformatf("GUARD_LEN %0d matches no frame sent", glen), "register");
    $display("status: GUARD_LEN %0d STATE 0x%08x IRQ_STATUS 0x%03x CFG_ERR 0x%02x SIG_RESULT 0x%08x SIG_OFFSET 0x%08x FREQ_WORD 0x%08x RATE_WORD 0x%08x TRK_OFFSET 0x%02x",
             glen, st, irq_st, cfg_err, sig_res, sig_off, freq, rate, trk_off);
    $display("scoreboard: %0d symbols, %0d cells, missing %0d symbols %0d cells, optional %0d symbols %0d cells, state history%s",
             sb.symbols, sb.cells, sb.missing_syms, sb.missing_cells, sb.opt_syms, sb.opt_cells, mon.history);

    tb_check(c_ovf == 0 && !irq_st[IRQ_IN_OVF], $sformatf("input overflow %0d within the rate rule", c_ovf), "counter");
    if (cfg_err_allow == 0) tb_check(cfg_err == 0 && !irq_st[IRQ_CFG_ERR], $sformatf("CFG_ERR 0x%02x", cfg_err), "register");
    else tb_check((cfg_err & ~cfg_err_allow) == 0, $sformatf("CFG_ERR 0x%02x, only 0x%02x expected", cfg_err, cfg_err_allow),
                  "register");
    tb_check(irq_st[IRQ_DECODED], "IRQ DECODED never set", "interrupt");
    tb_check(irq_st[IRQ_LOCK], "IRQ LOCK never set", "interrupt");
    tb_check(c_ll >= lock_lost_min && c_ll <= lock_lost_max, $sformatf("CNT_LOCK_LOST %0d, expected %0d to %0d", c_ll,
                                                                     lock_lost_min, lock_lost_max), "counter");
    if (lock_lost_min > 0) tb_check(irq_st[IRQ_LOCK_LOST], "IRQ LOCK_LOST not set", "interrupt");
    tb_check(c_dec >= decode_err_min && c_dec <= decode_err_max, $sformatf(
             "CNT_DECODE_ERR %0d, expected %0d to %0d", c_dec, decode_err_min, decode_err_max), "counter");
    if (decode_err_min > 0) tb_check(irq_st[IRQ_DECODE_ERR], "IRQ DECODE_ERR not set", "interrupt");
    tb_check(c_mis >= mismatch_min && c_mis <= mismatch_max, $sformatf("CNT_MISMATCH %0d, expected %0d to %0d",
                                                                    c_mis, mismatch_min, mismatch_max), "counter");
    if (mismatch_min > 0) tb_check(irq_st[IRQ_MISMATCH], "IRQ MISMATCH not set", "interrupt");

    // every dropped symbol accounted for
    if (sb.accounting) begin
      tb_check(c_dsym >= sb.missing_syms && c_dsym <= sb.missing_syms + sb.opt_syms, $sformatf(
               "CNT_DROP_SYM %0d, scoreboard misses %0d symbols (%0d optional)", c_dsym, sb.missing_syms, sb.opt_syms),
               "counter");
      tb_check(c_dcell >= sb.missing_cells && c_dcell <= sb.missing_cells + sb.opt_cells, $sformatf(
               "CNT_DROP_CELL %0d, scoreboard misses %0d cells (%0d optional)", c_dcell, sb.missing_cells, sb.opt_cells),
               "counter");
      if (!allow_drops) tb_check(sb.missing_syms == 0, $sformatf("%0d symbols missing without a reason", sb.missing_syms), "drop");
      if (expect_drops) tb_check(sb.missing_syms > 0, "backpressure dropped no symbol", "drop");
      if (sb.missing_syms > 0) tb_check(irq_st[IRQ_OUT_DROP], "symbols dropped but IRQ OUT_DROP not set", "interrupt");
    end

    // offset words against the channel
    if (check_words && st[2:0] == ST_TRACK) begin
      carrier_word = 4294967296.0 / base.n;
      exp_freq = (base.cfo_int + base.cfo_frac_milli / 1000.0) * carrier_word;
      exp_rate = base.ppm_tenths / 10.0 * 1e-6 * 4294967296.0;
      tb_check(rabs($signed(freq) - exp_freq) < 0.1 * carrier_word, $sformatf(
               "FREQ_WORD %0d, channel offset %0.0f (%0.3f carriers)", $signed(freq), exp_freq,
               ($signed(freq) - exp_freq) / carrier_word), "words");
      if (drv.sent >= rate_from)
        tb_check(rabs($signed(rate) - exp_rate) < 5.0 * 4294.967296, $sformatf(
                 "RATE_WORD %0d, channel %0.0f (%0.2f ppm apart)", $signed(rate), exp_rate,
                 ($signed(rate) - exp_rate) / 4294.967296), "words");
      else
        $display("RATE_WORD %0d (%0.2f ppm apart) not checked: %s", $signed(rate), ($signed(rate) - exp_rate) / 4294.967296,
                 (rate_from >= (1 << 30)) ? "the input ended before the settling pairs" :
                 $sformatf("the loops settle from input sample %0d", rate_from));
    end

    // MER
    mer_dut = sb.mer(sb.sum_e_dut);
    mer_model = sb.mer(sb.sum_e_model);
    mer_dm = sb.mer(sb.sum_e_dm);
    $display("MER: core %0.2f dB, reference receiver %0.2f dB (same cells), core against reference %0.2f dB, reference over the plan %0.2f dB",
             mer_dut, mer_model, mer_dm, model_mer());
    if (sb.cells > 0 && mer_margin >= 0.0)
      tb_check(mer_dut >= mer_model - mer_margin, $sformatf("core MER %0.2f dB more than %0.1f dB below the reference %0.2f dB",
                                                            mer_dut, mer_margin, mer_model), "run_mer");
    tb_check(sb.cells >= min_cells, $sformatf("only %0d cells compared, at least %0d needed", sb.cells, min_cells),
             "cell_count");
    $display("cells with errors %0d, CSI errors %0d, field errors %0d, input bursts %0d", sb.cell_errors,
             sb.csi_errors, sb.field_errors, drv.bursts);
    decision_checks();
  endtask

  // Input sample from which the loops must have settled: 60 pairs of consecutive data symbols of one frame
  // after TRACK starts (Tracking loops), then two symbol periods for the last pair's update.
  function int settle_from();
    int count = 0;
    if (mon.track_start_sent.size() == 0) return 1 << 30;
    for (int i = 1; i < tx.syms.size(); i++) begin
      dln_sym s = tx.syms[i];
      dln_sym p = tx.syms[i-1];
      if (p.start_tx - p.cfg.g < mon.track_start_sent[0] || p.frame != s.frame || s.l <= s.cfg.np2) continue;
      count++;
      if (count == LOOP_SETTLE) return s.start_tx + s.cfg.n + 2 * (base.n + base.g);
    end
    return 1 << 30;
  endfunction

  // DECISION CHECKS
  // The core's window positions and words against the truth, the update samples against the windows, and
  // every output symbol against the reference receiver on the same decisions.
  function void decision_checks();
    dln_replay rp = dln_decisions::replay;
    // A run whose whole-run margin is off holds the pull-in, which the requirement leaves out, but the
    // reference on the same decisions holds it too, so its symbols take the requirement's 0.5 dB.
    real margin = (mer_margin >= 0.0) ? mer_margin : 0.5;
    int n = 0, bad = 0;
    real worst = 99.0;
    string worst_at = "";
    if (!dln_decisions::present) begin
      $display("decisions: no monitor in this build, the bounds take the reference receiver on the true timing");
      return;
    end
    // a plan built by the test itself outputs no cell and has no reference receiver
    if (rp == null) begin
      tb_check(sb.symbols == 0, "decisions: symbols output, but the plan has no reference receiver", "window");
      return;
    end
    $display("decisions: %0d windows, %0d matched no symbol sent; symbol timing %0.2f to %0.2f samples from the first path over the windows read out, %0d warm or discarded ones left out",
             rp.windows, rp.unmatched, rp.timing_lo, rp.timing_hi, rp.timing_skipped);
    tb_check(rp.windows > 0 || sb.symbols == 0, "decisions: symbols output, but the monitor saw no window", "window");
    tb_check(rp.timing_bad == 0, $sformatf("decisions: %0d windows with the symbol timing outside the bound, first %s",
                                           rp.timing_bad, rp.timing_first), "timing");
    rp.finish();
    $display("decisions: %0d update samples against the gaps their windows give, %0d off%s; %0d gaps after a window not filled left out",
             rp.named_checked, rp.named_bad, (rp.named_first == "") ? "" : {", first ", rp.named_first}, rp.named_skipped);
    tb_check(rp.named_bad == 0, $sformatf("decisions: %0d gaps whose update sample is not the specification's, first %s",
                                          rp.named_bad, rp.named_first), "update_sample");
    tb_check(rp.named_checked > 0 || sb.symbols == 0, "decisions: symbols output, but no gap between two filled windows",
             "update_sample");
    $display("decisions: front end against the replayed words over %0d windows, worst %0.2f dB", rp.fe_windows,
             rp.fe_worst);
    tb_check(rp.fe_bad == 0, $sformatf("decisions: %0d windows below %0.0f dB, first %s", rp.fe_bad, FE_MER_MIN_DB,
                                       rp.fe_first), "front_end");
    $display("decisions: window edges against the rest over %0d edges, worst %0.2f times", rp.edge_count,
             rp.edge_worst);
    tb_check(rp.edge_bad == 0, $sformatf("decisions: %0d window edges with a word change, first %s", rp.edge_bad,
                                         rp.edge_first), "window_edge");
    tb_check(sb.no_window == 0, $sformatf("decisions: %0d output symbols matched no window of the core", sb.no_window), "window");

    // every output symbol against the reference receiver on its window
    begin
      foreach (sb.done_e_dec[seq]) begin
        dln_sym s = tx.syms[seq];
        real md = 10.0 * $log10(sb.done_v2[seq] / sb.done_e_dut[seq]);
        real mr = 10.0 * $log10(sb.done_v2[seq] / sb.done_e_dec[seq]);
        n++;
        if (md - mr < worst) begin
          worst = md - mr;
          worst_at = $sformatf("frame %0d l %0d at %0.2f dB against %0.2f dB", s.frame, s.l, md, mr);
        end
        if (md < mr - margin) begin
          // the cells in the notches, where the arithmetic's white error is raised most by the equalization
          real extra = sb.done_e_dut[seq] - sb.done_e_dec[seq];
          real notch_extra = sb.done_notch_dut[seq] - sb.done_notch_dec[seq];
          real md_out = 10.0 * $log10((sb.done_v2[seq] - sb.done_notch_v2[seq]) / (sb.done_e_dut[seq] - sb.done_notch_dut[seq]));
          real mr_out = 10.0 * $log10((sb.done_v2[seq] - sb.done_notch_v2[seq]) / (sb.done_e_dec[seq] - sb.done_notch_dec[seq]));
          bad++;
          tb_error_limited($sformatf("symbol frame %0d l %0d MER %0.2f dB, reference receiver on its window %0.2f dB; its %0d cells 25 dB down carry %0.0f %% of the extra error, and without them %0.2f against %0.2f dB",
                                     s.frame, s.l, md, mr, sb.done_notch_cells[seq], 100.0 * notch_extra / extra, md_out, mr_out),
                           bad <= 5, "symbol_mer");
          if (bad <= 40 && bad > 5)
            $display("symbol frame %0d l %0d MER %0.2f dB against %0.2f dB; %0d cells 25 dB down carry %0.0f %% of the extra error, without them %0.2f against %0.2f dB",
                     s.frame, s.l, md, mr, sb.done_notch_cells[seq], 100.0 * notch_extra / extra, md_out, mr_out);
          sb.note_failure($sformatf("symbol frame %0d l %0d MER %0.2f dB against %0.2f dB on its window", s.frame, s.l,
                                    md, mr));
        end
      end
      n_checks++;
      $display("decisions: %0d symbols against the reference receiver on their windows, %0d more than %0.1f dB under, worst %0.2f dB (%s)",
               n, bad, margin, worst, worst_at);
    end

    // Loop words from the settling point of the first tracking against the channel's offsets, for a static
    // channel offset in one tracking; a test with a drift, a jump, a fade or a loss of lock checks its own.
    if (base.trk_loops != 0 && ch.drift == 0.0 && ch.jump_at < 0 && ch.fade_len == 0 && ch.step_at.size() == 0 &&
        mon.track_start_sent.size() == 1 && settle_from() < (1 << 30)) begin
      real cw = 4294967296.0 / base.n;
      real f0 = (base.cfo_int + base.cfo_frac_milli / 1000.0) / base.n;
      real exp_rate = base.ppm_tenths / 10.0 * 4294.967296;
      real sf = 0.0, sr = 0.0, wf = 0.0, wr = 0.0;
      int count = 0;
      foreach (rp.word_sample[i]) begin
        real df, dr;
        if (rp.word_sample[i] < settle_from() || rp.word_sample[i] < rate_from) continue;
        df = ($signed(rp.word_freq[i]) - ch.offset_at(f0, rp.word_sample[i]) * 4294967296.0) / cw;
        df -= $floor(df * cw / 4294967296.0 + 0.5) * 4294967296.0 / cw;
        dr = (rp.word_rate[i] - exp_rate) / 4294.967296;
        sf += df * df;
        sr += dr * dr;
        if (rabs(df) > rabs(wf)) wf = df;
        if (rabs(dr) > rabs(wr)) wr = dr;
        count++;
      end
      if (count > 0) begin
        $display("decisions: %0d updates from input sample %0d, FREQ_WORD RMS %0.5f worst %0.5f carrier, RATE_WORD RMS %0.2f worst %0.2f ppm",
                 count, (settle_from() > rate_from) ? settle_from() : rate_from, $sqrt(sf / count), wf, $sqrt(sr / count), wr);
        // the accuracy is stated for a flat channel at 30 dB
        if (base.channel == CH_FLAT && base.snr_db >= 30) begin
          tb_check($sqrt(sf / count) <= LOOP_ACC_FREQ, $sformatf(
                   "decisions: FREQ_WORD RMS %0.5f carrier over the updates after settling, at most %0.3f", $sqrt(sf / count),
                   LOOP_ACC_FREQ), "words");
          tb_check($sqrt(sr / count) <= LOOP_ACC_RATE, $sformatf(
                   "decisions: RATE_WORD RMS %0.2f ppm over the updates after settling, at most %0.1f", $sqrt(sr / count),
                   LOOP_ACC_RATE), "words");
        end
      end
    end
  endfunction

  function void report(string test);
    if (sb.csi_worst_at != "") $display("largest CSI deviation, %0.2f of the tolerance: %s", sb.csi_worst, sb.csi_worst_at);
    if (sb.first_failure != "") $display("first failure: %s", sb.first_failure);
    $display("%s seed %0d: %0d checks, %0d errors, %0d cycles", test, seed, n_checks, n_errors, vif.cycle);
    tb_report_checks();
  endfunction
endclass
