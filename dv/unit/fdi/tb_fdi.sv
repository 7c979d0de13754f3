`timescale 1ns / 1ps

// Unit testbench of dln_fdi against a de-interleaver model written from the
// generator in the specification.
module tb_fdi;

  localparam integer FFT_MAX_LOG2 = 13;
  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer WATCHDOG_CYCLES = 40_000_000;
  localparam integer DRAIN_CYCLES = 400_000;

  // DUT SIGNALS
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  sw_rst = 1'b0;
  logic [ DLN_SYM_W-1:0] cfg_sym0 = '0;
  logic [ DLN_SYM_W-1:0] cfg_sym1 = '0;
  logic                  ch_valid = 1'b0;
  wire                   ch_ready;
  logic [          11:0] ch_i = '0;
  logic [          11:0] ch_q = '0;
  logic [           7:0] ch_csi = '0;
  logic                  ch_first = 1'b0;
  logic                  ch_last = 1'b0;
  logic                  ch_abort = 1'b0;
  logic                  ch_empty = 1'b0;
  logic [DLN_DESC_STREAM_W-1:0] ch_desc = '0;
  logic                  sync_stop = 1'b0;
  logic                  pmap_late = 1'b0;
  logic [          11:0] pmap_late_sym = '0;
  logic                  pmap_drop_sym = 1'b0;
  logic [          15:0] pmap_drop_cells = '0;
  logic [ DLN_SLOTS-1:0] sync_slot_cancel = '0;
  wire  [ DLN_SLOTS-1:0] fdi_slot_free;
  wire                   m_axis_tvalid;
  logic                  m_axis_tready = 1'b0;
  wire  [          31:0] m_axis_tdata;
  wire  [          13:0] m_axis_tuser;
  wire                   m_axis_tlast;
  wire                   fdi_drop_sym;
  wire  [          15:0] fdi_drop_cells;
  wire                   fdi_count_err;
  wire                   fdi_cfg_err;
  wire                   fdi_end;

  always #5 clk = ~clk;

  dln_fdi #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (sw_rst),
      .cfg_sym0       (cfg_sym0),
      .cfg_sym1       (cfg_sym1),
      .ch_valid       (ch_valid),
      .ch_ready       (ch_ready),
      .ch_i           (ch_i),
      .ch_q           (ch_q),
      .ch_csi         (ch_csi),
      .ch_first       (ch_first),
      .ch_last        (ch_last),
      .ch_abort       (ch_abort),
      .ch_empty       (ch_empty),
      .ch_desc        (ch_desc),
      .sync_stop      (sync_stop),
      .pmap_late      (pmap_late),
      .pmap_late_sym  (pmap_late_sym),
      .pmap_drop_sym  (pmap_drop_sym),
      .pmap_drop_cells(pmap_drop_cells),
      .sync_slot_cancel(sync_slot_cancel),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .fdi_drop_sym   (fdi_drop_sym),
      .fdi_drop_cells (fdi_drop_cells),
      .fdi_count_err  (fdi_count_err),
      .fdi_cfg_err    (fdi_cfg_err),
      .fdi_end        (fdi_end),
      .fdi_end_bank   (),
      .fdi_slot_free  (fdi_slot_free)
  );

  // TABLE OF SYMBOLS IN FLIGHT
  // The bench stands in for sync's table: every symbol on the stream takes
  // the lowest free slot, a take-back sets the slot's cancel bit, and fdi's
  // release frees the slot and clears the bit. A symbol that leaves upstream
  // is released by the bench. Every release must name a slot in use.
  logic [DLN_SLOTS-1:0] slot_used = '0;
  int sym_slot[int];  // slot of the last symbol sent with each index
  bit take_on_send[int];  // symbols taken back as soon as they have a slot
  bit slot_preset[int];  // symbols whose slot was taken before they are sent

  task automatic slot_alloc(int l, output int slot);
    if (slot_preset.exists(l)) begin
      slot = sym_slot[l];
      slot_preset.delete(l);
      return;
    end
    slot = -1;
    while (slot < 0) begin
      for (int i = DLN_SLOTS - 1; i >= 0; i--) if (!slot_used[i]) slot = i;
      if (slot < 0) @(negedge clk);
    end
    slot_used[slot] = 1'b1;
    sync_slot_cancel[slot] = 1'b0;
    sym_slot[l] = slot;
    if (take_on_send.exists(l)) begin
      sync_slot_cancel[slot] = 1'b1;
      take_on_send.delete(l);
    end
  endtask

  task automatic take(int l);
    if (sym_slot.exists(l) && slot_used[sym_slot[l]]) sync_slot_cancel[sym_slot[l]] = 1'b1;
  endtask

  // a symbol that ends upstream
  task automatic slot_release(int slot);
    slot_used[slot] = 1'b0;
    sync_slot_cancel[slot] = 1'b0;
  endtask

  int slot_errors = 0;

  always @(posedge clk) begin
    if (!rst_n || sw_rst) begin
      slot_used = '0;
      sync_slot_cancel = '0;
    end else begin
      for (int i = 0; i < DLN_SLOTS; i++) begin
        if (fdi_slot_free[i]) begin
          if (!slot_used[i]) begin
            $error("slot %0d released while free", i);
            slot_errors++;
          end
          slot_used[i] = 1'b0;
          sync_slot_cancel[i] = 1'b0;
        end
      end
    end
  end

  // REFERENCE MODEL
  // Sequences follow the specification's generator literally: R' of Nr-1
  // bits, bit permutation, parity bit on top, candidates of Cd or more skipped.
  typedef int seq_t[$];

  function automatic seq_t spec_sequence(int nr, int taps, int perm[14], int cd);
    seq_t h;
    int   w = nr - 1;
    int   r = 0;
    int   rp;
    int   cand;
    for (int i = 0; i < (1 << nr) && h.size() < cd; i++) begin
      if (i < 2) r = 0;
      else if (i == 2) r = 1;
      else r = (r >> 1) | (($countones(r & taps) & 1) << (w - 1));
      rp = 0;
      for (int j = 0; j < w; j++) if ((r >> j) & 1) rp |= 1 << perm[j];
      cand = ((i % 2) << w) + rp;
      if (cand < cd) h.push_back(cand);
    end
    return h;
  endfunction

  function automatic bit is_permutation(seq_t h, int cd);
    bit seen[int];
    if (h.size() != cd) return 0;
    foreach (h[i]) begin
      if (h[i] < 0 || h[i] >= cd || seen.exists(h[i])) return 0;
      seen[h[i]] = 1;
    end
    return 1;
  endfunction

  function automatic seq_t inverse(seq_t h);
    seq_t g;
    g = h;
    foreach (h[i]) g[h[i]] = i;
    return g;
  endfunction

  // maximal-length taps for the Nr-1 bit register, found by trying random ones
  function automatic int maximal_taps(int nr);
    int w = nr - 1;
    int taps;
    int r;
    int n;
    forever begin
      taps = ($urandom & ((1 << w) - 1)) | 1;
      r = 1;
      n = 0;
      do begin
        r = (r >> 1) | (($countones(r & taps) & 1) << (w - 1));
        n++;
      end while (r != 1 && n < (1 << w));
      if (n == (1 << w) - 1) return taps;
    end
  endfunction

  typedef struct {
    int nr;
    bit indep;
    int taps_even;
    int taps_odd;
    int perm_even[14];
    int perm_odd[14];
    int cells_data;
    int cells_p2;
    seq_t seq[2][2];  // [p2][parity]
  } bank_cfg_t;

  bank_cfg_t bank_cfg[2];

  function automatic void random_perm(ref int perm[14], input int w);
    int tmp;
    int k;
    for (int j = 0; j < 14; j++) perm[j] = (j < w) ? j : 0;
    for (int j = w - 1; j > 0; j--) begin
      k = $urandom_range(j, 0);
      tmp = perm[j];
      perm[j] = perm[k];
      perm[k] = tmp;
    end
  endfunction

  function automatic void build_sequences(ref bank_cfg_t c);
    int cds[2];
    cds[0] = c.cells_data;
    cds[1] = c.cells_p2;
    for (int p2 = 0; p2 < 2; p2++) begin
      c.seq[p2][0] = spec_sequence(c.nr, c.taps_even, c.perm_even, cds[p2]);
      if (c.indep) c.seq[p2][1] = spec_sequence(c.nr, c.taps_odd, c.perm_odd, cds[p2]);
      else c.seq[p2][1] = inverse(c.seq[p2][0]);
      for (int par = 0; par < 2; par++) begin
        if (!is_permutation(c.seq[p2][par], cds[p2])) begin
          $fatal(1, "model sequence is not a permutation (nr %0d cd %0d)", c.nr, cds[p2]);
        end
      end
    end
  endfunction

  function automatic void random_bank(ref bank_cfg_t c, input int nr, input bit indep);
    int top = (1 << nr) < DLN_CMAX ? (1 << nr) : DLN_CMAX;
    int low = (1 << (nr - 1)) + 1;
    c.nr = nr;
    c.indep = indep;
    c.taps_even = maximal_taps(nr);
    c.taps_odd = maximal_taps(nr);
    random_perm(c.perm_even, nr - 1);
    random_perm(c.perm_odd, nr - 1);
    c.cells_data = $urandom_range(top, low);
    c.cells_p2   = ($urandom_range(2, 0) == 0) ? c.cells_data : $urandom_range(top, low);
    build_sequences(c);
  endfunction

  function automatic logic [DLN_SYM_W-1:0] pack_bank(bank_cfg_t c);
    logic [DLN_SYM_W-1:0] v = '0;
    logic [63:0] pe = '0;
    logic [63:0] po = '0;
    for (int j = 0; j < 14; j++) begin
      pe[4*j+:4] = c.perm_even[j][3:0];
      po[4*j+:4] = c.perm_odd[j][3:0];
    end
    v[32*DLN_S_CELLS+:32] = {1'b0, c.cells_p2[14:0], 1'b0, c.cells_data[14:0]};
    v[32*DLN_S_FDI+:32] = {27'd0, c.indep, c.nr[3:0]};
    v[32*DLN_S_FDI_TAPS+:32] = {2'd0, c.taps_odd[13:0], 2'd0, c.taps_even[13:0]};
    v[32*DLN_S_PERM_E0+:32] = pe[31:0];
    v[32*DLN_S_PERM_E1+:32] = pe[63:32];
    v[32*DLN_S_PERM_O0+:32] = po[31:0];
    v[32*DLN_S_PERM_O1+:32] = po[63:32];
    return v;
  endfunction

  task automatic load_bank(int b);
    if (b == 0) cfg_sym0 = pack_bank(bank_cfg[0]);
    else cfg_sym1 = pack_bank(bank_cfg[1]);
  endtask

  // SCOREBOARD
  typedef struct {
    logic [31:0] tdata;
    logic [13:0] tuser;
    logic        tlast;
  } beat_t;

  beat_t expected_q[$];
  int    expected_drops[$];
  int    expected_count_errs = 0;
  int    expected_cfg_errs = 0;
  int    seen_drops[$];
  int    seen_count_errs = 0;
  int    seen_cfg_errs = 0;
  int    beats_seen = 0;
  int    symbols_seen = 0;
  int    errors = 0;
  int    cycle = 0;

  // symbol kinds
  localparam integer GOOD = 0;
  localparam integer EXCESS = 1;
  localparam integer SHORT = 2;
  localparam integer ABORT = 3;
  localparam integer BADCFG = 4;
  localparam integer EMPTY = 5;  // aborted before its first cell
  localparam integer ABANDON = 6;  // whole on the stream, dropped after a late readout
  localparam integer WARM = 7;  // read out for the loops only, never output nor counted
  localparam integer WARM_ABORT = 8;  // the same, taken back during its readout
  localparam integer TAKEN = 9;  // whole on the stream, taken back by sync before its output
  localparam integer NODATA = 10;  // no data cell, only chest's empty beat: a count mismatch
  localparam integer NODATA_LATE = 11;  // the same, dropped after a late readout
  localparam integer BADCFG_ABORT = 12;  // refused here, and aborted by pmap after some cells
  localparam integer BADCFG_EMPTY = 13;  // refused here, and aborted by pmap before its first cell
  localparam integer BADCFG_EXTRA = 14;  // refused here, an extra cell, then aborted by pmap, which counts nothing
  localparam integer LATE_EXTRA = 15;  // dropped after a late readout, an extra cell, then aborted by pmap
  localparam integer LATE_EXTRA_TAKEN = 16;  // the same, taken back by sync
  int    ends_seen = 0;

  // SINK
  int ready_pct = 100;
  bit ready_hold_low = 0;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (rst_n) begin
      if (fdi_drop_sym) seen_drops.push_back(fdi_drop_cells);
      if (fdi_count_err) seen_count_errs++;
      if (fdi_cfg_err) seen_cfg_errs++;
      if (fdi_end) ends_seen++;
      // the ready set here is the one the next rising edge sees
      m_axis_tready = !ready_hold_low && ($urandom_range(99, 0) < ready_pct);
      if (m_axis_tvalid && m_axis_tready) check_beat();
    end else if (ch_ready) begin
      $error("input ready in reset");
      errors++;
    end
  end

  // PMAP DROP REPORTS
  // A symbol taken back upstream is reported by pmap on its own port, at a
  // time unrelated to the abort beat on the stream. Reports are at least two
  // cycles apart. With wait_for_own set, a report is held for a cycle in
  // which fdi finds a drop of its own, so that the two meet.
  int pmap_report_q[$];
  bit wait_for_own = 0;
  int reports_met = 0;
  int report_gap = 0;

  always @(negedge clk) begin
    pmap_drop_sym = 1'b0;
    if (!rst_n || sw_rst || stop_drive) begin
      pmap_report_q.delete();
    end else if (pmap_report_q.size() != 0 && report_gap == 0 &&
                 (wait_for_own ? u_dut.own_drop : ($urandom_range(
            7, 0
        ) == 0))) begin
      pmap_drop_sym   = 1'b1;
      pmap_drop_cells = 16'(pmap_report_q.pop_front());
      report_gap      = 2;
      if (u_dut.own_drop) reports_met++;
    end
    if (report_gap > 0) report_gap--;
  end

  // PASS LENGTH
  int pass_bound = 0;  // most cycles from a symbol's first beat to its last, 0 while unchecked
  int pass_first_cycle = 0;
  int pass_worst = 0;

  task automatic check_beat();
    beat_t e;
    if (expected_q.size() == 0) begin
      $error("unexpected beat %h user %h last %b", m_axis_tdata, m_axis_tuser, m_axis_tlast);
      errors++;
      return;
    end
    e = expected_q.pop_front();
    if (m_axis_tdata !== e.tdata || m_axis_tuser !== e.tuser || m_axis_tlast !== e.tlast) begin
      $error("beat %0d: got %h/%h/%b expected %h/%h/%b", beats_seen, m_axis_tdata, m_axis_tuser,
             m_axis_tlast, e.tdata, e.tuser, e.tlast);
      errors++;
    end
    beats_seen++;
    if (m_axis_tlast) symbols_seen++;
    if (pass_bound != 0) begin
      if (m_axis_tuser[12]) pass_first_cycle = cycle;
      if (m_axis_tlast) begin
        if (cycle - pass_first_cycle > pass_worst) pass_worst = cycle - pass_first_cycle;
        if (cycle - pass_first_cycle > pass_bound) begin
          $error("symbol %0d out over %0d cycles, at most %0d allowed", m_axis_tuser[11:0],
                 cycle - pass_first_cycle, pass_bound);
          errors++;
        end
      end
    end
  endtask

  // DRIVER
  int gap_pct = 0;
  int last_sent = -1;  // symbol whose last beat was taken most recently
  bit stop_drive = 0;

  task automatic put_beat(logic abort, logic last, logic first, logic [DLN_DESC_STREAM_W-1:0] desc,
                          logic [31:0] cell_word);
    while ($urandom_range(
        99, 0
    ) < gap_pct) begin
      ch_valid = 1'b0;
      @(negedge clk);
    end
    ch_valid = 1'b1;
    {ch_abort, ch_last, ch_first} = {abort, last, first};
    ch_desc = desc;
    {ch_csi, ch_q, ch_i} = cell_word;
    // a software reset ends the stream upstream as well
    while (!ch_ready && !stop_drive) @(negedge clk);
    if (!stop_drive) @(negedge clk);
    ch_valid = 1'b0;
  endtask

  task automatic send_symbol(int l, bit p2, bit first, bit last, int bank, int kind);
    logic  [DLN_DESC_STREAM_W-1:0] desc = '0;
    logic  [31:0] cells                                                         [$];
    int           slot;
    int           cd = p2 ? bank_cfg[bank].cells_p2 : bank_cfg[bank].cells_data;
    int           n = cd;
    seq_t         h;
    beat_t        e;
    desc[DLN_DESC_SYM_LSB+:12] = l[11:0];
    desc[DLN_DESC_P2] = p2;
    desc[DLN_DESC_FIRST] = first;
    desc[DLN_DESC_LAST] = last;
    desc[DLN_DESC_BANK] = bank[0];
    desc[DLN_DESC_DISCARD] = (kind == WARM) || (kind == WARM_ABORT);
    desc[DLN_DESC_WARM] = (kind == WARM) || (kind == WARM_ABORT);
    case (kind)
      EXCESS:  n = cd + $urandom_range(3, 1);
      SHORT:   n = cd - $urandom_range(cd > 40 ? 40 : cd - 1, 1);
      ABORT:   n = $urandom_range(cd, 0);
      WARM_ABORT: n = $urandom_range(cd, 0);
      EMPTY:   n = 0;
      BADCFG_ABORT: n = $urandom_range(cd - 1, 1);
      BADCFG_EMPTY: n = 0;
      BADCFG_EXTRA: n = cd + $urandom_range(3, 1);
      LATE_EXTRA, LATE_EXTRA_TAKEN: n = cd + $urandom_range(3, 1);
      NODATA:  n = 0;
      NODATA_LATE: n = 0;
      default: n = cd;
    endcase
    for (int p = 0; p < n; p++) cells.push_back($urandom);
    slot_alloc(l, slot);
    desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W] = slot[DLN_DESC_SLOT_W-1:0];

    // expectations
    if (kind == GOOD) begin
      h = bank_cfg[bank].seq[p2][l%2];
      for (int q = 0; q < cd; q++) begin
        e.tdata = cells[h[q]];
        e.tuser = {p2, (q == 0), l[11:0]};
        e.tlast = (q == cd - 1);
        expected_q.push_back(e);
      end
    end else if (kind == BADCFG || kind == BADCFG_EXTRA) begin
      expected_cfg_errs++;
    end else if (kind == BADCFG_ABORT || kind == BADCFG_EMPTY) begin
      expected_cfg_errs++;
      expected_drops.push_back(cd);
    end else if (kind == ABANDON || kind == NODATA_LATE || kind == LATE_EXTRA) begin
      expected_drops.push_back(cd);
    end else if (kind == WARM || kind == WARM_ABORT || kind == TAKEN || kind == LATE_EXTRA_TAKEN) begin
      // nothing leaves and nothing is counted
    end else begin
      expected_drops.push_back(cd);
      if (kind != ABORT && kind != EMPTY) expected_count_errs++;
    end

    for (int p = 0; p < n; p++) begin
      if (stop_drive) return;
      put_beat(1'b0, (p == n - 1) && (kind != ABORT) && (kind != WARM_ABORT) && (kind != BADCFG_ABORT) &&
               (kind != BADCFG_EXTRA) && (kind != LATE_EXTRA) && (kind != LATE_EXTRA_TAKEN), (p == 0), desc,
               cells[p]);
    end
    last_sent = l;
    if ((kind == ABORT || kind == EMPTY || kind == BADCFG_ABORT || kind == BADCFG_EMPTY) && !stop_drive) begin
      pmap_report_q.push_back(cd);
      put_beat(1'b1, 1'b1, (n == 0), desc, 32'd0);
    end
    if ((kind == WARM_ABORT || kind == BADCFG_EXTRA || kind == LATE_EXTRA || kind == LATE_EXTRA_TAKEN) &&
        !stop_drive) begin
      put_beat(1'b1, 1'b1, (n == 0), desc, 32'd0);
    end
    if ((kind == NODATA || kind == NODATA_LATE) && !stop_drive) begin
      ch_empty = 1'b1;
      put_beat(1'b1, 1'b1, 1'b0, desc, 32'd0);
      ch_empty = 1'b0;
    end
  endtask

  // frame of symbols, P2 first; errors drawn with probability err_pct
  task automatic send_frame(int nsym, int np2, int bank, int err_pct, bit mark_last);
    int kind;
    for (int l = 0; l < nsym; l++) begin
      kind = GOOD;
      if ($urandom_range(99, 0) < err_pct) kind = $urandom_range(ABORT, EXCESS);
      send_symbol(l, (l < np2), (l == 0), mark_last && (l == nsym - 1), bank, kind);
      if (stop_drive) return;
    end
  endtask

  // wait until every expected beat is out, then compare the events
  task automatic drain(string what);
    int n = 0;
    while (expected_q.size() != 0 && n < DRAIN_CYCLES) begin
      @(negedge clk);
      n++;
    end
    n = 0;
    while ((pmap_report_q.size() != 0 || pmap_drop_sym) && n < DRAIN_CYCLES) begin
      @(negedge clk);
      n++;
    end
    repeat (50) @(negedge clk);
    // reports from pmap and drops found here may come in either order
    seen_drops.sort();
    expected_drops.sort();
    if (expected_q.size() != 0) begin
      $error("%s: %0d beats never came out", what, expected_q.size());
      errors++;
      expected_q.delete();
    end
    if (seen_drops.size() != expected_drops.size()) begin
      $error("%s: %0d dropped symbols reported, %0d expected", what, seen_drops.size(),
             expected_drops.size());
      errors++;
    end else begin
      foreach (seen_drops[i]) begin
        if (seen_drops[i] != expected_drops[i]) begin
          $error("%s: drop %0d reports %0d cells, expected %0d", what, i, seen_drops[i],
                 expected_drops[i]);
          errors++;
        end
      end
    end
    if (seen_count_errs != expected_count_errs || seen_cfg_errs != expected_cfg_errs) begin
      $error("%s: count errors %0d/%0d, config errors %0d/%0d", what, seen_count_errs,
             expected_count_errs, seen_cfg_errs, expected_cfg_errs);
      errors++;
    end
    // only a symbol still stored keeps its slot
    if (slot_used != (u_dut.old_stored_q ? (DLN_SLOTS'(1) << u_dut.old_slot_q) : '0)) begin
      $error("%s: slots %b still in use, stored %0d", what, slot_used, u_dut.old_stored_q);
      errors++;
    end
    seen_drops.delete();
    expected_drops.delete();
    seen_count_errs = 0;
    expected_count_errs = 0;
    seen_cfg_errs = 0;
    expected_cfg_errs = 0;
    $display("[%0d] %s: %0d beats, %0d symbols so far", cycle, what, beats_seen, symbols_seen);
  endtask

  task automatic new_banks(int nr, bit indep);
    random_bank(bank_cfg[0], nr, indep);
    random_bank(bank_cfg[1], nr, indep);
    load_bank(0);
    load_bank(1);
  endtask

  function automatic int random_nr();
    int r = $urandom_range(9, 0);
    if (r < 6) return 10;
    if (r < 8) return 11;
    if (r < 9) return 12;
    return 13;
  endfunction

  // PASS LENGTH AGAINST THE CELL COUNT
  // Nr well above log2(Cd) leaves most candidates to be skipped. A frame goes
  // through at full rate with tready high, and each symbol's beats must come
  // out within 2 Cd + 2^(Nr-4) + 16 cycles of its first.
  task automatic pass_length(bit indep, int nr, int cd);
    random_bank(bank_cfg[0], nr, indep);
    bank_cfg[0].cells_data = cd;
    bank_cfg[0].cells_p2 = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    gap_pct = 0;
    ready_pct = 100;
    pass_worst = 0;
    pass_bound = 2 * cd + (1 << (nr - 4)) + 16;
    send_frame(6, 1, 0, 0, 1);
    drain($sformatf("pass length, Nr %0d, %0d cells, %s", nr, cd, indep ? "independent" : "exchange"));
    $display("longest symbol %0d cycles, bound %0d", pass_worst, pass_bound);
    pass_bound = 0;
  endtask

  // SCENARIOS
  task automatic software_reset_with_beat();
    beat_t held;
    int    wait_cycles = 0;
    // fill the output and then hold it
    wait_cycles = 0;
    ready_pct   = 100;
    fork
      send_frame(4, 1, 0, 0, 1);
    join_none
    while (!(m_axis_tvalid && expected_q.size() > 10) && wait_cycles < 200_000) begin
      @(negedge clk);
      wait_cycles++;
    end
    ready_hold_low = 1;
    repeat (20) @(negedge clk);
    if (!m_axis_tvalid) begin
      $error("no beat offered before the software reset");
      errors++;
    end
    held = expected_q[0];
    stop_drive = 1;
    sw_rst = 1'b1;
    @(negedge clk);
    sw_rst = 1'b0;
    wait fork;
    stop_drive = 0;
    ch_valid   = 1'b0;
    expected_q.delete();
    expected_q.push_back(held);
    expected_drops.delete();
    expected_count_errs = 0;
    expected_cfg_errs   = 0;
    seen_drops.delete();
    seen_count_errs = 0;
    seen_cfg_errs   = 0;
    repeat (30) @(negedge clk);
    if (!m_axis_tvalid || m_axis_tdata !== held.tdata) begin
      $error("offered beat lost or changed across the software reset");
      errors++;
    end
    ready_hold_low = 0;
    drain("software reset");
    repeat (2000) @(negedge clk);
    if (m_axis_tvalid) begin
      $error("beat offered after the software reset without new symbols");
      errors++;
    end
  endtask

  // software reset while the output streams; only a beat already offered
  // and not taken may follow
  task automatic software_reset_streaming();
    beat_t held;
    bit    keep;
    ready_pct = 80;
    fork
      send_frame(4, 1, 0, 0, 1);
    join_none
    repeat ($urandom_range(6000, 2500)) @(negedge clk);
    #1;
    keep = m_axis_tvalid && !m_axis_tready;
    if (keep) held = expected_q[0];
    stop_drive = 1;
    sw_rst = 1'b1;
    // expectations are cut before the sink can take the offered beat
    expected_q.delete();
    if (keep) expected_q.push_back(held);
    expected_drops.delete();
    expected_count_errs = 0;
    expected_cfg_errs   = 0;
    @(negedge clk);
    #1;
    sw_rst = 1'b0;
    wait fork;
    stop_drive = 0;
    ch_valid   = 1'b0;
    seen_drops.delete();
    seen_count_errs = 0;
    seen_cfg_errs   = 0;
    drain("software reset while streaming");
    ready_pct = 100;
  endtask

  // A reset in mid-stream, then the next frame's first beat offered in the first cycle after the reset
  // ends. A software reset keeps a beat already offered, rst_n clears it.
  task automatic reset_then_beat(bit hard);
    beat_t held;
    bit    keep;
    string what = hard ? "asynchronous reset" : "software reset";
    ready_pct = 80;
    gap_pct   = 0;
    fork
      send_frame(4, 1, 0, 0, 1);
    join_none
    repeat ($urandom_range(6000, 2500)) @(negedge clk);
    #1;
    keep = !hard && m_axis_tvalid && !m_axis_tready;
    if (keep) held = expected_q[0];
    stop_drive = 1;
    if (hard) rst_n = 1'b0;
    else sw_rst = 1'b1;
    expected_q.delete();
    if (keep) expected_q.push_back(held);
    expected_drops.delete();
    expected_count_errs = 0;
    expected_cfg_errs   = 0;
    @(negedge clk);
    wait fork;
    ch_valid = 1'b0;
    if (hard) begin
      repeat (3) begin
        #1;
        if (m_axis_tvalid) begin
          $error("%s: beat offered in reset", what);
          errors++;
        end
        @(negedge clk);
      end
    end
    #1;
    seen_drops.delete();
    seen_count_errs = 0;
    seen_cfg_errs   = 0;
    stop_drive = 0;
    if (hard) rst_n = 1'b1;
    else sw_rst = 1'b0;
    // the driver reads ch_ready as soon as it offers a beat, so the reset's release settles first
    #1;
    fork
      send_frame(3, 1, 0, 0, 1);
    join_none
    #1;
    if (!ch_valid) begin
      $error("%s: no beat offered in the first cycle after it", what);
      errors++;
    end
    wait fork;
    drain($sformatf("%s, beat in the first cycle after", what));
    ready_pct = 100;
  endtask

  // LATE READOUT
  // The output stalls while symbol 1 is written. A late readout of symbol 2
  // must drop 1 and 2 and take their beats at full rate with the output
  // still stalled; 0 and 3 come out whole once the output moves again.
  // With moving set, the output moves again in the cycle of the late report, so the symbols are
  // abandoned while symbol 0 streams out.
  task automatic abandon_symbols(bit indep, bit moving = 0);
    int cd = 2 * DLN_ELASTIC_DEPTH - 100;
    int start;
    int took;
    new_banks(10, indep);
    bank_cfg[0].cells_data = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    last_sent = -1;
    fork
      begin
        send_symbol(0, 0, 1, 0, 0, GOOD);
        send_symbol(1, 0, 0, 0, 0, ABANDON);
        send_symbol(2, 0, 0, 0, 0, ABANDON);
        send_symbol(3, 0, 0, 1, 0, GOOD);
      end
      begin
        repeat (4 * cd + 2000) @(negedge clk);
        if (last_sent != 0 || !ch_valid) begin
          $error("abandon test: the stream is not stalled in symbol 1 (last %0d)", last_sent);
          errors++;
        end
        pmap_late = 1'b1;
        pmap_late_sym = 12'd2;
        if (moving) ready_hold_low = 0;
        @(negedge clk);
        pmap_late = 1'b0;
        start = cycle;
        while (last_sent < 2 && cycle - start < 8 * cd) @(negedge clk);
        took = cycle - start;
        if (last_sent < 2 || took > 2 * cd + 50) begin
          $error("abandon test: symbols 1 and 2 taken in %0d cycles (last %0d)", took, last_sent);
          errors++;
        end
        repeat (200) @(negedge clk);
        ready_hold_low = 0;
      end
    join
    drain($sformatf("abandon, %s%s", indep ? "independent" : "exchange", moving ? ", output moving" : ""));
  endtask

  // LATE SYMBOL WITH NO DATA CELL
  // As above, but symbol 2 has no data cell, so its stream is chest's empty
  // beat alone. The beats are taken at full rate up to that beat, which ends
  // symbol 2 with its drop, and symbol 3 comes out whole.
  task automatic abandon_no_data(bit indep);
    int cd = 2 * DLN_ELASTIC_DEPTH - 100;
    int start;
    int ends_before;
    new_banks(10, indep);
    bank_cfg[0].cells_data = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    last_sent = -1;
    ends_before = ends_seen;
    fork
      begin
        send_symbol(0, 0, 1, 0, 0, GOOD);
        send_symbol(1, 0, 0, 0, 0, ABANDON);
        send_symbol(2, 0, 0, 0, 0, NODATA_LATE);
        send_symbol(3, 0, 0, 1, 0, GOOD);
      end
      begin
        repeat (4 * cd + 2000) @(negedge clk);
        if (last_sent != 0 || !ch_valid) begin
          $error("no-data abandon: the stream is not stalled in symbol 1 (last %0d)", last_sent);
          errors++;
        end
        pmap_late = 1'b1;
        pmap_late_sym = 12'd2;
        @(negedge clk);
        pmap_late = 1'b0;
        start = cycle;
        while (last_sent < 2 && cycle - start < 8 * cd) @(negedge clk);
        if (last_sent < 2 || cycle - start > 2 * cd + 50) begin
          $error("no-data abandon: symbols 1 and 2 taken in %0d cycles (last %0d)", cycle - start, last_sent);
          errors++;
        end
        repeat (200) @(negedge clk);
        ready_hold_low = 0;
      end
    join
    drain(indep ? "no-data abandon, independent" : "no-data abandon, exchange");
    if (ends_seen != ends_before + 4) begin
      $error("no-data abandon: %0d symbol ends, expected 4", ends_seen - ends_before);
      errors++;
    end
  endtask

  // WARM SYMBOLS
  // With the output stalled, the symbols before the first output frame are
  // taken at one beat a cycle and count nothing, one of them also through a
  // late readout. Each ends its bank's use at its last carrier, except the
  // one taken back, whose abort beat leaves the end to pmap. The frame after
  // them comes out whole.
  task automatic warm_symbols(bit indep);
    int cd;
    int start;
    int took;
    int ends_before;
    new_banks(10, indep);
    cd = bank_cfg[0].cells_data;
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    ends_before = ends_seen;
    start = cycle;
    fork
      begin
        send_symbol(3, 0, 0, 0, 0, WARM);
        send_symbol(4, 0, 0, 0, 0, WARM_ABORT);
        send_symbol(5, 0, 0, 0, 0, WARM);
        send_symbol(6, 0, 0, 0, 0, WARM);
      end
      begin
        while (last_sent != 5) @(negedge clk);
        pmap_late = 1'b1;
        pmap_late_sym = 12'd6;
        @(negedge clk);
        pmap_late = 1'b0;
      end
    join
    took = cycle - start;
    if (took > 4 * cd + 100) begin
      $error("warm symbols: %0d cells taken in %0d cycles with the output stalled", 4 * cd, took);
      errors++;
    end
    repeat (20) @(negedge clk);
    if (ends_seen != ends_before + 3 || m_axis_tvalid) begin
      $error("warm symbols: %0d symbol ends, expected 3, output valid %b", ends_seen - ends_before,
             m_axis_tvalid);
      errors++;
    end
    ready_hold_low = 0;
    send_frame(4, 1, 0, 0, 1);
    drain(indep ? "warm symbols, independent" : "warm symbols, exchange");
    if (ends_seen != ends_before + 7) begin
      $error("warm symbols: %0d symbol ends after the frame, expected 7", ends_seen - ends_before);
      errors++;
    end
  endtask

  // TAKE-BACK
  // A symbol that sync takes back while it waits whole in the cell buffer is
  // dropped there without a cell or a count: in the exchange mode while it
  // waits for its successor, and in both modes when the take-back comes before
  // it is stored as a frame's last symbol. Its bank's use ended when it was
  // written, so the take-back ends nothing.
  task automatic take_back(bit indep);
    int ends_before;
    new_banks(10, indep);
    gap_pct = 0;
    ready_pct = 100;
    ends_before = ends_seen;
    send_symbol(0, 1, 1, 0, 0, GOOD);
    if (!indep) begin
      send_symbol(1, 0, 0, 0, 0, TAKEN);
      while (!(u_dut.fdi_state_q == 3'd1 && u_dut.old_symidx_q == 12'd1)) @(negedge clk);
      take(1);
    end else begin
      send_symbol(1, 0, 0, 0, 0, GOOD);
    end
    send_symbol(2, 0, 0, 0, 0, GOOD);
    take_on_send[3] = 1'b1;
    send_symbol(3, 0, 0, 1, 0, TAKEN);
    repeat (40) @(negedge clk);
    send_frame(3, 1, 1, 0, 1);
    drain(indep ? "take-back, independent" : "take-back, exchange");
    if (ends_seen != ends_before + 7) begin
      $error("take-back: %0d symbol ends, expected 7", ends_seen - ends_before);
      errors++;
    end
  endtask

  // TAKE-BACK OF A SYMBOL BEING WRITTEN
  // The output stalls while symbol 1 is written in the exchange with symbol 0.
  // A take-back of symbol 1 during the stalled write drops it when its write
  // ends; symbol 0 and symbol 2 come out whole.
  task automatic take_back_stalled();
    int cd = 2 * DLN_ELASTIC_DEPTH - 100;
    int ends_before;
    new_banks(10, 0);
    bank_cfg[0].cells_data = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    last_sent = -1;
    ends_before = ends_seen;
    fork
      begin
        send_symbol(0, 0, 1, 0, 0, GOOD);
        send_symbol(1, 0, 0, 0, 0, TAKEN);
        send_symbol(2, 0, 0, 1, 0, GOOD);
      end
      begin
        repeat (4 * cd + 2000) @(negedge clk);
        if (last_sent != 0 || !ch_valid) begin
          $error("stalled take-back: the stream is not stalled in symbol 1 (last %0d)", last_sent);
          errors++;
        end
        take(1);
        repeat (200) @(negedge clk);
        ready_hold_low = 0;
      end
    join
    drain("take-back during a stalled write");
    if (ends_seen != ends_before + 3) begin
      $error("stalled take-back: %0d symbol ends, expected 3", ends_seen - ends_before);
      errors++;
    end
  endtask

  // TAKE-BACK BEFORE ITS SYMBOL ARRIVES
  // Symbol 0, a frame of its own, is read out under a stalled output, and
  // the short symbol 1 waits whole in front of the input meanwhile, when sync
  // takes it back. Symbol 1 must be dropped without a cell or a count, and
  // symbol 2 comes out whole. Each of the three ends its bank's use once,
  // symbol 1 when it is written.
  task automatic take_back_waiting();
    int cd = 2 * DLN_ELASTIC_DEPTH - 100;
    int ends_before;
    new_banks(10, 0);
    bank_cfg[0].cells_data = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    bank_cfg[1].cells_data = $urandom_range(90, 40);
    bank_cfg[1].cells_p2 = bank_cfg[1].cells_data;
    build_sequences(bank_cfg[1]);
    load_bank(1);
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    last_sent = -1;
    ends_before = ends_seen;
    fork
      begin
        send_symbol(0, 0, 1, 1, 0, GOOD);
        send_symbol(1, 0, 1, 0, 1, TAKEN);
        send_symbol(2, 0, 0, 1, 1, GOOD);
      end
      begin
        repeat (4 * cd + 2000) @(negedge clk);
        if (last_sent != 0 || !ch_valid || !m_axis_tvalid) begin
          $error("waiting take-back: symbol 1 is not held at the input (last %0d)", last_sent);
          errors++;
        end
        take(1);
        repeat (220) @(negedge clk);
        ready_hold_low = 0;
      end
    join
    drain("take-back before its symbol arrives");
    if (ends_seen != ends_before + 3) begin
      $error("waiting take-back: %0d symbol ends, expected 3", ends_seen - ends_before);
      errors++;
    end
  endtask

  // TAKE-BACK, THEN A LATE READOUT
  // Symbol 1 is taken back, then dropped with symbol 2 when the readout of
  // symbol 2 is found late. A symbol taken back counts nothing, so only
  // symbol 2 is a drop, and 0 and 3 come out whole. Without waiting, symbol 1
  // is taken back while its exchange with symbol 0 is stalled. With waiting,
  // the short symbol 1 waits whole in front of the input behind symbol 0's
  // stalled read pass when it is taken back.
  task automatic take_back_abandoned(bit waiting);
    int cd = 2 * DLN_ELASTIC_DEPTH - 100;
    int late_bank = waiting ? 1 : 0;
    int ends_before;
    string what = waiting ? "take-back of a waiting symbol, then a late readout" : "take-back, then a late readout";
    new_banks(10, 0);
    bank_cfg[0].cells_data = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    bank_cfg[1].cells_data = $urandom_range(90, 40);
    bank_cfg[1].cells_p2 = bank_cfg[1].cells_data;
    build_sequences(bank_cfg[1]);
    load_bank(1);
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    last_sent = -1;
    ends_before = ends_seen;
    fork
      begin
        send_symbol(0, 0, 1, waiting, 0, GOOD);
        send_symbol(1, 0, waiting, 0, late_bank, TAKEN);
        send_symbol(2, 0, 0, 0, late_bank, ABANDON);
        send_symbol(3, 0, 0, 1, late_bank, GOOD);
      end
      begin
        repeat (4 * cd + 2000) @(negedge clk);
        if (last_sent != 0 || !ch_valid || !m_axis_tvalid) begin
          $error("%s: symbol 1 is not held at the input (last %0d)", what, last_sent);
          errors++;
        end
        take(1);
        repeat (40) @(negedge clk);
        pmap_late = 1'b1;
        pmap_late_sym = 12'd2;
        @(negedge clk);
        pmap_late = 1'b0;
        while (last_sent < 2) @(negedge clk);
        repeat (200) @(negedge clk);
        ready_hold_low = 0;
      end
    join
    drain(what);
    if (ends_seen != ends_before + 4) begin
      $error("%s: %0d symbol ends, expected 4", what, ends_seen - ends_before);
      errors++;
    end
  endtask

  // LATE READOUT OF AN EXTRA CELL THAT PMAP ABORTS
  // The output stalls while symbol 1 is written. Symbol 1 carries extra data
  // cells and its readout is then aborted, so pmap leaves its end to fdi. A
  // late readout of symbol 2 drops 1 and 2 before fdi reaches symbol 1's
  // extra cell. Symbol 1 must end once, at its first extra cell, and count
  // one drop of its programmed cells, or none when sync has taken it back.
  // Symbols 0 and 3 come out whole.
  task automatic abandon_extra(bit indep, bit taken);
    int cd = 2 * DLN_ELASTIC_DEPTH - 100;
    int ends_before;
    string what = $sformatf("late readout after an extra cell%s, %s", taken ? ", taken back" : "",
                            indep ? "independent" : "exchange");
    new_banks(10, indep);
    bank_cfg[0].cells_data = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    last_sent = -1;
    ends_before = ends_seen;
    fork
      begin
        send_symbol(0, 0, 1, 0, 0, GOOD);
        send_symbol(1, 0, 0, 0, 0, taken ? LATE_EXTRA_TAKEN : LATE_EXTRA);
        send_symbol(2, 0, 0, 0, 0, ABANDON);
        send_symbol(3, 0, 0, 1, 0, GOOD);
      end
      begin
        repeat (4 * cd + 2000) @(negedge clk);
        if (last_sent != 0 || !ch_valid || u_dut.pass_step_q >= 15'(cd)) begin
          $error("%s: the stream is not stalled in symbol 1 (last %0d)", what, last_sent);
          errors++;
        end
        if (taken) take(1);
        pmap_late = 1'b1;
        pmap_late_sym = 12'd2;
        @(negedge clk);
        pmap_late = 1'b0;
        while (last_sent < 2) @(negedge clk);
        repeat (200) @(negedge clk);
        ready_hold_low = 0;
      end
    join
    drain(what);
    if (ends_seen != ends_before + 4) begin
      $error("%s: %0d symbol ends, expected 4", what, ends_seen - ends_before);
      errors++;
    end
  endtask

  // TAKE-BACK OF A SYMBOL THAT NEVER ARRIVES
  // Symbol 1 is taken back and discarded upstream, so its slot is released
  // without reaching fdi. The next frame's symbol 1, of the same bank, follows
  // at once and must come out whole, since a take-back names a slot and the
  // release cleared its cancel bit.
  task automatic take_back_reused();
    int slot;
    int ends_before;
    new_banks(10, 0);
    gap_pct = 0;
    ready_pct = 100;
    ends_before = ends_seen;
    send_symbol(0, 1, 1, 0, 0, GOOD);
    slot_alloc(1, slot);
    take(1);
    repeat (4) @(negedge clk);
    slot_release(slot);
    send_symbol(2, 0, 0, 1, 0, GOOD);
    send_symbol(0, 1, 1, 0, 0, GOOD);
    send_symbol(1, 0, 0, 0, 0, GOOD);
    send_symbol(2, 0, 0, 1, 0, GOOD);
    drain("take-back of a symbol discarded upstream, then the same index");
    if (ends_seen != ends_before + 5) begin
      $error("reused take-back: %0d symbol ends, expected 5", ends_seen - ends_before);
      errors++;
    end
  endtask

  // FOUR TAKE-BACKS AT ONCE
  // With the output stalled under symbol 0, symbols 1 to 4 take their slots
  // and are all taken back in one cycle, more than the three take-backs that
  // fdi could once keep. None of them comes out and none is counted, while 0
  // and 5 come out whole. Each of the six ends its bank's use once.
  task automatic take_back_many();
    int cd = 2 * DLN_ELASTIC_DEPTH - 100;
    int slot;
    int ends_before;
    new_banks(10, 0);
    bank_cfg[0].cells_data = cd;
    build_sequences(bank_cfg[0]);
    load_bank(0);
    bank_cfg[1].cells_data = $urandom_range(90, 40);
    bank_cfg[1].cells_p2 = bank_cfg[1].cells_data;
    build_sequences(bank_cfg[1]);
    load_bank(1);
    gap_pct = 0;
    ready_pct = 100;
    ready_hold_low = 1;
    last_sent = -1;
    ends_before = ends_seen;
    send_symbol(0, 0, 1, 1, 0, GOOD);
    for (int l = 1; l <= 4; l++) begin
      slot_alloc(l, slot);
      slot_preset[l] = 1'b1;
    end
    for (int l = 1; l <= 4; l++) take(l);
    if ($countones(sync_slot_cancel) != 4) begin
      $error("four take-backs: %0d cancel bits set", $countones(sync_slot_cancel));
      errors++;
    end
    fork
      begin
        send_symbol(1, 0, 1, 0, 1, TAKEN);
        send_symbol(2, 0, 0, 0, 1, TAKEN);
        send_symbol(3, 0, 0, 0, 1, TAKEN);
        send_symbol(4, 0, 0, 0, 1, TAKEN);
        send_symbol(5, 0, 0, 1, 1, GOOD);
      end
      begin
        repeat (4 * cd + 2000) @(negedge clk);
        ready_hold_low = 0;
      end
    join
    drain("four take-backs at once");
    if (ends_seen != ends_before + 6) begin
      $error("four take-backs: %0d symbol ends, expected 6", ends_seen - ends_before);
      errors++;
    end
  endtask

  // TAKE-BACK BEFORE THE EXCHANGE STARTS
  // Symbol 0 waits in the cell buffer for its successor. The take-back comes
  // in the cycle after fdi has taken symbol 1's settings and before it starts
  // the exchange. Symbol 0 must be dropped without a cell or a count, symbol 1
  // written on its own, and 1 and 2 come out whole.
  task automatic take_back_at_exchange();
    int ends_before;
    new_banks(10, 0);
    gap_pct = 0;
    ready_pct = 100;
    ends_before = ends_seen;
    send_symbol(0, 0, 1, 0, 0, TAKEN);
    fork
      begin
        send_symbol(1, 0, 0, 0, 0, GOOD);
        send_symbol(2, 0, 0, 1, 0, GOOD);
      end
      begin
        while (!(u_dut.fdi_state_q == 3'd2 && u_dut.old_stored_q && u_dut.old_symidx_q == 12'd0)) begin
          @(negedge clk);
        end
        take(0);
      end
    join
    drain("take-back between the next symbol's settings and the exchange");
    if (ends_seen != ends_before + 3) begin
      $error("take-back at the exchange: %0d symbol ends, expected 3", ends_seen - ends_before);
      errors++;
    end
  endtask

  // REFUSED SYMBOLS THAT END ELSEWHERE
  // Symbols of a bank whose Nr is out of range are refused here. One whose
  // readout pmap aborts, before or after its first cell, ends its bank's use
  // with pmap's drop and never here. One with an extra cell ends here at that
  // cell, also when pmap aborts it afterwards, since pmap leaves such a symbol
  // to fdi. One whose own readout is found late while it is discarded ends
  // here once. The refused symbols output nothing, and the frame around them
  // comes out whole.
  task automatic refused_ends();
    int ends_before;
    new_banks(10, 0);
    bank_cfg[1] = bank_cfg[0];
    bank_cfg[1].nr = 9;
    load_bank(1);
    gap_pct = 0;
    ready_pct = 100;
    ends_before = ends_seen;
    send_symbol(0, 1, 1, 0, 0, GOOD);
    send_symbol(1, 0, 0, 0, 1, BADCFG_ABORT);
    send_symbol(2, 0, 0, 0, 1, BADCFG_EMPTY);
    send_symbol(3, 0, 0, 0, 1, BADCFG_EXTRA);
    fork
      send_symbol(4, 0, 0, 0, 1, BADCFG);
      begin
        while (!(u_dut.fdi_state_q == 3'd5 && ch_desc[DLN_DESC_SYM_LSB+:12] == 12'd4)) @(negedge clk);
        repeat ($urandom_range(200, 20)) @(negedge clk);
        pmap_late = 1'b1;
        pmap_late_sym = 12'd4;
        @(negedge clk);
        pmap_late = 1'b0;
      end
    join
    send_symbol(5, 0, 0, 0, 1, BADCFG);
    send_symbol(6, 0, 0, 0, 0, GOOD);
    send_symbol(7, 0, 0, 1, 0, GOOD);
    drain("refused symbols that end elsewhere");
    if (ends_seen != ends_before + 6) begin
      $error("refused symbols: %0d symbol ends, expected 6", ends_seen - ends_before);
      errors++;
    end
  endtask

  initial begin
    int nseg;
    if (!$value$plusargs("SEGMENTS=%d", nseg)) nseg = 14;
    // a falling edge, so the asynchronous reset takes hold at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // in-place exchange, steady stream
    new_banks(10, 0);
    send_frame(5, 1, 0, 0, 1);
    drain("exchange frame");

    // linear write and read-out pass
    new_banks(10, 1);
    send_frame(5, 2, 1, 0, 1);
    drain("independent frame");

    // errors inside a frame, both modes
    for (int mode = 0; mode < 2; mode++) begin
      new_banks(10, mode[0]);
      gap_pct   = 20;
      ready_pct = 70;
      send_frame(8, 1, 0, 0, 0);
      send_symbol(8, 0, 0, 0, 0, EXCESS);
      send_symbol(9, 0, 0, 0, 0, GOOD);
      send_symbol(10, 0, 0, 0, 0, SHORT);
      send_symbol(11, 0, 0, 0, 0, GOOD);
      send_symbol(12, 0, 0, 0, 0, ABORT);
      send_symbol(13, 0, 0, 0, 0, GOOD);
      send_symbol(14, 0, 0, 1, 0, GOOD);
      drain(mode ? "independent errors" : "exchange errors");
    end

    // a report from pmap in the cycle of a drop found here
    new_banks(10, 0);
    wait_for_own = 1;
    send_symbol(0, 0, 1, 0, 0, GOOD);
    send_symbol(1, 0, 0, 0, 0, ABORT);
    send_symbol(2, 0, 0, 0, 0, EXCESS);
    send_symbol(3, 0, 0, 0, 0, GOOD);
    send_symbol(4, 0, 0, 0, 0, EMPTY);
    send_symbol(5, 0, 0, 0, 0, SHORT);
    send_symbol(6, 0, 0, 1, 0, GOOD);
    drain("pmap report meets a mismatch");
    wait_for_own = 0;
    if (reports_met != 2) begin
      $error("%0d pmap reports met a mismatch drop, expected 2", reports_met);
      errors++;
    end

    // a symbol with no data cell, and a warm one, each ended by the empty beat
    new_banks(10, 0);
    begin
      int ends_before;
      ends_before = ends_seen;
      send_symbol(0, 0, 1, 0, 0, GOOD);
      send_symbol(1, 0, 0, 0, 0, GOOD);
      send_symbol(2, 0, 0, 0, 0, NODATA);
      send_symbol(3, 0, 0, 0, 0, GOOD);
      send_symbol(4, 0, 0, 1, 0, GOOD);
      drain("symbol with no data cell");
      if (ends_seen != ends_before + 5) begin
        $error("no data cell: %0d symbol ends, expected 5", ends_seen - ends_before);
        errors++;
      end
    end

    // parity repeats: a symbol aborted before its first cell, then a gap in l
    new_banks(10, 0);
    send_symbol(0, 0, 1, 0, 0, GOOD);
    send_symbol(1, 0, 0, 0, 0, GOOD);
    send_symbol(2, 0, 0, 0, 0, GOOD);
    send_symbol(3, 0, 0, 0, 0, EMPTY);
    send_symbol(4, 0, 0, 0, 0, GOOD);
    send_symbol(6, 0, 0, 0, 0, GOOD);
    send_symbol(7, 0, 0, 0, 0, GOOD);
    send_symbol(8, 0, 0, 1, 0, GOOD);
    drain("parity repeats");

    // bank change inside a frame, same cell count, other sequence
    new_banks(10, 0);
    bank_cfg[1].cells_data = bank_cfg[0].cells_data;
    build_sequences(bank_cfg[1]);
    load_bank(1);
    send_symbol(0, 0, 1, 0, 0, GOOD);
    send_symbol(1, 0, 0, 0, 0, GOOD);
    send_symbol(2, 0, 0, 0, 1, GOOD);
    send_symbol(3, 0, 0, 0, 1, GOOD);
    send_symbol(4, 0, 0, 0, 0, GOOD);
    send_symbol(5, 0, 0, 0, 1, GOOD);
    send_symbol(6, 0, 0, 1, 1, GOOD);
    drain("bank change");

    // stop without a frame end
    new_banks(11, 0);
    send_frame(3, 1, 1, 0, 0);
    repeat (100) @(negedge clk);
    sync_stop = 1'b1;
    @(negedge clk);
    sync_stop = 1'b0;
    drain("stop flush");

    // configuration refused
    new_banks(10, 0);
    bank_cfg[1] = bank_cfg[0];
    bank_cfg[1].nr = 9;
    load_bank(1);
    send_symbol(0, 1, 1, 0, 1, BADCFG);
    send_frame(3, 1, 0, 0, 1);
    drain("configuration error");

    // few cells against a long sequence, both modes
    for (int nr = 12; nr <= 15; nr++) begin
      pass_length(1'b0, nr, $urandom_range(720, 680));
      pass_length(1'b1, nr, $urandom_range(720, 680));
    end
    pass_length(1'b0, 15, $urandom_range(4, 1));
    pass_length(1'b1, 15, $urandom_range(4, 1));

    // random segments with bank changes, errors and backpressure
    for (int seg = 0; seg < nseg; seg++) begin
      automatic int b = seg % 2;
      random_bank(bank_cfg[b], random_nr(), $urandom_range(1, 0));
      load_bank(b);
      gap_pct   = $urandom_range(60, 0);
      ready_pct = $urandom_range(100, 25);
      fork
        send_frame($urandom_range(6, 2), $urandom_range(2, 1), b, 15, $urandom_range(3, 0) != 0);
        begin
          // long stall, fills the elastic buffer
          if ($urandom_range(2, 0) == 0) begin
            repeat ($urandom_range(3000, 500)) @(negedge clk);
            ready_hold_low = 1;
            repeat ($urandom_range(6000, 2000)) @(negedge clk);
            ready_hold_low = 0;
          end
        end
      join
      if ($urandom_range(1, 0) == 0) begin
        sync_stop = 1'b1;
        @(negedge clk);
        sync_stop = 1'b0;
        drain($sformatf("segment %0d", seg));
      end
    end
    sync_stop = 1'b1;
    @(negedge clk);
    sync_stop = 1'b0;
    gap_pct   = 0;
    drain("random segments");

    // late readouts, both modes
    abandon_symbols(1'b0);
    abandon_symbols(1'b1);
    abandon_symbols(1'b0, 1'b1);
    abandon_symbols(1'b1, 1'b1);
    abandon_no_data(1'b0);
    abandon_no_data(1'b1);
    abandon_extra(1'b0, 1'b0);
    abandon_extra(1'b1, 1'b0);
    abandon_extra(1'b0, 1'b1);

    // symbols before the first output frame, both modes
    warm_symbols(1'b0);
    warm_symbols(1'b1);
    take_back(1'b0);
    take_back(1'b1);
    take_back_stalled();
    take_back_waiting();
    take_back_abandoned(1'b0);
    take_back_abandoned(1'b1);
    take_back_reused();
    take_back_many();
    take_back_at_exchange();
    refused_ends();

    // software reset while a beat waits
    new_banks(10, 0);
    software_reset_with_beat();
    send_frame(3, 1, 0, 0, 1);
    drain("after software reset");
    for (int n = 0; n < 4; n++) begin
      software_reset_streaming();
      send_frame(3, 1, 0, 0, 1);
      drain("after software reset while streaming");
    end

    // either reset in mid-stream, with a beat in the first cycle after it
    for (int n = 0; n < 4; n++) reset_then_beat(n[0]);

    if (errors + slot_errors != 0) $fatal(1, "%0d errors", errors + slot_errors);
    $display("%0d symbols, %0d beats checked", symbols_seen, beats_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
