`timescale 1ns / 1ps

// Unit testbench of dln_chest: carrier stream from a real-arithmetic
// transmitter and channel, checked against a real-arithmetic receiver model.
module tb_chest;

  localparam integer FFT_MAX_LOG2 = 13;
  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer WATCHDOG_CYCLES = 20_000_000;
  localparam real PI = 3.14159265358979;

  // DUT SIGNALS
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  sw_rst = 1'b0;
  logic [ DLN_SYM_W-1:0] cfg_sym0 = '0;
  logic [ DLN_SYM_W-1:0] cfg_sym1 = '0;
  logic                  pm_valid = 1'b0;
  wire                   pm_ready;
  logic [          23:0] pm_cell = '0;
  logic [           2:0] pm_type = '0;
  logic                  pm_ref = 1'b0;
  logic [           1:0] pm_boost = '0;
  logic [          14:0] pm_carrier = '0;
  logic                  pm_first = 1'b0;
  logic                  pm_last = 1'b0;
  logic                  pm_abort = 1'b0;
  logic [DLN_DESC_STREAM_W-1:0] pm_desc = '0;
  wire                   ch_valid;
  logic                  ch_ready = 1'b0;
  wire  [          11:0] ch_i;
  wire  [          11:0] ch_q;
  wire  [           7:0] ch_csi;
  wire                   ch_first;
  wire                   ch_last;
  wire                   ch_abort;
  wire                   ch_empty;
  wire  [DLN_DESC_STREAM_W-1:0] ch_desc;
  wire                   ch_tap_valid;
  wire  [          14:0] ch_tap_carrier;
  wire  [          23:0] ch_tap_est;
  wire                   ch_tap_first;
  wire                   ch_tap_last;
  wire  [          31:0] ch_tap_desc;
  wire                   chest_cfg_err;
  wire  [ DLN_SLOTS-1:0] chest_slot_free;

  always #5 clk = ~clk;

  dln_chest #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_rst        (sw_rst),
      .cfg_sym0      (cfg_sym0),
      .cfg_sym1      (cfg_sym1),
      .pm_valid      (pm_valid),
      .pm_ready      (pm_ready),
      .pm_cell       (pm_cell),
      .pm_type       (pm_type),
      .pm_ref        (pm_ref),
      .pm_boost      (pm_boost),
      .pm_carrier    (pm_carrier),
      .pm_first      (pm_first),
      .pm_last       (pm_last),
      .pm_abort      (pm_abort),
      .pm_desc       (pm_desc),
      .ch_valid      (ch_valid),
      .ch_ready      (ch_ready),
      .ch_i          (ch_i),
      .ch_q          (ch_q),
      .ch_csi        (ch_csi),
      .ch_first      (ch_first),
      .ch_last       (ch_last),
      .ch_abort      (ch_abort),
      .ch_empty      (ch_empty),
      .ch_desc       (ch_desc),
      .ch_tap_valid  (ch_tap_valid),
      .ch_tap_carrier(ch_tap_carrier),
      .ch_tap_est    (ch_tap_est),
      .ch_tap_first  (ch_tap_first),
      .ch_tap_last   (ch_tap_last),
      .ch_tap_desc   (ch_tap_desc),
      .chest_cfg_err (chest_cfg_err),
      .chest_slot_free(chest_slot_free)
  );

  // CONFIGURATION
  typedef struct {
    int dx;
    int dy;
    int dp2;
    int c;
    int ksp;
    int boost[4];   // 1/A x 65536, by DLN_BOOST_*
    int csi_shift;
    bit cubic;
    int filter;     // CHEST.FILTER code
    int shift;
    bit tr_enable;
    int cp[$];
    int tr[$];
  } chest_cfg_t;

  chest_cfg_t cfg[2];

  function automatic logic [DLN_SYM_W-1:0] pack_cfg(chest_cfg_t c);
    logic [DLN_SYM_W-1:0] v = '0;
    v[32*DLN_S_PILOT+:32] = {7'd0, c.tr_enable, 2'd0, c.dp2[5:0], 3'd0, c.dy[4:0], 2'd0, c.dx[5:0]};
    v[32*DLN_S_CARRIERS+:32] = {1'b0, c.c[14:0], 16'd0};
    v[32*DLN_S_SPOFF+:32] = {17'd0, c.ksp[14:0]};
    v[32*DLN_S_BOOST01+:32] = {c.boost[1][15:0], c.boost[0][15:0]};
    v[32*DLN_S_BOOST23+:32] = {c.boost[3][15:0], c.boost[2][15:0]};
    v[32*DLN_S_CHEST+:32] = {18'd0, c.csi_shift[5:0], 1'b0, c.shift[2:0], 1'b0, c.filter[1:0], c.cubic};
    return v;
  endfunction

  function automatic void random_cfg(ref chest_cfg_t c);
    int n;
    int k;
    c.dx  = $urandom_range(12, 2);
    c.dy  = $urandom_range(64 / c.dx > 8 ? 8 : 64 / c.dx, 1);
    c.dp2 = $urandom_range(12, 2);
    c.c   = $urandom_range(900, 300);
    c.ksp = $urandom_range(200, 0);
    for (int t = 0; t < 4; t++) c.boost[t] = $urandom_range(60000, 26000);
    c.csi_shift = $urandom_range(20, 8);
    c.tr_enable = $urandom_range(1, 0);
    c.cubic = 0;
    c.filter = 0;
    c.shift = 0;
    c.cp.delete();
    c.tr.delete();
    n = $urandom_range(24, 4);
    k = 0;
    while (c.cp.size() < n) begin
      k += $urandom_range(60, 3);
      if (k >= c.c - 1) break;
      c.cp.push_back(k);
    end
    k = 0;
    while (c.tr.size() < 8) begin
      k += $urandom_range(90, 5);
      if (k >= c.c - 1) break;
      c.tr.push_back(k);
    end
  endfunction

  // CARRIER TYPES, by the first rule that matches
  function automatic int carrier_type(chest_cfg_t c, int l, bit p2, int k);
    if (p2) begin
      if ((c.dp2 != 0 && k % c.dp2 == 0) || k == c.c - 1) return DLN_CT_P2;
    end else begin
      if (k == 0 || k == c.c - 1) return DLN_CT_EDGE;
      if ((k + c.ksp) % (c.dx * c.dy) == c.dx * (l % c.dy)) return DLN_CT_SP;
    end
    foreach (c.cp[i]) if (c.cp[i] == k) return DLN_CT_CP;
    if (c.tr_enable) foreach (c.tr[i]) if (c.tr[i] == k) return DLN_CT_TR;
    return DLN_CT_DATA;
  endfunction

  function automatic int boost_index(int t);
    case (t)
      DLN_CT_SP: return DLN_BOOST_SP;
      DLN_CT_CP: return DLN_BOOST_CP;
      DLN_CT_EDGE: return DLN_BOOST_EDGE;
      default: return DLN_BOOST_P2;
    endcase
  endfunction

  function automatic bit is_pilot(int t);
    return t == DLN_CT_SP || t == DLN_CT_CP || t == DLN_CT_EDGE || t == DLN_CT_P2;
  endfunction

  // CHANNEL
  // taps in samples of a 1K symbol; a slow gain and phase drift per symbol
  // makes estimates held on the grid differ from fresh ones
  real chan_gain[$];
  int chan_delay[$];
  real chan_phase[$];
  real noise_sigma = 0.0;
  real base_amp = 2400.0;
  int step_at = 1 << 30;  // symbol index from which the channel steps
  real step_gain = 1.0;
  real step_phase = 0.0;

  function automatic void channel(int k, int l, output real hr, output real hi);
    real drift_phase = 0.04 * l;
    real drift_gain = 1.0 + 0.05 * $sin(0.7 * l);
    real ang;
    real rot_r;
    hr = 0.0;
    hi = 0.0;
    foreach (chan_gain[i]) begin
      ang = chan_phase[i] - 2.0 * PI * k * chan_delay[i] / 1024.0;
      hr += chan_gain[i] * $cos(ang);
      hi += chan_gain[i] * $sin(ang);
    end
    ang = drift_phase;
    if (l >= step_at) begin
      ang += step_phase;
      drift_gain *= step_gain;
    end
    rot_r = hr * $cos(ang) - hi * $sin(ang);
    hi = hr * $sin(ang) + hi * $cos(ang);
    hr = rot_r;
    hr *= drift_gain;
    hi *= drift_gain;
  endfunction

  function automatic real gauss();
    real u1 = ($urandom_range(1_000_000, 1)) / 1_000_001.0;
    real u2 = ($urandom_range(1_000_000, 0)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // SYMBOL
  typedef struct {
    int l;
    bit p2;
    int bank;
    int exp;
    int nbeats;  // carriers sent before an abort, or C
    bit abort;
    bit unchecked;  // values outside the model's reach, framing still checked
    bit reinit;  // a P2 symbol before it was dropped unread
    int ctype[$];
    bit ref_bit[$];
    int mant_i[$];
    int mant_q[$];
    real x_i[$];  // transmitted data value
    real x_q[$];
  } symbol_t;

  function automatic int clamp12(real v);
    int r = $rtoi(v >= 0.0 ? v + 0.5 : v - 0.5);
    if (r > 2047) r = 2047;
    if (r < -2047) r = -2047;
    return r;
  endfunction

  function automatic void make_symbol(ref symbol_t s);
    chest_cfg_t c = cfg[s.bank];
    real xr, xi, hr, hi, yr, yi, a;
    int t;
    s.ctype.delete();
    s.ref_bit.delete();
    s.mant_i.delete();
    s.mant_q.delete();
    s.x_i.delete();
    s.x_q.delete();
    for (int k = 0; k < c.c; k++) begin
      t = carrier_type(c, s.l, s.p2, k);
      s.ctype.push_back(t);
      s.ref_bit.push_back($urandom_range(1, 0));
      if (is_pilot(t)) begin
        a  = 65536.0 / c.boost[boost_index(t)];
        xr = a * (s.ref_bit[k] ? -1.0 : 1.0);
        xi = 0.0;
      end else begin
        // 16-QAM of unit mean power
        xr = (2.0 * $urandom_range(3, 0) - 3.0) / $sqrt(10.0);
        xi = (2.0 * $urandom_range(3, 0) - 3.0) / $sqrt(10.0);
      end
      s.x_i.push_back(xr);
      s.x_q.push_back(xi);
      channel(k, s.l, hr, hi);
      yr = base_amp * (xr * hr - xi * hi) + noise_sigma * gauss();
      yi = base_amp * (xr * hi + xi * hr) + noise_sigma * gauss();
      s.mant_i.push_back(clamp12(yr / (2.0 ** s.exp)));
      s.mant_q.push_back(clamp12(yi / (2.0 ** s.exp)));
    end
  endfunction

  // RECEIVER MODEL
  // grid store per carrier in input units; the latest scattered pilot there,
  // or the P2 estimate of the frame
  real grid_r  [int];
  real grid_i  [int];
  // pilot phases of the grid that a symbol cut short left half rewritten
  bit  phase_ok[int];

  typedef struct {
    real eq_i;
    real eq_q;
    real csi;
    bit  valid;
    real h_i;  // estimate in input units
    real h_q;
  } cell_exp_t;

  typedef struct {
    int  carrier;
    real est_i;
    real est_q;
  } tap_exp_t;

  int cubic_cells = 0;  // interpolated by the cubic kernel in the model
  int far_segments = 0;  // evenly spaced, with the next anchor past 64 carriers
  cell_exp_t exp_cells[$];
  tap_exp_t  exp_taps [$];

  task automatic model_symbol(symbol_t s);
    chest_cfg_t c = cfg[s.bank];
    real scale = 2.0 ** s.exp;
    real hr[$], hi[$];
    bit anchor[$];
    int last_anchor;
    int next_anchor;
    real w, den, yr, yi;
    bit sp_usable;
    cell_exp_t ce;
    tap_exp_t  te;
    exp_cells.delete();
    exp_taps.delete();

    // the grid holds an earlier frame's estimates
    if (s.reinit) foreach (phase_ok[p]) phase_ok[p] = 0;

    // anchors
    sp_usable = !s.p2 && phase_ok.exists(s.l % c.dy) && phase_ok[s.l%c.dy];
    for (int k = 0; k < c.c; k++) begin
      real er = 0.0, ei = 0.0;
      bit a = 0;
      bit on_grid = ((k + c.ksp) % c.dx) == 0;
      if (is_pilot(s.ctype[k])) begin
        real g = (s.ref_bit[k] ? -1.0 : 1.0) * c.boost[boost_index(s.ctype[k])] / 65536.0;
        er = s.mant_i[k] * scale * g;
        ei = s.mant_q[k] * scale * g;
        a  = !(c.cubic && s.ctype[k] == DLN_CT_CP && (s.p2 || !on_grid));
        if (k < s.nbeats) begin
          te.carrier = k;
          te.est_i   = er / scale;
          te.est_q   = ei / scale;
          exp_taps.push_back(te);
        end
        if (s.ctype[k] == DLN_CT_SP && c.filter == 1 && sp_usable) begin
          er = grid_r[k] + (er - grid_r[k]) / (2.0 ** c.shift);
          ei = grid_i[k] + (ei - grid_i[k]) / (2.0 ** c.shift);
        end
      end else if (!s.p2 && on_grid && phase_ok[((k+c.ksp)/c.dx)%c.dy]) begin
        er = grid_r[k];
        ei = grid_i[k];
        a  = 1;
      end
      hr.push_back(er);
      hi.push_back(ei);
      anchor.push_back(a);
    end

    // interpolation between anchors, Catmull-Rom on even spacing
    last_anchor = 0;
    for (int k = 0; k < c.c; k++) begin
      int a0, a3, span;
      if (anchor[k]) begin
        last_anchor = k;
        continue;
      end
      next_anchor = k + 1;
      while (!anchor[next_anchor]) next_anchor++;
      span = next_anchor - last_anchor;
      w = real'(k - last_anchor) / real'(span);
      a0 = last_anchor - 1;
      while (a0 >= 0 && !anchor[a0]) a0--;
      a3 = next_anchor + 1;
      while (a3 < c.c && !anchor[a3]) a3++;
      if (c.cubic && span <= 31 && k == last_anchor + 1 && a0 >= 0 && last_anchor - a0 == span &&
          a3 < c.c && a3 - last_anchor > 64)
        far_segments++;
      if (c.cubic && span <= 31 && a0 >= 0 && last_anchor - a0 == span && a3 < c.c &&
          a3 - next_anchor == span) begin
        real c0 = (-w * w * w + 2.0 * w * w - w) / 2.0;
        real c1 = (3.0 * w * w * w - 5.0 * w * w + 2.0) / 2.0;
        real c2 = (-3.0 * w * w * w + 4.0 * w * w + w) / 2.0;
        real c3 = (w * w * w - w * w) / 2.0;
        hr[k] = c0 * hr[a0] + c1 * hr[last_anchor] + c2 * hr[next_anchor] + c3 * hr[a3];
        hi[k] = c0 * hi[a0] + c1 * hi[last_anchor] + c2 * hi[next_anchor] + c3 * hi[a3];
        cubic_cells++;
      end else begin
        hr[k] = hr[last_anchor] + w * (hr[next_anchor] - hr[last_anchor]);
        hi[k] = hi[last_anchor] + w * (hi[next_anchor] - hi[last_anchor]);
      end
    end

    // grid update
    if (s.p2) begin
      for (int p = 0; p < c.dy; p++) phase_ok[p] = !s.abort;
    end else begin
      bit sp_sent = 0;
      for (int k = 0; k < s.nbeats; k++) if (s.ctype[k] == DLN_CT_SP) sp_sent = 1;
      if (sp_sent) phase_ok[s.l%c.dy] = !s.abort;
    end
    for (int k = 0; k < s.nbeats; k++) begin
      bit on_grid = ((k + c.ksp) % c.dx) == 0;
      if (on_grid && (s.p2 || s.ctype[k] == DLN_CT_SP)) begin
        grid_r[k] = hr[k];
        grid_i[k] = hi[k];
      end
    end

    // equalized data cells
    for (int k = 0; k < c.c; k++) begin
      if (s.ctype[k] != DLN_CT_DATA) continue;
      yr = s.mant_i[k] * scale;
      yi = s.mant_q[k] * scale;
      den = hr[k] * hr[k] + hi[k] * hi[k];
      ce.eq_i = (yr * hr[k] + yi * hi[k]) / den;
      ce.eq_q = (yi * hr[k] - yr * hi[k]) / den;
      ce.csi = den / (2.0 ** c.csi_shift);
      ce.h_i = hr[k];
      ce.h_q = hi[k];
      ce.valid = (k < s.nbeats);
      exp_cells.push_back(ce);
    end
  endtask

  // SCOREBOARD
  typedef struct {
    symbol_t   sym;
    cell_exp_t cells[$];
    tap_exp_t  taps[$];
    int        data_idx[$];
  } expected_t;

  expected_t expected_q                                          [$];
  expected_t tap_q                                               [$];
  int        errors = 0;
  int        cycle = 0;
  int        symbols_seen = 0;
  int        cells_checked = 0;
  int        taps_checked = 0;
  int        cfg_errs_seen = 0;
  // a refused symbol never reaches fdi, so chest releases its slot
  int        slot_frees_seen = 0;
  logic [DLN_SLOTS-1:0] last_slot_free = '0;
  real       err_power = 0.0;  // RTL against the model
  real       sig_power = 0.0;
  real       mer_err_rtl = 0.0;  // against the transmitted cells
  real       mer_err_model = 0.0;
  real       mer_sig = 0.0;
  int        ready_pct = 100;
  int        gap_pct = 0;
  bit        stop_drive = 0;

  // output collection
  int        out_cell = 0;
  expected_t cur;
  bit        cur_open = 0;

  function automatic int sext12(logic [11:0] v);
    return $signed(v);
  endfunction

  // DEEP-NOTCH CHECKS
  // The equalizer is checked against the design's own estimate, taken at its
  // input, and that estimate against the model within the stored format of
  // two fraction bits at the exponent of the symbol that wrote it. Near a
  // notch that resolution, not the model's 2 %, bounds the estimate.
  bit  notch_on = 0;
  int  notch_est_i[$];
  int  notch_est_q[$];
  int  notch_exp_max;
  int  notch_cells = 0;  // model estimate 16 dB or more under the flat channel
  int  saturated_cells = 0;
  real notch_est_worst = 0.0;  // estimate error over the bound
  real notch_cell_worst = 0.0;  // equalized cell error, output units
  real notch_bias_i = 0.0;  // estimate error, quarter units
  real notch_bias_q = 0.0;
  int  notch_bias_n = 0;

  always @(posedge clk) begin
    if (notch_on && u_dut.u_eq.adv && u_dut.item_valid && u_dut.item_data) begin
      notch_est_i.push_back($signed(u_dut.item_h_i));
      notch_est_q.push_back($signed(u_dut.item_h_q));
    end
  end

  task automatic check_notch_cell(cell_exp_t e);
    int  k = cur.data_idx[out_cell];
    real unit = (2.0 ** cur.sym.exp) / 4.0;
    real hr, hi, den, yr, yi, xi, xq, ri, rq, d, bound, err;
    int  csi_exact;
    if (notch_est_i.size() == 0) begin
      $error("symbol %0d cell %0d: no estimate seen at the equalizer", cur.sym.l, out_cell);
      errors++;
      return;
    end
    hr  = notch_est_i.pop_front() * unit;
    hi  = notch_est_q.pop_front() * unit;
    den = hr * hr + hi * hi;
    // CSI is the floor of the design's |H|^2, exactly
    if (den == 0.0 || den / (2.0 ** cfg[cur.sym.bank].csi_shift) >= 255.0) csi_exact = (den == 0.0) ? 0 : 255;
    else csi_exact = $rtoi($floor(den / (2.0 ** cfg[cur.sym.bank].csi_shift)));
    if (ch_csi != csi_exact) begin
      $error("symbol %0d cell %0d (carrier %0d): CSI %0d, %0d from the design's estimate", cur.sym.l, out_cell, k,
             ch_csi, csi_exact);
      errors++;
    end
    // the cell within rounding and the reciprocal's precision
    if (den > 0.0) begin
      yr = cur.sym.mant_i[k] * (2.0 ** cur.sym.exp);
      yi = cur.sym.mant_q[k] * (2.0 ** cur.sym.exp);
      xi = 512.0 * (yr * hr + yi * hi) / den;
      xq = 512.0 * (yi * hr - yr * hi) / den;
      if (xi > 2047.0) xi = 2047.0;
      if (xi < -2048.0) xi = -2048.0;
      if (xq > 2047.0) xq = 2047.0;
      if (xq < -2048.0) xq = -2048.0;
      ri  = sext12(ch_i);
      rq  = sext12(ch_q);
      d   = $sqrt((ri - xi) * (ri - xi) + (rq - xq) * (rq - xq));
      err = d - 0.001 * $sqrt(xi * xi + xq * xq);
      if (err > notch_cell_worst) notch_cell_worst = err;
      if (err > 1.5) begin
        $error("symbol %0d cell %0d (carrier %0d): got %0d,%0d, %0.1f,%0.1f from the design's estimate", cur.sym.l,
               out_cell, k, $rtoi(ri), $rtoi(rq), xi, xq);
        errors++;
      end
    end
    // The roundings of the least squares, the store, the realignment, the
    // filter and the kernel stay within four quarter units a component at the
    // largest exponent of the run, with the cubic kernel's gain of 1.25.
    bound = 4.0 * $sqrt(2.0) * (2.0 ** notch_exp_max) / 4.0;
    d = $sqrt((hr - e.h_i) * (hr - e.h_i) + (hi - e.h_q) * (hi - e.h_q));
    err = (d - 0.002 * $sqrt(e.h_i * e.h_i + e.h_q * e.h_q)) / bound;
    if (err > notch_est_worst) notch_est_worst = err;
    notch_bias_i += (hr - e.h_i) / unit;
    notch_bias_q += (hi - e.h_q) / unit;
    notch_bias_n++;
    if (err > 1.0) begin
      $error("symbol %0d cell %0d (carrier %0d): estimate %0.1f,%0.1f, model %0.1f,%0.1f", cur.sym.l, out_cell, k, hr,
             hi, e.h_i, e.h_q);
      errors++;
    end
    if (e.h_i * e.h_i + e.h_q * e.h_q < (0.15 * base_amp) ** 2) notch_cells++;
    if (e.csi >= 255.0) saturated_cells++;
    if (ch_last != (out_cell == cur.cells.size() - 1) || ch_first != (out_cell == 0)) begin
      $error("symbol %0d cell %0d: first %b last %b", cur.sym.l, out_cell, ch_first, ch_last);
      errors++;
    end
    cells_checked++;
  endtask

  int empty_seen = 0;

  task automatic check_cell();
    cell_exp_t e;
    real mi, mq, ri, rq, d, tol;
    int csi_lo, csi_hi;
    if (!cur_open) begin
      if (expected_q.size() == 0) begin
        $error("cell with no symbol expected");
        errors++;
        return;
      end
      cur = expected_q.pop_front();
      cur_open = 1;
      out_cell = 0;
      if (!ch_abort && !ch_first) begin
        $error("symbol %0d: first cell not flagged", cur.sym.l);
        errors++;
      end
    end
    if (ch_desc[11:0] != cur.sym.l[11:0]) begin
      $error("descriptor of symbol %0d on a cell of symbol %0d", ch_desc[11:0], cur.sym.l);
      errors++;
    end
    // a symbol with no data cell ends with one abort beat marked empty
    if (ch_empty) begin
      if (cur.sym.abort || cur.cells.size() != 0 || !ch_abort || !ch_last) begin
        $error("symbol %0d: empty beat on a symbol of %0d data cells (abort %b)", cur.sym.l,
               cur.cells.size(), cur.sym.abort);
        errors++;
      end
      empty_seen++;
      cur_open = 0;
      symbols_seen++;
      return;
    end
    if (ch_abort) begin
      if (!cur.sym.abort || !ch_last) begin
        $error("symbol %0d: unexpected abort beat", cur.sym.l);
        errors++;
      end
      cur_open = 0;
      symbols_seen++;
      return;
    end
    if (out_cell >= cur.cells.size()) begin
      $error("symbol %0d: more cells than data carriers", cur.sym.l);
      errors++;
      return;
    end
    e = cur.cells[out_cell];
    if (cur.sym.unchecked) begin
      if (ch_last != (out_cell == cur.cells.size() - 1) || ch_first != (out_cell == 0)) begin
        $error("symbol %0d cell %0d: first %b last %b", cur.sym.l, out_cell, ch_first, ch_last);
        errors++;
      end
    end else if (!cur.sym.abort && notch_on) begin
      check_notch_cell(e);
    end else if (!cur.sym.abort) begin
      mi = 512.0 * e.eq_i;
      mq = 512.0 * e.eq_q;
      if (mi > 2047.0) mi = 2047.0;
      if (mi < -2048.0) mi = -2048.0;
      if (mq > 2047.0) mq = 2047.0;
      if (mq < -2048.0) mq = -2048.0;
      ri  = sext12(ch_i);
      rq  = sext12(ch_q);
      d   = (ri - mi) * (ri - mi) + (rq - mq) * (rq - mq);
      tol = 4.0 + 0.03 * $sqrt(mi * mi + mq * mq);
      if (d > tol * tol) begin
        $error("symbol %0d cell %0d (carrier %0d, exp %0d): got %0d,%0d model %0.1f,%0.1f",
               cur.sym.l, out_cell, cur.data_idx[out_cell], cur.sym.exp, $rtoi(ri), $rtoi(rq), mi,
               mq);
        errors++;
      end
      err_power += d;
      sig_power += mi * mi + mq * mq;
      begin
        int  k = cur.data_idx[out_cell];
        real ti = 512.0 * cur.sym.x_i[k];
        real tq = 512.0 * cur.sym.x_q[k];
        mer_err_rtl += (ri - ti) * (ri - ti) + (rq - tq) * (rq - tq);
        mer_err_model += (mi - ti) * (mi - ti) + (mq - tq) * (mq - tq);
        mer_sig += ti * ti + tq * tq;
      end
      csi_lo = $rtoi(e.csi * 0.98) - 1;
      csi_hi = $rtoi(e.csi * 1.02) + 1;
      if (csi_lo > 255) csi_lo = 255;
      if (csi_hi > 255) csi_hi = 255;
      if (ch_csi < csi_lo || ch_csi > csi_hi) begin
        $error("symbol %0d cell %0d: CSI %0d, model %0.2f", cur.sym.l, out_cell, ch_csi, e.csi);
        errors++;
      end
      if (ch_last != (out_cell == cur.cells.size() - 1)) begin
        $error("symbol %0d cell %0d: last is %b", cur.sym.l, out_cell, ch_last);
        errors++;
      end
      if (ch_first != (out_cell == 0)) begin
        $error("symbol %0d cell %0d: first is %b", cur.sym.l, out_cell, ch_first);
        errors++;
      end
      cells_checked++;
    end
    out_cell++;
    if (ch_last) begin
      cur_open = 0;
      symbols_seen++;
    end
  endtask

  // taps
  expected_t tap_cur;
  bit        tap_open = 0;
  int        tap_n = 0;

  task automatic check_tap();
    tap_exp_t e;
    int ti, tq;
    if (!tap_open) begin
      if (tap_q.size() == 0) begin
        $error("tap with no symbol expected");
        errors++;
        return;
      end
      tap_cur = tap_q.pop_front();
      tap_open = 1;
      tap_n = 0;
    end
    if (tap_n >= tap_cur.taps.size()) begin
      $error("symbol %0d: too many taps", tap_cur.sym.l);
      errors++;
      return;
    end
    e  = tap_cur.taps[tap_n];
    ti = sext12(ch_tap_est[11:0]);
    tq = sext12(ch_tap_est[23:12]);
    if (ch_tap_carrier != e.carrier || ch_tap_first != (tap_n == 0) ||
        ch_tap_desc[11:0] != tap_cur.sym.l[11:0] ||
        ti < $rtoi(
            e.est_i
        ) - 2 || ti > $rtoi(
            e.est_i
        ) + 2 || tq < $rtoi(
            e.est_q
        ) - 2 || tq > $rtoi(
            e.est_q
        ) + 2) begin
      $error(
          "symbol %0d tap %0d: first %b desc %h carrier %0d est %0d,%0d, model carrier %0d est %0.1f,%0.1f",
          tap_cur.sym.l, tap_n, ch_tap_first, ch_tap_desc, ch_tap_carrier, ti, tq, e.carrier,
          e.est_i, e.est_q);
      errors++;
    end
    taps_checked++;
    tap_n++;
    if (tap_n == tap_cur.taps.size()) begin
      if (!tap_cur.sym.abort && !ch_tap_last) begin
        $error("symbol %0d: last tap not flagged", tap_cur.sym.l);
        errors++;
      end
      tap_open = 0;
    end
  endtask

  // monitor and sink
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (rst_n === 1'b1) begin
      if (chest_cfg_err) cfg_errs_seen++;
      if (chest_slot_free != '0) begin
        slot_frees_seen += $countones(chest_slot_free);
        last_slot_free = chest_slot_free;
      end
      if (ch_tap_valid) check_tap();
      ch_ready = ($urandom_range(99, 0) < ready_pct);
      if (ch_valid && ch_ready) check_cell();
    end
  end

  // DRIVER
  task automatic put_carrier(symbol_t s, int k, bit abort_beat);
    logic [DLN_DESC_STREAM_W-1:0] desc = '0;
    while ($urandom_range(
        99, 0
    ) < gap_pct) begin
      pm_valid = 1'b0;
      @(negedge clk);
    end
    desc[DLN_DESC_SYM_LSB+:12] = s.l[11:0];
    desc[DLN_DESC_P2] = s.p2;
    desc[DLN_DESC_FIRST] = (s.l == 0);
    desc[DLN_DESC_BANK] = s.bank[0];
    desc[DLN_DESC_EXP_LSB+:5] = s.exp[4:0];
    desc[DLN_DESC_REINIT] = s.reinit;
    pm_valid = 1'b1;
    pm_desc = desc;
    pm_abort = abort_beat;
    pm_first = (k == 0);
    if (abort_beat) begin
      pm_last = 1'b1;
      pm_cell = '0;
      pm_type = DLN_CT_DATA;
      pm_ref = 1'b0;
      pm_boost = '0;
      pm_carrier = '0;
    end else begin
      pm_last = (k == cfg[s.bank].c - 1);
      pm_cell = {s.mant_q[k][11:0], s.mant_i[k][11:0]};
      pm_type = s.ctype[k][2:0];
      pm_ref = s.ref_bit[k];
      pm_boost = is_pilot(s.ctype[k]) ? boost_index(s.ctype[k]) : 0;
      pm_carrier = k[14:0];
    end
    while (!pm_ready && !stop_drive) @(negedge clk);
    if (!stop_drive) @(negedge clk);
    pm_valid = 1'b0;
  endtask

  bit unchecked_next = 0;
  bit reinit_next = 0;
  int exp_plan[$];  // exponents of the next symbols, random when empty

  task automatic send_symbol(int l, bit p2, int bank, int abort_at);
    symbol_t   s;
    expected_t e;
    s.l = l;
    s.p2 = p2;
    s.bank = bank;
    s.exp = (exp_plan.size() != 0) ? exp_plan.pop_front() : $urandom_range(4, 2);
    s.abort = (abort_at >= 0);
    s.nbeats = s.abort ? abort_at : cfg[bank].c;
    s.unchecked = unchecked_next;
    s.reinit = reinit_next;
    reinit_next = 0;
    make_symbol(s);
    e.sym = s;
    model_symbol(s);
    e.cells = exp_cells;
    e.taps  = exp_taps;
    for (int k = 0; k < cfg[bank].c; k++) if (s.ctype[k] == DLN_CT_DATA) e.data_idx.push_back(k);
    expected_q.push_back(e);
    if (e.taps.size() != 0) tap_q.push_back(e);
    if ($test$plusargs("TRACE")) begin
      $display("symbol %0d bank %0d exp %0d p2 %b abort at %0d dx %0d dy %0d ksp %0d c %0d", l,
               bank, s.exp, p2, abort_at, cfg[bank].dx, cfg[bank].dy, cfg[bank].ksp, cfg[bank].c);
    end
    for (int k = 0; k < s.nbeats && !stop_drive; k++) put_carrier(s, k, 1'b0);
    if (s.abort && !stop_drive) put_carrier(s, 0, 1'b1);
  endtask

  task automatic send_frame(int nsym, int np2, int bank, int abort_pct);
    for (int l = 0; l < nsym; l++) begin
      int abort_at = -1;
      if (l >= np2 && $urandom_range(99, 0) < abort_pct)
        abort_at = $urandom_range(cfg[bank].c - 1, 1);
      if (stop_drive) return;
      send_symbol(l, l < np2, bank, abort_at);
    end
  endtask

  task automatic drain(string what);
    int n = 0;
    while ((expected_q.size() != 0 || cur_open) && n < 200_000) begin
      @(negedge clk);
      n++;
    end
    repeat (100) @(negedge clk);
    if (expected_q.size() != 0 || cur_open || tap_q.size() != 0 || tap_open) begin
      $error("%s: output missing (%0d symbols, %0d tap symbols)", what, expected_q.size(),
             tap_q.size());
      errors++;
      expected_q.delete();
      tap_q.delete();
      cur_open = 0;
      tap_open = 0;
    end
    $display("[%0d] %s: %0d symbols, %0d cells, %0d taps, %0d cubic in the model", cycle, what,
             symbols_seen, cells_checked, taps_checked, cubic_cells);
  endtask

  // two taps of nearly equal gain, notches down to about -30 dB
  task automatic set_notch_channel();
    chan_gain.delete();
    chan_delay.delete();
    chan_phase.delete();
    chan_gain.push_back(1.0);
    chan_delay.push_back(0);
    chan_phase.push_back(2.0 * PI * $urandom_range(999, 0) / 1000.0);
    chan_gain.push_back(0.97);
    chan_delay.push_back($urandom_range(9, 6));
    chan_phase.push_back(2.0 * PI * $urandom_range(999, 0) / 1000.0);
  endtask

  task automatic set_channel(bit two_tap);
    chan_gain.delete();
    chan_delay.delete();
    chan_phase.delete();
    chan_gain.push_back(1.0);
    chan_delay.push_back(0);
    chan_phase.push_back(2.0 * PI * $urandom_range(999, 0) / 1000.0);
    if (two_tap) begin
      chan_gain.push_back(0.45);
      chan_delay.push_back($urandom_range(9, 3));
      chan_phase.push_back(2.0 * PI * $urandom_range(999, 0) / 1000.0);
    end
  endtask

  function automatic real db(real num, real den);
    return 10.0 * $log10(num / den);
  endfunction

  // TIME FILTER AND CUBIC INTERPOLATION
  task automatic estimator_tests();
    int cubic_before;
    noise_sigma = 0.0;
    gap_pct = 10;
    ready_pct = 80;

    // step response: the channel steps at symbol 5 and the filter follows it
    // at 2^-s per symbol of each phase; exponents change under the filter
    random_cfg(cfg[0]);
    cfg[0].dx = 3;
    cfg[0].dy = 4;
    cfg[0].filter = 1;
    cfg[0].shift = 2;
    cfg_sym0 = pack_cfg(cfg[0]);
    set_channel(1);
    step_at = 5;
    step_gain = 0.6;
    step_phase = 0.8;
    exp_plan = '{3, 3, 2, 4, 1, 3, 3, 2, 2, 4, 1, 1, 3, 2, 4, 3, 2, 2};
    send_frame(18, 1, 0, 0);
    drain("filter step response");

    // re-initialization: a new frame on a new channel, and symbols taken back
    // in mid-filter leave their phases to restart
    step_at = 0;
    step_gain = 0.5;
    step_phase = 1.5;
    cfg[0].shift = 3;
    cfg_sym0 = pack_cfg(cfg[0]);
    send_frame(14, 2, 0, 25);
    drain("filter re-initialization");
    step_at = 1 << 30;
    step_gain = 1.0;
    step_phase = 0.0;

    // cubic on a smooth channel, against the double-precision kernel, with
    // band edges and every other segment next to a pilot off the grid
    cubic_before = cubic_cells;
    for (int run = 0; run < 4; run++) begin
      random_cfg(cfg[run%2]);
      cfg[run%2].dx = (run < 2) ? 12 : $urandom_range(31, 3);
      cfg[run%2].dy = (run < 2) ? 4 : 1;
      cfg[run%2].dp2 = $urandom_range(6, 2);
      cfg[run%2].cubic = 1;
      cfg[run%2].filter = run[0];
      cfg[run%2].shift = $urandom_range(3, 1);
      if (run % 2) cfg_sym1 = pack_cfg(cfg[1]);
      else cfg_sym0 = pack_cfg(cfg[0]);
      set_channel(1);
      send_frame(6, 1, run % 2, run == 3 ? 20 : 0);
      drain($sformatf("cubic run %0d (Dx %0d)", run, cfg[run%2].dx));
    end
    if (cubic_cells - cubic_before < 1000) begin
      $error("only %0d cells took the cubic kernel", cubic_cells - cubic_before);
      errors++;
    end
    gap_pct = 0;
    ready_pct = 100;
  endtask

  // WIDE PILOT PERIODS
  // Cubic mode at Dx * Dy of 48 and 64 with no usable phase, so scattered
  // pilots are the only grid anchors. Continual pilots on the grid just
  // before some of them make evenly spaced anchors whose next anchor lies
  // more than 64 carriers on, beyond the interpolator's queue.
  task automatic wide_period_tests();
    int dx_plan[4] = '{24, 12, 16, 8};
    int dy_plan[4] = '{2, 4, 4, 8};
    int far_before;
    noise_sigma = 0.0;
    gap_pct = 10;
    ready_pct = 90;
    for (int run = 0; run < 4; run++) begin
      int period;
      int offsets[$];
      random_cfg(cfg[0]);
      cfg[0].dx = dx_plan[run];
      cfg[0].dy = dy_plan[run];
      cfg[0].dp2 = $urandom_range(6, 2);
      cfg[0].c = $urandom_range(1200, 700);
      cfg[0].cubic = 1;
      cfg[0].filter = run[0];
      cfg[0].shift = 2;
      period = cfg[0].dx * cfg[0].dy;
      // one continual pilot half a period back, or two at the grid spacing
      if (period == 48) offsets = '{24};
      else offsets = '{cfg[0].dx, 2 * cfg[0].dx};
      cfg[0].cp.delete();
      for (int k = 1; k < cfg[0].c - 1; k++) begin
        if ((k + cfg[0].ksp) % period == cfg[0].dx && (k / period) % 2 == 1) begin
          foreach (offsets[i]) if (k - offsets[i] > 0) cfg[0].cp.push_back(k - offsets[i]);
        end
      end
      cfg[0].cp.sort();
      cfg_sym0 = pack_cfg(cfg[0]);
      set_channel(1);
      far_before = far_segments;
      reinit_next = 1;
      for (int l = 1; l < 6; l++) send_symbol(l, 1'b0, 0, -1);
      send_frame(8, 1, 0, 25);
      drain($sformatf("wide period run %0d (Dx %0d, Dy %0d, %0d distant fourth anchors)", run,
                      cfg[0].dx, cfg[0].dy, far_segments - far_before));
      if (far_segments - far_before < 2) begin
        $error("wide period run %0d: only %0d segments with a distant fourth anchor", run,
               far_segments - far_before);
        errors++;
      end
    end
    gap_pct = 0;
    ready_pct = 100;
  endtask

  // DEEP NOTCHES
  // Small pilots and cells near a notch, at exponents that change from symbol
  // to symbol so that held estimates are realigned, in all four estimator
  // settings; the small CSI shift of the first runs saturates the peaks.
  task automatic notch_tests();
    noise_sigma = 0.0;
    notch_exp_max = 4;
    notch_on = 1;
    for (int run = 0; run < 4; run++) begin
      random_cfg(cfg[0]);
      cfg[0].dx = 3;
      cfg[0].dy = 4;
      cfg[0].cubic = run[0];
      cfg[0].filter = run[1];
      cfg[0].shift = 2;
      cfg[0].csi_shift = run[1] ? 12 : 8;
      cfg_sym0 = pack_cfg(cfg[0]);
      set_notch_channel();
      for (int l = 0; l < 10; l++) exp_plan.push_back($urandom_range(notch_exp_max, 1));
      send_frame(10, 1, 0, 0);
      drain($sformatf("notch run %0d", run));
    end
    notch_on = 0;
    $display("notch runs: %0d cells 16 dB or more under the flat channel, %0d saturated; worst estimate %0.2f of its bound, worst cell %0.2f above 0.1 %%",
             notch_cells, saturated_cells, notch_est_worst, notch_cell_worst);
    // The roundings are to nearest with ties to even, so the estimate carries
    // no offset; rounding ties up would add up to a quarter unit each time.
    $display("notch runs: mean estimate error %0.3f, %0.3f quarter units", notch_bias_i / notch_bias_n,
             notch_bias_q / notch_bias_n);
    if (notch_bias_i * notch_bias_i > (0.25 * notch_bias_n) ** 2 ||
        notch_bias_q * notch_bias_q > (0.25 * notch_bias_n) ** 2) begin
      $error("estimate offset near notches: %0.3f, %0.3f quarter units", notch_bias_i / notch_bias_n,
             notch_bias_q / notch_bias_n);
      errors++;
    end
    if (notch_est_i.size() != 0) begin
      $error("%0d estimates at the equalizer with no cell", notch_est_i.size());
      errors++;
    end
    if (notch_cells < 500 || saturated_cells < 500) begin
      $error("notch runs: only %0d cells near a notch and %0d saturated", notch_cells, saturated_cells);
      errors++;
    end
  endtask

  // DROPPED P2 SYMBOL
  // A frame on bank 0, then data symbols of the next frame on bank 1 whose
  // P2 symbol never arrived, on a new channel and with another pilot offset.
  // The first carries the re-initialization bit, so no grid entry of the
  // earlier frame may be used, in hold and in the time filter. A P2 symbol
  // taken back on a new channel leaves the grid unused in the same way.
  task automatic dropped_p2_tests();
    noise_sigma = 0.0;
    for (int run = 0; run < 2; run++) begin
      random_cfg(cfg[0]);
      cfg[0].dx = 3;
      cfg[0].dy = 4;
      cfg[0].filter = run;
      cfg[0].shift = 2;
      cfg[1] = cfg[0];
      cfg[1].ksp = cfg[0].ksp + 1 + $urandom_range(1, 0);
      cfg_sym0 = pack_cfg(cfg[0]);
      cfg_sym1 = pack_cfg(cfg[1]);
      set_channel(1);
      send_frame(5, 1, 0, 0);
      set_channel(1);
      reinit_next = 1;
      for (int l = 1; l < 7; l++) send_symbol(l, 1'b0, 1, -1);
      drain($sformatf("dropped P2, filter %0d", run));

      // a P2 symbol taken back in mid-stream on a new channel, then its data symbols
      set_channel(1);
      send_symbol(0, 1'b1, 0, $urandom_range(cfg[0].c / 2, 10));
      for (int l = 1; l < 7; l++) send_symbol(l, 1'b0, 0, -1);
      drain($sformatf("P2 taken back, filter %0d", run));
    end
  endtask

  initial begin
    real mer_rtl, mer_model, model_err;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // flat channel, no noise
    random_cfg(cfg[0]);
    random_cfg(cfg[1]);
    cfg_sym0 = pack_cfg(cfg[0]);
    cfg_sym1 = pack_cfg(cfg[1]);
    set_channel(0);
    send_frame(6, 1, 0, 0);
    drain("flat");

    // two taps with backpressure, stalls and aborts, both banks
    set_channel(1);
    gap_pct   = 30;
    ready_pct = 60;
    send_frame(8, 2, 1, 20);
    send_frame(7, 1, 0, 20);
    drain("two taps");

    // software reset in mid-symbol, then a long output stall
    fork
      send_frame(5, 1, 0, 0);
    join_none
    repeat ($urandom_range(4000, 1500)) @(negedge clk);
    stop_drive = 1;
    sw_rst = 1'b1;
    @(negedge clk);
    sw_rst = 1'b0;
    wait fork;
    stop_drive = 0;
    pm_valid   = 1'b0;
    expected_q.delete();
    tap_q.delete();
    cur_open = 0;
    tap_open = 0;
    phase_ok.delete();
    repeat (40) @(negedge clk);
    if (ch_valid || ch_tap_valid) begin
      $error("output after the software reset without new carriers");
      errors++;
    end
    fork
      send_frame(4, 1, 0, 10);
      begin
        repeat (2000) @(negedge clk);
        ready_pct = 0;
        repeat (6000) @(negedge clk);
        ready_pct = 60;
      end
    join
    drain("software reset and stall");

    // either reset in mid-symbol, then a new frame from the first cycle after it ends
    for (int hard = 0; hard < 2; hard++) begin
      string what;
      what = hard ? "asynchronous reset" : "software reset";
      gap_pct = 0;
      fork
        send_frame(5, 1, 0, 0);
      join_none
      repeat ($urandom_range(4000, 1500)) @(negedge clk);
      stop_drive = 1;
      if (hard) rst_n = 1'b0;
      else sw_rst = 1'b1;
      @(negedge clk);
      wait fork;
      pm_valid = 1'b0;
      expected_q.delete();
      tap_q.delete();
      cur_open = 0;
      tap_open = 0;
      phase_ok.delete();
      if (hard) begin
        repeat (3) begin
          #1;
          if (ch_valid || ch_tap_valid || pm_ready) begin
            $error("%s: ch_valid %b ch_tap_valid %b pm_ready %b in reset", what, ch_valid, ch_tap_valid, pm_ready);
            errors++;
          end
          @(negedge clk);
        end
      end
      stop_drive = 0;
      if (hard) rst_n = 1'b1;
      else sw_rst = 1'b0;
      // the driver reads pm_ready as soon as it offers a carrier, so the reset's release settles first
      #1;
      fork
        send_frame(4, 1, 0, 10);
      join_none
      #1;
      if (!pm_valid) begin
        $error("%s: no carrier offered in the first cycle after it", what);
        errors++;
      end
      wait fork;
      drain($sformatf("%s, carrier in the first cycle after", what));
    end

    // refused grid
    cfg[1].dx = 1;
    cfg[1].c = DLN_GRID_MAX + 10;
    cfg_sym1 = pack_cfg(cfg[1]);
    pm_valid = 1'b1;
    pm_desc = '0;
    pm_desc[DLN_DESC_BANK] = 1'b1;
    pm_desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W] = 3'd6;
    pm_last = 1'b1;
    pm_abort = 1'b0;
    while (!pm_ready) @(negedge clk);
    @(negedge clk);
    pm_valid = 1'b0;
    repeat (10) @(negedge clk);
    if (cfg_errs_seen != 1) begin
      $error("grid above the store not refused (%0d errors seen)", cfg_errs_seen);
      errors++;
    end
    if (slot_frees_seen != 1 || last_slot_free != 7'b1000000) begin
      $error("refused symbol released %0d slots, last %b, expected slot 6 once", slot_frees_seen,
             last_slot_free);
      errors++;
    end

    // MER at 30 dB SNR against the model, random settings
    err_power = 0.0;
    sig_power = 0.0;
    mer_err_rtl = 0.0;
    mer_err_model = 0.0;
    mer_sig = 0.0;
    noise_sigma = base_amp * $sqrt(0.5) * (10.0 ** (-30.0 / 20.0));
    for (int run = 0; run < 4; run++) begin
      random_cfg(cfg[run%2]);
      cfg[run%2].cubic = run[0];
      // the reserved filter codes act as hold
      cfg[run%2].filter = run[1] ? 1 : (run[0] ? 2 : 3);
      cfg[run%2].shift = $urandom_range(4, 1);
      if (run % 2) cfg_sym1 = pack_cfg(cfg[1]);
      else cfg_sym0 = pack_cfg(cfg[0]);
      set_channel(run >= 1);
      gap_pct   = $urandom_range(40, 0);
      ready_pct = $urandom_range(100, 40);
      send_frame($urandom_range(8, 4), $urandom_range(2, 1), run % 2, 0);
      drain($sformatf("noisy run %0d", run));
    end
    mer_rtl   = db(mer_sig, mer_err_rtl);
    mer_model = db(mer_sig, mer_err_model);
    model_err = db(sig_power, err_power);
    $display("MER: design %0.2f dB, model %0.2f dB, design against model %0.2f dB", mer_rtl,
             mer_model, model_err);
    if (mer_rtl < mer_model - 0.5) begin
      $error("MER of the design %0.2f dB is more than 0.5 dB below the model's %0.2f dB", mer_rtl,
             mer_model);
      errors++;
    end
    if (model_err < 40.0) begin
      $error("design departs from the model at %0.2f dB", model_err);
      errors++;
    end

    estimator_tests();
    wide_period_tests();
    notch_tests();
    dropped_p2_tests();

    // A P2 spacing of 1 leaves a P2 symbol no data cell, so it ends with the
    // empty beat alone; the data symbols after it come out as usual.
    noise_sigma = 0.0;
    cfg[0].cubic = 0;
    cfg[0].dp2 = 1;
    cfg_sym0 = pack_cfg(cfg[0]);
    reinit_next = 1;
    empty_seen = 0;
    send_frame(4, 2, 0, 0);
    drain("P2 symbols with no data cell");
    if (empty_seen != 2) begin
      $error("%0d empty beats for 2 P2 symbols with no data cell", empty_seen);
      errors++;
    end

    // P2 spacing of 0 and no continual pilots: a gap wider than the queue
    noise_sigma = 0.0;
    cfg[0].cubic = 0;
    cfg[0].dp2  = 0;
    cfg[0].cp.delete();
    cfg_sym0 = pack_cfg(cfg[0]);
    unchecked_next = 1;
    send_symbol(0, 1, 0, -1);
    unchecked_next = 0;
    drain("wide gap");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d symbols, %0d cells, %0d taps checked", symbols_seen, cells_checked, taps_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
