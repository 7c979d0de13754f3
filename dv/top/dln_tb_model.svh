// Real-arithmetic reference model: generators, transforms, transmitter, channel, receiver

// CONSTANTS
localparam real PI = 3.14159265358979323846;
localparam real FE_GAIN = 5.0 / 16.0;  // front end's output against its input

// carrier types
localparam int CT_DATA = 0;
localparam int CT_SP = 1;
localparam int CT_CP = 2;
localparam int CT_EDGE = 3;
localparam int CT_P2 = 4;
localparam int CT_TR = 5;

// guard list as fractions x 4096
int gi_count = 7;  // entries of GI_LIST loaded, +GI_COUNT
localparam int GI_LIST[8] = '{128, 256, 512, 1024, 32, 608, 304, 64};

// test channels
localparam int CH_FLAT = 0;
localparam int CH_LONG_ECHO = 1;
localparam int CH_TWELVE = 2;
localparam int CH_PLATEAU = 3;

typedef int int_array_t[];

function automatic real rabs(real x);
  return (x < 0.0) ? -x : x;
endfunction

// equalized cell part as the port carries it, 1.0 = 512, saturated to 12 bits
function automatic real port_cell(real x);
  if (x > 2047.0 / 512.0) return 2047.0 / 512.0;
  if (x < -4.0) return -4.0;
  return x;
endfunction

// ERROR COUNTING
int unsigned n_errors = 0;
int unsigned n_checks = 0;

int unsigned n_printed = 0;
int unsigned failed_checks[string];  // errors by check identifier

function automatic void tb_count_error(string id);
  n_errors++;
  if (failed_checks.exists(id)) failed_checks[id]++;
  else failed_checks[id] = 1;
endfunction

function automatic void tb_error(string msg, string id = "general");
  tb_count_error(id);
  n_printed++;
  if (n_printed <= 40) $display("ERROR [%s]: %s", id, msg);
  else if (n_printed == 41) $display("ERROR: further errors not printed");
endfunction

// counted, printed only while show is set
function automatic void tb_error_limited(string msg, bit show, string id = "general");
  if (show) tb_error(msg, id);
  else tb_count_error(id);
endfunction

function automatic void tb_check(bit ok, string msg, string id = "general");
  n_checks++;
  if (!ok) tb_error(msg, id);
endfunction

// The test runner reads this line to tell which checks failed.
function automatic void tb_report_checks();
  string list = "";
  foreach (failed_checks[id]) list = (list == "") ? id : {list, " ", id};
  $display("failed checks: %s", (list == "") ? "none" : list);
endfunction

// RANDOM NUMBERS
// Own generator so that data and noise are the same in every simulator
class dln_rng;
  longint unsigned state;
  bit have_spare;
  real spare;

  function new(longint unsigned seed);
    state = seed * 64'h9E3779B97F4A7C15 + 64'h632BE59BD9B4E019;
    if (state == 0) state = 1;
    have_spare = 0;
    repeat (8) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  // uniform in [0, 1)
  function real uniform();
    longint unsigned v = next() >> 11;
    return real'(v) / 9007199254740992.0;
  endfunction

  // integer in [lo, hi]
  function int range(int lo, int hi);
    longint unsigned span = longint'(hi - lo + 1);
    return lo + int'((next() >> 20) % span);
  endfunction

  function int unsigned bits32();
    return int'(next() >> 32);
  endfunction

  // standard normal, Box-Muller
  function real gauss();
    real u1, u2, r;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    u1 = uniform();
    if (u1 < 1e-300) u1 = 1e-300;
    u2 = uniform();
    r = $sqrt(-2.0 * $ln(u1));
    spare = r * $sin(2.0 * PI * u2);
    have_spare = 1;
    return r * $cos(2.0 * PI * u2);
  endfunction
endclass

// SHIFT REGISTER GENERATOR
// Fibonacci register of the specification: output s[0], then shift in parity(s & T)
function automatic bit lfsr_step(ref int unsigned s, input int unsigned taps, input int len);
  bit out_bit;
  bit fb;
  int unsigned mask;
  mask = (len >= 32) ? 32'hFFFF_FFFF : ((32'd1 << len) - 1);
  out_bit = s[0];
  fb = ^(s & taps & mask);
  s = ((s >> 1) | (int'(fb) << (len - 1))) & mask;
  return out_bit;
endfunction

// period of the register from state 1, stops at limit
function automatic int lfsr_period(int unsigned taps, int len, int limit);
  int unsigned s = 1;
  int count = 0;
  do begin
    void'(lfsr_step(s, taps, len));
    count++;
  end while (s != 1 && count < limit);
  return count;
endfunction

// random taps of maximal period for a register of len bits
function automatic int unsigned maximal_taps(dln_rng rng, int len);
  int unsigned taps;
  int unsigned full = (1 << len) - 1;
  for (int attempt = 0; attempt < 100000; attempt++) begin
    taps = (rng.bits32() & full) | 1;
    if (lfsr_period(taps, len, full + 1) == full) return taps;
  end
  $fatal(1, "no maximal taps found for length %0d", len);
  return 0;
endfunction

// FREQUENCY INTERLEAVER SEQUENCE
function automatic void fdi_sequence(input int nr, input int unsigned taps, input int perm[],
                                     input int cd, output int h[]);
  int unsigned rp = 0;
  int unsigned r;
  int q = 0;
  int cand;
  int unsigned mask = (1 << (nr - 1)) - 1;
  h = new[cd];
  for (int i = 0; i < (1 << nr) && q < cd; i++) begin
    if (i < 2) rp = 0;
    else if (i == 2) rp = 1;
    else rp = ((rp >> 1) | (int'(^(rp & taps & mask)) << (nr - 2))) & mask;
    r = 0;
    for (int j = 0; j < nr - 1; j++) if (rp[j]) r |= (1 << perm[j]);
    cand = (i % 2) * (1 << (nr - 1)) + int'(r);
    if (cand < cd) begin
      h[q] = cand;
      q++;
    end
  end
  if (q != cd) $fatal(1, "interleaver sequence has %0d of %0d cells", q, cd);
endfunction

function automatic bit is_permutation(int h[]);
  bit seen[] = new[h.size()];
  foreach (h[i]) begin
    if (h[i] < 0 || h[i] >= h.size()) return 0;
    if (seen[h[i]]) return 0;
    seen[h[i]] = 1;
  end
  return 1;
endfunction

// FFT
// Radix-2 unscaled transform, sign -1 forward and +1 inverse
class dln_fft;
  static function void run(ref real re[], ref real im[], input int sign);
    int n = re.size();
    int j = 0;
    int bit_pos;
    real tr, ti, wr, wi, ang;
    for (int i = 1; i < n; i++) begin
      bit_pos = n >> 1;
      while ((j & bit_pos) != 0) begin
        j ^= bit_pos;
        bit_pos >>= 1;
      end
      j ^= bit_pos;
      if (i < j) begin
        tr = re[i];
        re[i] = re[j];
        re[j] = tr;
        ti = im[i];
        im[i] = im[j];
        im[j] = ti;
      end
    end
    for (int len = 2; len <= n; len <<= 1) begin
      ang = sign * 2.0 * PI / len;
      for (int k = 0; k < len / 2; k++) begin
        wr = $cos(ang * k);
        wi = $sin(ang * k);
        for (int i = 0; i < n; i += len) begin
          int a = i + k;
          int b = i + k + len / 2;
          tr = re[b] * wr - im[b] * wi;
          ti = re[b] * wi + im[b] * wr;
          re[b] = re[a] - tr;
          im[b] = im[a] - ti;
          re[a] = re[a] + tr;
          im[a] = im[a] + ti;
        end
      end
    end
  endfunction

  // x[n] = sum_b X[b] exp(+j 2 pi (b - N/2) n / N)
  static function void ifft_bins(input real xr[], input real xi[], output real yr[],
                                 output real yi[]);
    int n = xr.size();
    yr = new[n];
    yi = new[n];
    for (int k = 0; k < n; k++) begin
      yr[k] = xr[(k + n / 2) % n];
      yi[k] = xi[(k + n / 2) % n];
    end
    run(yr, yi, 1);
  endfunction

  // Y[b] = sum_n y[n] exp(-j 2 pi (b - N/2) n / N)
  static function void fft_bins(input real xr[], input real xi[], output real yr[],
                                output real yi[]);
    int n = xr.size();
    real tr[] = new[n];
    real ti[] = new[n];
    for (int k = 0; k < n; k++) begin
      tr[k] = xr[k];
      ti[k] = xi[k];
    end
    run(tr, ti, -1);
    yr = new[n];
    yi = new[n];
    for (int b = 0; b < n; b++) begin
      yr[b] = tr[(b + n / 2) % n];
      yi[b] = ti[(b + n / 2) % n];
    end
  endfunction
endclass

// TABLES
// Contents that firmware loads into table RAMs, shared by every configuration of a test
class dln_tables;
  int cp_k[$];  // strictly increasing carriers
  int tr_k[$];
  bit [63:0] s1[8];
  bit [255:0] s2[16];
  bit [1023:0] premap;
  int unsigned scr_taps, scr_init;
  int size_map[16];  // FFT log2 per S2, 0 unmapped
  int unsigned prbs_taps, prbs_init;
  int prbs_len;
  bit w[];  // PRBS bit of carrier k

  // Continual pilots off the grid spread over the widest band, c_max, so that a larger size of the plan keeps
  // loop pilots in every quarter; a smaller size uses the entries inside its own band.
  function void make(dln_rng rng, int c_min, int ksp, int dx_list[$], int dxdy, int dy,
                     bit grid_cp, int n_cp, int n_tr, int extra_grid_mode, int c_max = 0);
    bit used[];
    int k, cnt;
    int lo, hi;
    if (c_max < c_min) c_max = c_min;
    used = new[c_max];

    // PRBS of the carriers
    prbs_len = rng.range(9, 16);
    prbs_taps = (rng.bits32() & ((32'd1 << prbs_len) - 1)) | 1;
    // Past 2K a short PRBS period repeats the P2 pilot comb into time-domain peaks that clip
    // at the input, so the sizes above 2K take maximal taps.
    if (c_min > 2048) prbs_taps = maximal_taps(rng, prbs_len);
    prbs_init = (rng.bits32() & ((32'd1 << prbs_len) - 1)) | (32'd1 << (prbs_len - 1));
    compute_w(32768);

    // continual pilots off every scattered grid
    cnt = 0;
    while (cnt < n_cp) begin
      k = rng.range(1, c_max - 2);
      if (!used[k] && off_grid(k, ksp, dx_list)) begin
        used[k] = 1;
        cnt++;
      end
    end

    // one continual pilot on each grid residue keeps every phase's cell count equal
    if (grid_cp) begin
      for (int r = 0; r < dy; r++) add_grid_cp(rng, used, c_min, ksp, dxdy, dx_list[0] * r);
    end

    // count mismatch on purpose: +1 adds one residue, -1 adds every residue but one
    if (extra_grid_mode == 1) add_grid_cp(rng, used, c_min, ksp, dxdy, dx_list[0] * 1);
    if (extra_grid_mode == -1) begin
      for (int r = 0; r < dy; r++) if (r != 1) add_grid_cp(rng, used, c_min, ksp, dxdy, dx_list[0] * r);
    end

    cp_k.delete();
    for (int i = 0; i < c_max; i++) if (used[i]) cp_k.push_back(i);

    // reserved tones off the grid and off the continual pilots
    tr_k.delete();
    cnt = 0;
    while (cnt < n_tr) begin
      k = rng.range(1, c_min - 2);
      if (!used[k] && off_grid(k, ksp, dx_list)) begin
        used[k] = 1;
        cnt++;
        tr_k.push_back(k);
      end
    end
    tr_k.sort();

    // signatures with a large least distance
    do begin
      foreach (s1[i]) s1[i] = {rng.bits32(), rng.bits32()};
    end while (min_dist_s1() < 24);
    do begin
      foreach (s2[i]) for (int wd = 0; wd < 8; wd++) s2[i][32*wd+:32] = rng.bits32();
    end while (min_dist_s2() < 100);

    // preamble carrier map, 384 bins away from the band edges
    premap = '0;
    cnt = 0;
    lo = 112;
    hi = 911;
    while (cnt < 384) begin
      k = rng.range(lo, hi);
      if (!premap[k]) begin
        premap[k] = 1;
        cnt++;
      end
    end
    scr_taps = (rng.range(0, 3) == 0) ? 0 : (rng.bits32() & 32'hFFFF) | 1;
    scr_init = (rng.bits32() & 32'hFFFF) | 32'h8000;

    // size map: two S2 entries per size 1K to 32K, the rest unmapped
    foreach (size_map[i]) size_map[i] = 0;
    for (int lg = 10; lg <= 15; lg++) begin
      int j;
      do j = rng.range(0, 15); while (size_map[j] != 0);
      size_map[j] = lg;
    end
  endfunction

  static function bit off_grid(int k, int ksp, int dx_list[$]);
    foreach (dx_list[i]) if ((k + ksp) % dx_list[i] == 0) return 0;
    return 1;
  endfunction

  function void add_grid_cp(dln_rng rng, ref bit used[], input int c_min, input int ksp,
                            input int dxdy, input int residue);
    int k;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      k = rng.range(1, c_min - 2);
      k = k - ((k + ksp) % dxdy) + residue;
      if (k >= 1 && k <= c_min - 2 && !used[k]) begin
        used[k] = 1;
        return;
      end
    end
    $fatal(1, "no free grid carrier for residue %0d", residue);
  endfunction

  function void compute_w(int n);
    int unsigned s = prbs_init;
    w = new[n];
    for (int k = 0; k < n; k++) w[k] = lfsr_step(s, prbs_taps, prbs_len);
  endfunction

  function int min_dist_s1();
    int m = 64;
    for (int a = 0; a < 8; a++)
    for (int b = a + 1; b < 8; b++) if ($countones(s1[a] ^ s1[b]) < m) m = $countones(s1[a] ^ s1[b]);
    return m;
  endfunction

  function int min_dist_s2();
    int m = 256;
    for (int a = 0; a < 16; a++)
    for (int b = a + 1; b < 16; b++) if ($countones(s2[a] ^ s2[b]) < m) m = $countones(s2[a] ^ s2[b]);
    return m;
  endfunction

  function int s2_for_size(int lg);
    foreach (size_map[j]) if (size_map[j] == lg) return j;
    return -1;
  endfunction

  function int s2_unmapped();
    foreach (size_map[j]) if (size_map[j] == 0) return j;
    return -1;
  endfunction
endclass

// CONFIGURATION
// One frame format plus the channel and test knobs; tables come from dln_tables
class dln_cfg;
  rand int fft_log2;
  rand int gi_frac;
  rand int dx;
  rand int dy;
  rand int dp2;
  rand int np2;
  rand int nsym;
  rand bit qam16;
  rand bit independent;
  rand bit tr_enable;
  rand int ksp;
  rand int channel;
  rand int cfo_int;  // carriers of N
  rand int cfo_frac_milli;  // thousandths of a carrier of N
  rand int ppm_tenths;  // receiver clock offset, 0.1 ppm
  rand int snr_db;
  rand int level_rms;  // rms of the input, LSB
  rand int backpressure;  // 0 none, 1 random, 2 random with stalls
  rand int s1_index;

  int max_log2;  // largest size drawn

  constraint c_size {fft_log2 inside {[10 : max_log2]};}
  constraint c_gi {gi_frac inside {128, 256, 512, 1024, 32, 608, 304};}
  constraint c_pattern {
    (dx == 3 && dy == 4) || (dx == 6 && dy == 4) || (dx == 6 && dy == 2) ||
    (dx == 12 && dy == 4) || (dx == 12 && dy == 2) || (dx == 24 && dy == 2) ||
    (dx == 3 && dy == 2);
    fft_log2 == 15 -> dx >= 6;  // grid store
  }
  constraint c_p2 {
    dp2 inside {2, 3, 6};
    np2 inside {1, 2};
  }
  constraint c_frame {
    fft_log2 <= 12 -> nsym inside {[4 : 7]};
    fft_log2 >= 13 -> nsym inside {[4 : 5]};
  }
  constraint c_ksp {ksp inside {[0 : 11]};}
  constraint c_channel {
    channel inside {CH_FLAT, CH_LONG_ECHO, CH_TWELVE};
    channel != CH_FLAT -> dx inside {3, 6};
    // linear interpolation holds while Dx / N stays at 3 / 2048 or less; G at least 152 and 64 samples
    channel == CH_LONG_ECHO -> fft_log2 >= 11 && (fft_log2 == 11 -> dx == 3);
    channel == CH_LONG_ECHO -> (fft_log2 == 11 -> gi_frac >= 304) && (fft_log2 == 12 -> gi_frac >= 256) &&
        (fft_log2 == 13 -> gi_frac >= 128) && (fft_log2 == 14 -> gi_frac >= 128);
    channel == CH_TWELVE -> (fft_log2 == 10 -> gi_frac >= 256) && (fft_log2 == 11 -> gi_frac >= 128) &&
        (fft_log2 == 12 -> gi_frac >= 128);
  }
  constraint c_offsets {
    fft_log2 == 10 -> cfo_int >= -20 && cfo_int <= 20;
    fft_log2 == 11 -> cfo_int >= -40 && cfo_int <= 40;
    fft_log2 == 12 -> cfo_int >= -80 && cfo_int <= 80;
    fft_log2 == 13 -> cfo_int >= -160 && cfo_int <= 160;
    fft_log2 == 14 -> cfo_int >= -320 && cfo_int <= 320;
    fft_log2 == 15 -> cfo_int >= -640 && cfo_int <= 640;
    cfo_frac_milli >= -500 && cfo_frac_milli <= 500;
    ppm_tenths >= -300 && ppm_tenths <= 300;
  }
  constraint c_levels {
    snr_db inside {[26 : 35]};
    level_rms inside {[250 : 450]};
    s1_index inside {[0 : 7]};
    backpressure inside {[0 : 2]};
  }

  // DERIVED
  dln_tables tab;
  int n, g, l_frame;
  int c, k0;
  int cd_data, cd_p2;
  int cd_phase[];  // data cells of each data-symbol phase l mod Dy
  int nr;
  int unsigned taps_even, taps_odd;
  int perm_even[], perm_odd[];
  int h_even_data[], h_odd_data[], h_even_p2[], h_odd_p2[];
  int boost_val[4];  // SP, CP, edge, P2 register values
  real boost[4];
  int unsigned pn_taps, pn_init;
  int pn_len;
  int s2_index;
  int csi_shift;
  real csi_mean;  // mean |H|^2 in CSI units, for the CSI tolerance
  int sync_lock_count;
  int trk_range;
  bit trk_search;
  // loop and channel-estimation settings, zero in the acquisition tests
  bit extended;
  bit chest_cubic;
  int chest_filter;
  int chest_shift;
  int unsigned trk_loops;  // TRK bits 31:9
  int unsigned mer_ctrl;
  int backoff;
  bit is_cp_k[];
  bit is_tr_k[];

  function new();
    fft_log2 = 10;
    max_log2 = 11;
    gi_frac = 512;
    dx = 3;
    dy = 4;
    dp2 = 3;
    np2 = 1;
    nsym = 5;
    qam16 = 0;
    independent = 0;
    tr_enable = 1;
    ksp = 0;
    channel = CH_FLAT;
    cfo_int = 0;
    cfo_frac_milli = 0;
    ppm_tenths = 0;
    snr_db = 30;
    level_rms = 350;
    backpressure = 0;
    s1_index = 0;
    sync_lock_count = 4;
    trk_range = 8;
    trk_search = 1;
  endfunction

  function int gi_entry();
    for (int i = 0; i < gi_count; i++) if (GI_LIST[i] == gi_frac) return i;
    return -1;
  endfunction

  // start of the FFT window ahead of the symbol timing, A + B limited to G (FFT window)
  function int window_offset();
    int advance = g / 4;
    if (advance > 32) advance = 32;
    return (advance + backoff > g) ? g : advance + backoff;
  endfunction

  // carrier count with every data-symbol phase equal: C = 2 mod lcm of the Dx*Dy products
  static function int carriers_for(int lg, int modulus, bit ext = 0);
    int nominal = (lg == 10) ? 853 : (lg == 11) ? 1705 : (853 << (lg - 10)) - 3;
    if (ext && lg >= 13) nominal = (lg == 13) ? 6913 : (lg == 14) ? 13921 : 27841;
    return nominal - ((nominal - 2) % modulus);
  endfunction

  // register values and the model's own derived quantities; c must be set
  function void derive(dln_rng rng);
    int cnt;
    n = 1 << fft_log2;
    g = (gi_frac * n) / 4096;
    l_frame = 2048 + nsym * (n + g);
    k0 = (n - c) / 2;
    if (tab.w.size() < c) tab.compute_w(n);

    is_cp_k = new[c];
    is_tr_k = new[c];
    foreach (tab.cp_k[i]) if (tab.cp_k[i] < c) is_cp_k[tab.cp_k[i]] = 1;
    foreach (tab.tr_k[i]) if (tab.tr_k[i] < c) is_tr_k[tab.tr_k[i]] = 1;

    // data-cell counts of every phase
    cd_phase = new[dy];
    for (int r = 0; r < dy; r++) begin
      cnt = 0;
      for (int k = 0; k < c; k++) if (ctype(0, np2 + r, k) == CT_DATA) cnt++;
      cd_phase[(np2 + r) % dy] = cnt;
    end
    cd_data = cd_phase[0];
    cnt = 0;
    for (int k = 0; k < c; k++) if (ctype(1, 0, k) == CT_DATA) cnt++;
    cd_p2 = cnt;

    // boosts as 65536/value
    for (int t = 0; t < 4; t++) begin
      if (boost_val[t] == 0) boost_val[t] = int'($floor(65536.0 / (1.2 + 0.8 * rng.uniform()) + 0.5));
      boost[t] = 65536.0 / boost_val[t];
    end

    // interleaver
    nr = 10;
    while ((1 << nr) < cd_data || (1 << nr) < cd_p2) nr++;
    if (taps_even == 0) begin
      taps_even = maximal_taps(rng, nr - 1);
      perm_even = random_perm(rng, nr - 1);
      taps_odd = maximal_taps(rng, nr - 1);
      perm_odd = random_perm(rng, nr - 1);
    end
    make_sequences();

    // PN
    if (pn_len == 0) begin
      pn_len = rng.range(5, 16);
      pn_taps = (rng.bits32() & ((32'd1 << pn_len) - 1)) | 1;
      pn_init = (rng.bits32() & ((32'd1 << pn_len) - 1)) | (32'd1 << (pn_len - 1));
    end
    s2_index = tab.s2_for_size(fft_log2);
  endfunction

  function void make_sequences();
    fdi_sequence(nr, taps_even, perm_even, cd_data, h_even_data);
    fdi_sequence(nr, taps_even, perm_even, cd_p2, h_even_p2);
    if (independent) begin
      fdi_sequence(nr, taps_odd, perm_odd, cd_data, h_odd_data);
      fdi_sequence(nr, taps_odd, perm_odd, cd_p2, h_odd_p2);
    end else begin
      h_odd_data = inverse(h_even_data);
      h_odd_p2 = inverse(h_even_p2);
    end
  endfunction

  static function int_array_t inverse(int h[]);
    int_array_t r = new[h.size()];
    foreach (h[i]) r[h[i]] = i;
    return r;
  endfunction

  static function int_array_t random_perm(dln_rng rng, int m);
    int_array_t p = new[m];
    int j, t;
    foreach (p[i]) p[i] = i;
    for (int i = m - 1; i > 0; i--) begin
      j = rng.range(0, i);
      t = p[i];
      p[i] = p[j];
      p[j] = t;
    end
    return p;
  endfunction

  // type of carrier k in symbol l, first matching rule
  function int ctype(bit p2, int l, int k);
    if (p2) begin
      if (k % dp2 == 0 || k == c - 1) return CT_P2;
      if (is_cp_k[k]) return CT_CP;
      if (tr_enable && is_tr_k[k]) return CT_TR;
      return CT_DATA;
    end
    if (k == 0 || k == c - 1) return CT_EDGE;
    if ((k + ksp) % (dx * dy) == dx * (l % dy)) return CT_SP;
    if (is_cp_k[k]) return CT_CP;
    if (tr_enable && is_tr_k[k]) return CT_TR;
    return CT_DATA;
  endfunction

  function bit cp_ok();
    for (int i = 1; i < tab.cp_k.size(); i++) if (tab.cp_k[i] <= tab.cp_k[i-1]) return 0;
    for (int i = 1; i < tab.tr_k.size(); i++) if (tab.tr_k[i] <= tab.tr_k[i-1]) return 0;
    return 1;
  endfunction

  function bit on_grid(int k);
    return ((k + ksp) % dx) == 0;
  endfunction

  // pilot amplitude of a type
  function real amp(int t);
    case (t)
      CT_SP: return boost[0];
      CT_CP: return boost[1];
      CT_EDGE: return boost[2];
      CT_P2: return boost[3];
      default: return 0.0;
    endcase
  endfunction

  function int pn_bit(int l);
    int unsigned s = pn_init;
    bit b = 0;
    for (int i = 0; i <= l; i++) b = lfsr_step(s, pn_taps, pn_len);
    return b;
  endfunction

  function int programmed_cells(bit p2);
    return p2 ? cd_p2 : cd_data;
  endfunction

  // REGISTER IMAGES
  function int unsigned reg_pilot();
    return (dx & 32'h3F) | ((dy & 32'h1F) << 8) | ((dp2 & 32'h3F) << 16) | (int'(tr_enable) << 24);
  endfunction
  function int unsigned reg_carriers();
    return (k0 & 32'h7FFF) | ((c & 32'h7FFF) << 16);
  endfunction
  function int unsigned reg_cells();
    return (cd_data & 32'h7FFF) | ((cd_p2 & 32'h7FFF) << 16);
  endfunction
  function int unsigned reg_chest();
    return int'(chest_cubic) | ((chest_filter & 3) << 1) | ((chest_shift & 7) << 4) | ((csi_shift & 32'h3F) << 8);
  endfunction
  // the entries inside this band, a prefix of each list
  function int unsigned reg_tables();
    int cp = 0, tr = 0;
    foreach (tab.cp_k[i]) if (tab.cp_k[i] < c) cp++;
    foreach (tab.tr_k[i]) if (tab.tr_k[i] < c) tr++;
    return (cp & 32'hFFF) | ((tr & 32'h3FF) << 16);
  endfunction
  function int unsigned reg_perm(int p[], int half);
    int unsigned v = 0;
    for (int j = 0; j < 8; j++) begin
      int e = 8 * half + j;
      if (e < p.size()) v |= (p[e] & 32'hF) << (4 * j);
    end
    return v;
  endfunction

  function string describe();
    return $sformatf(
        "N=%0d G=%0d L=%0d NP2=%0d C=%0d K0=%0d Dx=%0d Dy=%0d Dp2=%0d Ksp=%0d CP=%0d TR=%0d/%0d Cd=%0d/%0d Nr=%0d indep=%0d %s ch=%0d cfo=%0d+(%0.3f) ppm=%0.1f snr=%0d lvl=%0d bp=%0d",
        n, g, nsym, np2, c, k0, dx, dy, dp2, ksp, tab.cp_k.size(), tab.tr_k.size(), tr_enable,
        cd_data, cd_p2, nr, independent, qam16 ? "16QAM" : "QPSK", channel, cfo_int,
        cfo_frac_milli / 1000.0, ppm_tenths / 10.0, snr_db, level_rms, backpressure);
  endfunction
endclass

// SYMBOL RECORD
class dln_sym;
  int seq;
  int frame;
  int l;
  bit p2;
  int cd;  // actual data cells
  int cd_prog;  // programmed count
  bit expect_drop;  // count mismatch, never output
  bit tail;  // output optional
  bit forbid;  // never output
  bit suspect;  // may be output wrong before a loss of lock, never counted as good unless it is
  dln_cfg cfg;
  real scale;  // transmitter scale of the bins
  int start_tx;  // first useful sample, transmitter index
  int end_rx;  // last sample in the input stream, receiver index
  real x_re[], x_im[];  // bins
  real v_re[], v_im[];  // transmitted cells, output order
  real m_re[], m_im[];  // reference receiver, output order
  real sig2[];  // noise variance per output cell, unit-cell scale
  real h2[];  // reference receiver |H|^2 at the front end's output
  bit held[];  // the estimate is a held or filtered grid value, not an interpolation
  real rho[];  // the estimate's noise variance over its noiseless value squared
  real pred2[];  // expected reference receiver error from its estimator noise and bias, unit-cell scale
  // the reference receiver on the core's own window and offset words
  bit dec_valid;
  real d_re[], d_im[];
  real d_h2[];
  real timing_error;  // symbol timing less the first path, input samples
  int dpos[];  // carrier of data cell p
  int h[];  // interleaver sequence
endclass

// TRANSMITTER
class dln_tx;
  dln_rng rng;
  real s_re[$], s_im[$];  // transmitted stream, about unit power
  dln_sym syms[$];
  int frame_no;
  int frame_start[$];  // stream index of each preamble
  dln_cfg frame_cfg[$];
  real pre_cells_re[], pre_cells_im[];  // last preamble's cells
  real pre_a_re[], pre_a_im[];  // last preamble's part A, unscaled
  int pre_lc;  // length of part C

  function new(dln_rng r);
    rng = r;
    frame_no = 0;
    pre_lc = 542;
  endfunction

  function void add_idle(int count);
    repeat (count) begin
      s_re.push_back(0.0);
      s_im.push_back(0.0);
    end
  endfunction

  // preamble signature bits s_0 .. s_383
  static function void signature_bits(dln_tables tab, int s1i, int s2i, output bit s[384]);
    for (int k = 0; k < 64; k++) s[k] = tab.s1[s1i][k];
    for (int k = 0; k < 256; k++) s[64+k] = tab.s2[s2i][k];
    for (int k = 0; k < 64; k++) s[320+k] = tab.s1[s1i][k];
  endfunction

  function void add_preamble(dln_cfg cfg, int s2i);
    bit s[384];
    int unsigned scr = cfg.tab.scr_init;
    int k = 0;
    real x = 1.0;
    int lc = pre_lc;
    int lb = 1024 - pre_lc;
    real scale = 1.0 / $sqrt(384.0);
    real ang;
    signature_bits(cfg.tab, cfg.s1_index, s2i, s);
    pre_cells_re = new[1024];
    pre_cells_im = new[1024];
    for (int b = 0; b < 1024; b++) begin
      if (cfg.tab.premap[b]) begin
        bit c = lfsr_step(scr, cfg.tab.scr_taps, 16);
        bit sb = s[k] ^ c;
        x = (k == 0) ? (sb ? -1.0 : 1.0) : (sb ? -x : x);
        pre_cells_re[b] = x;
        k++;
      end
    end
    if (k != 384) $fatal(1, "preamble map has %0d bins", k);
    dln_fft::ifft_bins(pre_cells_re, pre_cells_im, pre_a_re, pre_a_im);
    frame_start.push_back(s_re.size());
    // part C, part A, part B
    for (int m = 0; m < lc; m++) begin
      ang = 2.0 * PI * m / 1024.0;
      s_re.push_back(scale * (pre_a_re[m] * $cos(ang) - pre_a_im[m] * $sin(ang)));
      s_im.push_back(scale * (pre_a_re[m] * $sin(ang) + pre_a_im[m] * $cos(ang)));
    end
    for (int m = 0; m < 1024; m++) begin
      s_re.push_back(scale * pre_a_re[m]);
      s_im.push_back(scale * pre_a_im[m]);
    end
    for (int m = 0; m < lb; m++) begin
      ang = 2.0 * PI * (lc + m) / 1024.0;
      s_re.push_back(scale * (pre_a_re[lc+m] * $cos(ang) - pre_a_im[lc+m] * $sin(ang)));
      s_im.push_back(scale * (pre_a_re[lc+m] * $sin(ang) + pre_a_im[lc+m] * $cos(ang)));
    end
  endfunction

  // average power of the bins of a data symbol of phase 0, for the scale
  function real symbol_power(dln_cfg cfg);
    real p = 0.0;
    int t;
    for (int k = 0; k < cfg.c; k++) begin
      t = cfg.ctype(0, cfg.np2, k);
      if (t == CT_DATA || t == CT_TR) p += 1.0;
      else p += cfg.amp(t) ** 2;
    end
    return p;
  endfunction

  function void constellation(bit qam16, output real re, output real im);
    if (qam16) begin
      re = (2 * rng.range(0, 3) - 3) / $sqrt(10.0);
      im = (2 * rng.range(0, 3) - 3) / $sqrt(10.0);
    end else begin
      re = (rng.range(0, 1) ? 1.0 : -1.0) / $sqrt(2.0);
      im = (rng.range(0, 1) ? 1.0 : -1.0) / $sqrt(2.0);
    end
  endfunction

  // one frame; s2i < 0 takes the configuration's signature
  function void add_frame(dln_cfg cfg, int s2i = -1, bit tail = 0);
    real scale = 1.0 / $sqrt(symbol_power(cfg));
    int unsigned prbs;
    int t, p, pnb;
    real xr[], xi[];
    add_preamble(cfg, (s2i < 0) ? cfg.s2_index : s2i);
    frame_cfg.push_back(cfg);
    for (int l = 0; l < cfg.nsym; l++) begin
      dln_sym sym = new;
      sym.seq = syms.size();
      sym.frame = frame_no;
      sym.l = l;
      sym.p2 = (l < cfg.np2);
      sym.cfg = cfg;
      sym.tail = tail;
      sym.scale = scale;
      sym.x_re = new[cfg.n];
      sym.x_im = new[cfg.n];
      pnb = cfg.pn_bit(l);
      prbs = cfg.tab.prbs_init;
      // data positions
      p = 0;
      for (int k = 0; k < cfg.c; k++) if (cfg.ctype(sym.p2, l, k) == CT_DATA) p++;
      sym.cd = p;
      sym.cd_prog = cfg.programmed_cells(sym.p2);
      sym.expect_drop = (sym.cd != sym.cd_prog);
      sym.dpos = new[sym.cd];
      p = 0;
      for (int k = 0; k < cfg.c; k++) if (cfg.ctype(sym.p2, l, k) == CT_DATA) begin
        sym.dpos[p] = k;
        p++;
      end
      // interleaver of this symbol
      if (sym.expect_drop) fdi_sequence(cfg.nr, cfg.taps_even, cfg.perm_even, sym.cd, sym.h);
      else if (l % 2 == 0) sym.h = sym.p2 ? cfg.h_even_p2 : cfg.h_even_data;
      else sym.h = sym.p2 ? cfg.h_odd_p2 : cfg.h_odd_data;
      // cells
      sym.v_re = new[sym.cd];
      sym.v_im = new[sym.cd];
      for (int q = 0; q < sym.cd; q++) begin
        constellation(cfg.qam16, sym.v_re[q], sym.v_im[q]);
        sym.x_re[cfg.k0+sym.dpos[sym.h[q]]] = sym.v_re[q];
        sym.x_im[cfg.k0+sym.dpos[sym.h[q]]] = sym.v_im[q];
      end
      for (int k = 0; k < cfg.c; k++) begin
        bit wk = lfsr_step(prbs, cfg.tab.prbs_taps, cfg.tab.prbs_len);
        t = cfg.ctype(sym.p2, l, k);
        if (t == CT_TR) constellation(0, sym.x_re[cfg.k0+k], sym.x_im[cfg.k0+k]);
        else if (t != CT_DATA) begin
          sym.x_re[cfg.k0+k] = cfg.amp(t) * ((wk ^ pnb[0]) ? -1.0 : 1.0);
          sym.x_im[cfg.k0+k] = 0.0;
        end
      end
      dln_fft::ifft_bins(sym.x_re, sym.x_im, xr, xi);
      for (int m = cfg.n - cfg.g; m < cfg.n; m++) begin
        s_re.push_back(scale * xr[m]);
        s_im.push_back(scale * xi[m]);
      end
      sym.start_tx = s_re.size();
      for (int m = 0; m < cfg.n; m++) begin
        s_re.push_back(scale * xr[m]);
        s_im.push_back(scale * xi[m]);
      end
      syms.push_back(sym);
    end
    frame_no++;
  endfunction
endclass

// CHANNEL
// Multipath at the transmitter rate, sample-clock offset, carrier offset, AWGN, 12-bit input
class dln_channel;
  dln_rng rng;
  int delay[$];
  real tap_re[$], tap_im[$];
  real power_sum;
  // time variation: Doppler, carrier drift and jump, fade
  real doppler;  // largest tap Doppler, cycles per transmitter sample
  real tap_fd[$];
  real drift;  // carrier drift, cycles per sample per sample
  int jump_at;  // receiver sample of a carrier jump, -1 none
  real jump;  // cycles per sample
  int fade_at, fade_len;  // transmitter samples
  real fade_depth;  // amplitude at the bottom of the fade
  int step_at[$];  // receiver samples of carrier phase steps
  real step_turns[$];
  localparam int HALF = 32;  // resampler half length
  localparam int PHASES = 1024;
  real sinc_tab[];

  function new(dln_rng r);
    rng = r;
    doppler = 0.0;
    drift = 0.0;
    jump_at = -1;
    jump = 0.0;
    fade_len = 0;
    sinc_tab = new[2 * HALF * PHASES + 1];
    // Blackman-windowed sinc sampled at 1/PHASES
    for (int i = 0; i <= 2 * HALF * PHASES; i++) begin
      real x = real'(i) / PHASES - HALF;
      real win = 0.42 + 0.5 * $cos(PI * x / HALF) + 0.08 * $cos(2.0 * PI * x / HALF);
      sinc_tab[i] = (x == 0.0) ? 1.0 : win * $sin(PI * x) / (PI * x);
    end
  endfunction

  function void set_profile(int profile);
    int d_long[6] = '{0, 2, 17, 36, 75, 137};
    real p_long[6] = '{1.0, 0.3162, 0.1995, 0.1296, 0.1, 0.1};
    int d_twelve[12] = '{0, 1, 3, 4, 5, 7, 8, 12, 17, 24, 29, 49};
    real p_twelve[12] = '{0.2478, 0.1287, 0.3088, 0.4252, 0.49, 0.0365, 0.1197, 0.1948, 0.4187,
                          0.317, 0.2055, 0.1846};
    real ph;
    delay.delete();
    tap_re.delete();
    tap_im.delete();
    power_sum = 0.0;
    if (profile == CH_LONG_ECHO) begin
      for (int i = 0; i < 6; i++) add_tap(d_long[i], p_long[i], (i == 0) ? 0.0 : rng.uniform());
    end else if (profile == CH_TWELVE) begin
      for (int i = 0; i < 12; i++) add_tap(d_twelve[i], p_twelve[i], rng.uniform());
    end else if (profile == CH_PLATEAU) begin
      // pre-echo 3 dB down, main path 12 samples later, 0 dB echo 5 samples after it
      add_tap(0, 0.5, rng.uniform());
      add_tap(12, 1.0, 0.0);
      add_tap(17, 1.0, rng.uniform());
    end else add_tap(0, 1.0, 0.0);
    // each tap moves at the largest Doppler times the cosine of its own angle
    tap_fd.delete();
    foreach (delay[i]) tap_fd.push_back((doppler == 0.0) ? 0.0 : doppler * $cos(2.0 * PI * rng.uniform()));
  endfunction

  function void add_tap(int d, real pw, real turns);
    delay.push_back(d);
    tap_re.push_back($sqrt(pw) * $cos(2.0 * PI * turns));
    tap_im.push_back($sqrt(pw) * $sin(2.0 * PI * turns));
    power_sum += pw;
  endfunction

  // channel response at frequency f in cycles per sample, at transmitter sample t
  function void response(real f, output real hr, output real hi, input real t = 0.0);
    real tr, ti;
    hr = 0.0;
    hi = 0.0;
    foreach (delay[i]) begin
      real a = -2.0 * PI * f * delay[i];
      tap_at(i, t, tr, ti);
      hr += tr * $cos(a) - ti * $sin(a);
      hi += tr * $sin(a) + ti * $cos(a);
    end
  endfunction

  function void tap_at(int i, real t, output real tr, output real ti);
    real ph = tap_fd[i] * t;
    real a = 2.0 * PI * (ph - $floor(ph));
    if (tap_fd[i] == 0.0) begin
      tr = tap_re[i];
      ti = tap_im[i];
    end else begin
      tr = tap_re[i] * $cos(a) - tap_im[i] * $sin(a);
      ti = tap_re[i] * $sin(a) + tap_im[i] * $cos(a);
    end
  endfunction

  // raised-cosine dip of the signal amplitude
  function real fade_gain(int n);
    real x;
    if (fade_len <= 0 || n < fade_at || n >= fade_at + fade_len) return 1.0;
    x = real'(n - fade_at) / fade_len;
    return 1.0 - (1.0 - fade_depth) * 0.5 * (1.0 - $cos(2.0 * PI * x));
  endfunction

  function void multipath(ref real in_re[$], ref real in_im[$], output real out_re[],
                          output real out_im[]);
    int len = in_re.size();
    real tr[$], ti[$];
    bit moving = 0;
    out_re = new[len];
    out_im = new[len];
    foreach (delay[i]) begin
      tr.push_back(tap_re[i]);
      ti.push_back(tap_im[i]);
      if (tap_fd[i] != 0.0) moving = 1;
    end
    for (int n = 0; n < len; n++) begin
      real ar = 0.0, ai = 0.0, g;
      if (moving) begin
        foreach (delay[i]) begin
          real xr, xi;
          tap_at(i, n, xr, xi);
          tr[i] = xr;
          ti[i] = xi;
        end
      end
      foreach (delay[i]) if (n >= delay[i]) begin
        ar += tr[i] * in_re[n-delay[i]] - ti[i] * in_im[n-delay[i]];
        ai += tr[i] * in_im[n-delay[i]] + ti[i] * in_re[n-delay[i]];
      end
      g = fade_gain(n);
      out_re[n] = ar * g;
      out_im[n] = ai * g;
    end
  endfunction

  function real kernel(real x);
    real pos = (x + HALF) * PHASES;
    int i = int'($floor(pos));
    real fr = pos - i;
    if (i < 0 || i >= 2 * HALF * PHASES) return 0.0;
    return sinc_tab[i] * (1.0 - fr) + sinc_tab[i+1] * fr;
  endfunction

  // receiver sample n is the transmitter signal at time n / (1 + ppm 1e-6)
  function void resample(real ppm, ref real in_re[], ref real in_im[], output real out_re[],
                         output real out_im[]);
    real ratio = 1.0 / (1.0 + ppm * 1e-6);
    int len = in_re.size();
    int out_len = int'($floor((len - HALF - 1) / ratio));
    out_re = new[out_len];
    out_im = new[out_len];
    for (int n = 0; n < out_len; n++) begin
      real t = n * ratio;
      int t0 = int'($floor(t));
      real ar = 0.0, ai = 0.0;
      if (ppm == 0.0) begin
        out_re[n] = in_re[n];
        out_im[n] = in_im[n];
        continue;
      end
      for (int k = t0 - HALF + 1; k <= t0 + HALF; k++) begin
        if (k >= 0 && k < len) begin
          real w = kernel(t - k);
          ar += w * in_re[k];
          ai += w * in_im[k];
        end
      end
      out_re[n] = ar;
      out_im[n] = ai;
    end
  endfunction

  // carrier offset at receiver sample n, cycles per sample
  function real offset_at(real f, int n);
    return f + drift * n + ((jump_at >= 0 && n >= jump_at) ? jump : 0.0);
  endfunction

  // spectrum moved up by f cycles per sample, with the drift, the jump and the steps; sign -1 moves it back
  function void rotate(real f, ref real re[], ref real im[], input real sign = 1.0);
    for (int n = 0; n < re.size(); n++) begin
      real ph = f * n;
      real a, c, s, r;
      ph = ph - $floor(ph);
      if (drift != 0.0) begin
        ph += 0.5 * drift * real'(n) * real'(n);
        ph = ph - $floor(ph);
      end
      if (jump_at >= 0 && n >= jump_at) begin
        ph += jump * (n - jump_at);
        ph = ph - $floor(ph);
      end
      foreach (step_at[i]) if (n >= step_at[i]) ph += step_turns[i];
      a = 2.0 * PI * ph * sign;
      c = $cos(a);
      s = $sin(a);
      r = re[n] * c - im[n] * s;
      im[n] = re[n] * s + im[n] * c;
      re[n] = r;
    end
  endfunction
endclass

// REFERENCE RECEIVER
// Exact timing less the window offset, known parameters, LS on pilots, the estimator that CHEST selects
class dln_rx;
  real grid_re[], grid_im[];  // G_k on the Dx grid
  // The same estimator run on the noiseless pilots, and the noise variance that each estimate carries
  real grid0_re[], grid0_im[], grid_var[];
  bit usable[];  // per pilot phase
  real ls_err_max;  // largest pilot LS error against the true channel, relative

  // active bins turned back by the window offset, +2 pi (b - N/2) W / N for bin b
  static function void turn_bins(dln_cfg cfg, ref real yr[], ref real yi[], input int shift = -1);
    int offset = (shift < 0) ? cfg.window_offset() : shift;
    for (int b = cfg.k0; b < cfg.k0 + cfg.c; b++) begin
      real angle = 2.0 * PI * real'(b - cfg.n / 2) * offset / cfg.n;
      real bin_re = yr[b];
      yr[b] = bin_re * $cos(angle) - yi[b] * $sin(angle);
      yi[b] = bin_re * $sin(angle) + yi[b] * $cos(angle);
    end
  endfunction

  // one frame's symbols in order; stream is the reference input (no offsets)
  function void run_symbol(dln_sym sym, ref real st_re[], ref real st_im[], input real gain,
                           input real noise_bin, dln_channel ch);
    dln_cfg cfg = sym.cfg;
    real wr[], wi[], yr[], yi[];
    int offset = cfg.window_offset();
    int first = sym.start_tx - offset;

    // The window starts W = A + B ahead of the first useful sample, and its cells are turned back by W as the
    // core turns its own (FFT window), so the estimate sees the channel against the symbol timing.
    wr = new[cfg.n];
    wi = new[cfg.n];
    for (int m = 0; m < cfg.n; m++) begin
      if (first + m >= 0 && first + m < st_re.size()) begin
        wr[m] = st_re[first+m];
        wi[m] = st_im[first+m];
      end
    end
    dln_fft::fft_bins(wr, wi, yr, yi);
    turn_bins(cfg, yr, yi);
    estimate(sym, yr, yi, gain, noise_bin, ch, 0);
  endfunction

  // Estimate and equalize a symbol from its turned bins. With dec set the results go to the symbol's
  // decision fields and the truth fields are left alone.
  function void estimate(dln_sym sym, ref real yr[], ref real yi[], input real gain, input real noise_bin,
                         input dln_channel ch, input bit dec);
    dln_cfg cfg = sym.cfg;
    real lsr[], lsi[];
    bit is_pt[];
    real hr[], hi[];
    int pts[$];
    int t, pnb, k, a, b;
    int unsigned prbs;
    real ref_v, fr, chr, chi, den;
    real t_mid = sym.start_tx + cfg.n / 2;
    bit anc[];
    real er[], ei[];
    bit filter;
    int ph;
    real mu;
    real tr[], ti[];  // channel seen by the window
    real var_ls[];
    real er0[], ei0[], evar[];
    real hr0[], hi0[], hvar[];

    // least squares on the pilots of this symbol
    lsr = new[cfg.c];
    lsi = new[cfg.c];
    is_pt = new[cfg.c];
    tr = new[cfg.c];
    ti = new[cfg.c];
    var_ls = new[cfg.c];
    for (k = 0; k < cfg.c; k++) begin
      ch.response(real'(k + cfg.k0 - cfg.n / 2) / cfg.n, chr, chi, t_mid);
      tr[k] = gain * chr;
      ti[k] = gain * chi;
    end
    pnb = cfg.pn_bit(sym.l);
    prbs = cfg.tab.prbs_init;
    for (k = 0; k < cfg.c; k++) begin
      bit wk = lfsr_step(prbs, cfg.tab.prbs_taps, cfg.tab.prbs_len);
      t = cfg.ctype(sym.p2, sym.l, k);
      if (t == CT_SP || t == CT_CP || t == CT_EDGE || t == CT_P2) begin
        ref_v = cfg.amp(t) * ((wk ^ pnb[0]) ? -1.0 : 1.0);
        lsr[k] = yr[cfg.k0+k] / ref_v;
        lsi[k] = yi[cfg.k0+k] / ref_v;
        is_pt[k] = 1;
        var_ls[k] = noise_bin / (ref_v * ref_v);
        den = $sqrt((lsr[k] - tr[k]) ** 2 + (lsi[k] - ti[k]) ** 2) / gain;
        if (den > ls_err_max) ls_err_max = den;
      end
    end

    // anchors of the symbol and their values
    if (grid_re.size() != cfg.c || usable.size() != cfg.dy) begin
      grid_re = new[cfg.c];
      grid_im = new[cfg.c];
      grid0_re = new[cfg.c];
      grid0_im = new[cfg.c];
      grid_var = new[cfg.c];
      usable = new[cfg.dy];
    end
    anc = new[cfg.c];
    er = new[cfg.c];
    ei = new[cfg.c];
    er0 = new[cfg.c];
    ei0 = new[cfg.c];
    evar = new[cfg.c];
    filter = (cfg.chest_filter == 1);
    mu = 1.0 / (2.0 ** cfg.chest_shift);
    for (k = 0; k < cfg.c; k++) begin
      t = cfg.ctype(sym.p2, sym.l, k);
      ph = (((k + cfg.ksp) / cfg.dx) % cfg.dy);
      if (t == CT_P2 || t == CT_EDGE || (t == CT_CP && (!cfg.chest_cubic || (!sym.p2 && cfg.on_grid(k))))) begin
        anc[k] = 1;
        er[k] = lsr[k];
        ei[k] = lsi[k];
        er0[k] = tr[k];
        ei0[k] = ti[k];
        evar[k] = var_ls[k];
      end else if (t == CT_SP) begin
        anc[k] = 1;
        if (filter && usable[ph]) begin
          er[k] = grid_re[k] + (lsr[k] - grid_re[k]) / (2.0 ** cfg.chest_shift);
          ei[k] = grid_im[k] + (lsi[k] - grid_im[k]) / (2.0 ** cfg.chest_shift);
          er0[k] = grid0_re[k] + (tr[k] - grid0_re[k]) * mu;
          ei0[k] = grid0_im[k] + (ti[k] - grid0_im[k]) * mu;
          evar[k] = (1.0 - mu) ** 2 * grid_var[k] + mu * mu * var_ls[k];
        end else begin
          er[k] = lsr[k];
          ei[k] = lsi[k];
          er0[k] = tr[k];
          ei0[k] = ti[k];
          evar[k] = var_ls[k];
        end
      end else if (!sym.p2 && cfg.on_grid(k) && !is_pt[k] && usable[ph]) begin
        anc[k] = 1;
        er[k] = grid_re[k];
        ei[k] = grid_im[k];
        er0[k] = grid0_re[k];
        ei0[k] = grid0_im[k];
        evar[k] = grid_var[k];
      end
    end
    pts.delete();
    for (k = 0; k < cfg.c; k++) if (anc[k]) pts.push_back(k);

    // frequency interpolation: Catmull-Rom on evenly spaced inner segments, linear elsewhere
    hr = new[cfg.c];
    hi = new[cfg.c];
    hr0 = new[cfg.c];
    hi0 = new[cfg.c];
    hvar = new[cfg.c];
    for (int i = 0; i + 1 < pts.size(); i++) begin
      int d;
      bit cubic;
      a = pts[i];
      b = pts[i+1];
      d = b - a;
      cubic = cfg.chest_cubic && d <= 31 && i >= 1 && i + 2 < pts.size() && pts[i-1] == a - d && pts[i+2] == b + d;
      for (k = a; k <= b; k++) begin
        fr = real'(k - a) / d;
        if (cubic) begin
          real c0 = (-fr * fr * fr + 2.0 * fr * fr - fr) / 2.0;
          real c1 = (3.0 * fr * fr * fr - 5.0 * fr * fr + 2.0) / 2.0;
          real c2 = (-3.0 * fr * fr * fr + 4.0 * fr * fr + fr) / 2.0;
          real c3 = (fr * fr * fr - fr * fr) / 2.0;
          hr[k] = c0 * er[a-d] + c1 * er[a] + c2 * er[b] + c3 * er[b+d];
          hi[k] = c0 * ei[a-d] + c1 * ei[a] + c2 * ei[b] + c3 * ei[b+d];
          hr0[k] = c0 * er0[a-d] + c1 * er0[a] + c2 * er0[b] + c3 * er0[b+d];
          hi0[k] = c0 * ei0[a-d] + c1 * ei0[a] + c2 * ei0[b] + c3 * ei0[b+d];
          hvar[k] = c0 * c0 * evar[a-d] + c1 * c1 * evar[a] + c2 * c2 * evar[b] + c3 * c3 * evar[b+d];
        end else begin
          hr[k] = er[a] * (1.0 - fr) + er[b] * fr;
          hi[k] = ei[a] * (1.0 - fr) + ei[b] * fr;
          hr0[k] = er0[a] * (1.0 - fr) + er0[b] * fr;
          hi0[k] = ei0[a] * (1.0 - fr) + ei0[b] * fr;
          hvar[k] = (1.0 - fr) ** 2 * evar[a] + fr * fr * evar[b];
        end
      end
    end
    for (k = 0; k < pts[0]; k++) begin
      hr[k] = er[pts[0]];
      hi[k] = ei[pts[0]];
      hr0[k] = er0[pts[0]];
      hi0[k] = ei0[pts[0]];
      hvar[k] = evar[pts[0]];
    end
    for (k = pts[pts.size()-1]; k < cfg.c; k++) begin
      hr[k] = er[pts[pts.size()-1]];
      hi[k] = ei[pts[pts.size()-1]];
      hr0[k] = er0[pts[pts.size()-1]];
      hi0[k] = ei0[pts[pts.size()-1]];
      hvar[k] = evar[pts[pts.size()-1]];
    end

    // grid update: a P2 symbol sets every grid carrier, a data symbol its scattered pilots
    if (sym.p2) begin
      for (k = 0; k < cfg.c; k++) begin
        if (cfg.on_grid(k)) begin
          grid_re[k] = hr[k];
          grid_im[k] = hi[k];
          grid0_re[k] = hr0[k];
          grid0_im[k] = hi0[k];
          grid_var[k] = hvar[k];
        end
      end
      foreach (usable[i]) usable[i] = 1;
    end else begin
      for (k = 0; k < cfg.c; k++) begin
        if (cfg.ctype(0, sym.l, k) == CT_SP) begin
          grid_re[k] = er[k];
          grid_im[k] = ei[k];
          grid0_re[k] = er0[k];
          grid0_im[k] = ei0[k];
          grid_var[k] = evar[k];
        end
      end
    end

    // equalization in output order
    if (dec) begin
      sym.d_re = new[sym.cd];
      sym.d_im = new[sym.cd];
      sym.d_h2 = new[sym.cd];
      for (int q = 0; q < sym.cd; q++) begin
        k = sym.dpos[sym.h[q]];
        den = hr[k] * hr[k] + hi[k] * hi[k];
        if (den < 1e-30) den = 1e-30;
        sym.d_re[q] = port_cell((yr[cfg.k0+k] * hr[k] + yi[cfg.k0+k] * hi[k]) / den);
        sym.d_im[q] = port_cell((yi[cfg.k0+k] * hr[k] - yr[cfg.k0+k] * hi[k]) / den);
        sym.d_h2[q] = den * FE_GAIN * FE_GAIN;
      end
      sym.dec_valid = 1;
      return;
    end
    sym.m_re = new[sym.cd];
    sym.m_im = new[sym.cd];
    sym.sig2 = new[sym.cd];
    sym.h2 = new[sym.cd];
    sym.held = new[sym.cd];
    sym.rho = new[sym.cd];
    sym.pred2 = new[sym.cd];
    for (int q = 0; q < sym.cd; q++) begin
      k = sym.dpos[sym.h[q]];
      den = hr[k] * hr[k] + hi[k] * hi[k];
      if (den < 1e-30) den = 1e-30;
      sym.m_re[q] = (yr[cfg.k0+k] * hr[k] + yi[cfg.k0+k] * hi[k]) / den;
      sym.m_im[q] = (yi[cfg.k0+k] * hr[k] - yr[cfg.k0+k] * hi[k]) / den;
      // The port saturates the cell, so a cell in a deep notch is compared as the port carries it.
      sym.m_re[q] = port_cell(sym.m_re[q]);
      sym.m_im[q] = port_cell(sym.m_im[q]);
      sym.h2[q] = den * FE_GAIN * FE_GAIN;
      ch.response(real'(k + cfg.k0 - cfg.n / 2) / cfg.n, chr, chi, t_mid);
      den = gain * gain * (chr * chr + chi * chi);
      if (den < 1e-30) den = 1e-30;
      sym.sig2[q] = noise_bin / den;
      // Against the noiseless estimate h0 = H + b, a complex error x of variance rho gives
      // E 1/|1+x|^2 = 1 + rho + 2 rho^2 + ... and E |x|^2/|1+x|^2 = rho + 2 rho^2 + ..., for the cell's
      // own noise and for the cell times the estimate's noise and bias.
      sym.held[q] = anc[k];
      begin
        real h0 = hr0[k] * hr0[k] + hi0[k] * hi0[k];
        real r;
        if (h0 < 1e-30) h0 = 1e-30;
        r = hvar[k] / h0;
        sym.rho[q] = r;
        sym.pred2[q] = (noise_bin * (1.0 + r + 2.0 * r * r) +
                        (sym.v_re[q] ** 2 + sym.v_im[q] ** 2) *
                        (hvar[k] * (1.0 + 2.0 * r) +
                         ((hr0[k] - tr[k]) ** 2 + (hi0[k] - ti[k]) ** 2) * (1.0 + r + 2.0 * r * r))) / h0;
      end
    end
  endfunction
endclass

// DECISIONS OF THE CORE
// Window positions and offset words recorded by the bound monitor, and the reference receiver replayed on
// them. The words are applied at the sample that the specification names from the window positions, never
// where the core applied them.
localparam real FE_MER_MIN_DB = 40.0;  // resampler and derotator (Cell output)
// The front end's own error is not white: over 16 samples its power reached 3.2 times the window's mean in
// the runs made. A word step of d rad on the edge samples adds d^2 of their power, so six times the mean
// catches a step above about 0.013 rad where the front end is at 45 dB.
localparam int EDGE = 16;
localparam real EDGE_RATIO = 6.0;
localparam int EDGE_GAP = 20;  // shortest gap whose update leaves both windows' edges clean, with margin
localparam real TIMING_EARLY = 4.0;  // symbol timing before the first path, at most (FFT window)

class dln_window_rec;
  int start;  // front-end sample index of the first sample
  int shift;  // W of the descriptor
  int l;
  bit p2;
  int log2;
  bit warm;
  bit discard;
  int epoch;
endclass

class dln_update_rec;
  bit track_start;  // the words in force when tracking starts, not an update
  int s;  // front-end sample index that sync had given last
  longint k;  // input sample taken first after the pulse
  int sample;  // update sample that sync names, 16 bits
  int unsigned freq;
  int unsigned phase;
  int rate;
  int epoch;
endclass

typedef class dln_replay;

class dln_decisions;
  static bit present;
  static longint origin[$];  // input sample 0 of each epoch, in the driver's count
  static int first_out[$];  // sample index of the front end's output 0 of each epoch
  static bit want_first;
  static dln_update_rec pending[$];
  static dln_replay replay;
  // each front-end sample and the words that trk offered in its cycle, by sample index
  localparam int RING = 1 << 17;
  static int fe_ring[RING];
  static int unsigned freq_ring[RING], phase_ring[RING], rate_ring[RING];

  static function void new_epoch(longint sample);
    origin.push_back(sample);
    want_first = 1;
  endfunction

  static function void fe_sample(int index, int data, int unsigned freq, int unsigned phase, int unsigned rate);
    if (want_first) begin
      first_out.push_back(index);
      want_first = 0;
    end
    fe_ring[index & (RING - 1)] = data;
    freq_ring[index & (RING - 1)] = freq;
    phase_ring[index & (RING - 1)] = phase;
    rate_ring[index & (RING - 1)] = rate;
  endfunction

  static function dln_update_rec make_update(bit track_start, int s, longint k, int sample, int unsigned freq,
                                            int unsigned phase, int unsigned rate);
    dln_update_rec u = new;
    u.track_start = track_start;
    u.s = s;
    u.k = k;
    u.sample = sample;
    u.freq = freq;
    u.phase = phase & 16'hFFFF;
    u.rate = (rate & 24'h800000) ? int'(rate | 32'hFF00_0000) : int'(rate & 24'hFFFFFF);
    u.epoch = origin.size() - 1;
    return u;
  endfunction

  static function void add_update(bit track_start, int s, longint k, int sample, int unsigned freq,
                                  int unsigned phase, int unsigned rate);
    pending.push_back(make_update(track_start, s, k, sample, freq, phase, rate));
  endfunction

  static function void add_window(int start, int shift, int l, bit p2, int log2, bit warm, bit discard);
    dln_window_rec w = new;
    w.start = start;
    w.shift = shift;
    w.l = l;
    w.p2 = p2;
    w.log2 = log2;
    w.warm = warm;
    w.discard = discard;
    w.epoch = origin.size() - 1;
    if (replay != null) replay.window(w, pending);
    pending.delete();
  endfunction
endclass

class dln_replay;
  dln_tx tx;
  dln_channel ch;
  dln_rx rx;
  real in_re[], in_im[];  // the core's input, in the driver's order
  real ppm;
  real lvl, sigma;
  // replay state of the current epoch: phase accumulator and input time in units of 2^-32
  int epoch;
  longint origin;
  longint phi, k_ref;
  int unsigned freq, phase;
  longint tau, n_ref;
  int rate;
  bit have_words;
  dln_window_rec prev;
  dln_update_rec named[$];  // updates of this tracking not yet matched to a gap
  // tail edge of the last window, compared once the gap after it is known
  bit tail_open;
  real tail_ratio;
  int tail_g;
  string tail_at;
  // The phase accumulated in acquisition, where the words change at samples that the ports do not show, is
  // measured on the first window of each tracking and held for the rest of it.
  bit fe_fixed;
  real fe_turn_re, fe_turn_im;
  bit show;
  // results
  int windows, unmatched;
  int timing_bad, timing_skipped;
  real timing_lo, timing_hi;
  string timing_first;
  int named_checked, named_bad, named_skipped;
  string named_first;
  int fe_windows, fe_bad;
  real fe_worst;
  string fe_first;
  int edge_count, edge_bad;
  real edge_worst;
  string edge_first;
  // words applied at each update, for the loop checks
  longint word_sample[$];
  int unsigned word_freq[$];
  int word_rate[$];

  function new(dln_tx t, dln_channel c, real p, real level, real sd);
    tx = t;
    ch = c;
    rx = new;
    ppm = p;
    lvl = level;
    sigma = sd;
    epoch = -1;
    timing_lo = 1e9;
    timing_hi = -1e9;
    fe_worst = 999.0;
    show = $test$plusargs("SHOW_DECISIONS");
  endfunction

  // input time of front-end sample n, relative to the epoch's origin
  function real time_of(int n);
    longint t = tau + longint'(n - n_ref) * (64'sd4294967296 + rate);
    return real'(t) / 4294967296.0;
  endfunction

  function void start_epoch(int e);
    epoch = e;
    origin = dln_decisions::origin[e];
    // a reset, a software reset and the clearing of ENABLE all clear the offset words (Resets)
    rate = 0;
    freq = 0;
    phase = 0;
    phi = 0;
    k_ref = 0;
    tau = 0;
    // the sample index need not restart with the epoch
    n_ref = (e < dln_decisions::first_out.size()) ? dln_decisions::first_out[e] : 0;
    prev = null;
    named.delete();
    tail_open = 0;
  endfunction

  // new words from input sample k and front-end sample n
  function void apply(longint k, int n, dln_update_rec u);
    phi += (k - k_ref) * longint'(freq);
    k_ref = k;
    tau += longint'(n - n_ref) * (64'sd4294967296 + rate);
    n_ref = n;
    freq = u.freq;
    phase = u.phase;
    rate = u.rate;
    have_words = 1;
  endfunction

  // transmitted symbol whose first path starts nearest the window's timing
  function dln_sym match(dln_window_rec w, real timing);
    dln_sym best = null;
    real best_d = 0.0;
    foreach (tx.syms[i]) begin
      dln_sym s = tx.syms[i];
      real d;
      if (s.l != w.l || s.p2 != w.p2 || s.cfg.fft_log2 != w.log2) continue;
      d = timing - real'(s.start_tx) * (1.0 + ppm * 1e-6);
      if (rabs(d) > (s.cfg.n + s.cfg.g) / 2) continue;
      if (best == null || rabs(d) < rabs(best_d)) begin
        best = s;
        best_d = d;
      end
    end
    return best;
  endfunction

  function void window(dln_window_rec w, ref dln_update_rec ups[$]);
    int n = 1 << w.log2;
    dln_sym sym;
    real timing;
    int g, advance;
    int gap;

    if (w.epoch < 0) return;
    windows++;
    if (w.epoch != epoch) start_epoch(w.epoch);

    // A new epoch clears the words, so updates of an earlier one are dropped. The words in force when
    // tracking starts begin the phase reference, and updates named before it belong to no gap.
    foreach (ups[i]) begin
      if (ups[i].epoch != w.epoch) continue;
      if (ups[i].track_start) begin
        apply(ups[i].k - origin, ups[i].s, ups[i]);
        phi = 0;
        prev = null;
        fe_fixed = 0;
        named.delete();
        tail_open = 0;
      end else named.push_back(ups[i]);
    end
    ups.delete();

    // guard of the window's format, from the symbol nearest the timing before the words of this gap
    sym = match(w, real'(origin) + time_of(w.start + w.shift));
    g = (sym != null) ? sym.cfg.g : 0;
    gap = g;

    // GAP BEFORE THE WINDOW
    // The words that the core named for the gap, applied at the gap's update sample m = e + floor(L / 2):
    // the rate word from output m, frequency and phase from input sample K = floor(t_m) + 1. The sample
    // that sync names is checked against m. A window whose earlier neighbour was not filled in this
    // tracking takes the grid's previous position with the same W and no move, and its gap goes unchecked.
    if (sym != null) begin
      bit known = (prev != null);
      int n_prev = known ? (1 << prev.log2) : n;
      int s_prev = known ? prev.start : 0;
      int e, m, count = 0;
      longint k_u;
      dln_update_rec u = null;
      if (known) begin
        e = s_prev + n_prev + ((w.l == 0) ? 2048 : 0);
        // a window missing in between leaves two gaps here
        if (w.start - e < 0 || w.start - e >= n_prev / 2) known = 0;
      end
      if (!known) begin
        n_prev = n;
        s_prev = w.start - n - g - ((w.l == 0) ? 2048 : 0);
        e = s_prev + n_prev + ((w.l == 0) ? 2048 : 0);
        named_skipped++;
      end
      gap = w.start - e;
      m = e + gap / 2;

      // updates named from the earlier window's start on belong to this gap
      while (named.size() > 0 && named[0].s < w.start) begin
        dln_update_rec v = named.pop_front();
        if (v.s >= s_prev) begin
          u = v;
          count++;
        end
      end
      if (known) begin
        string at = $sformatf("gap from %0d to %0d before window l %0d (L %0d, W %0d after %0d)", e, w.start - 1,
                              w.l, gap, w.shift, prev.shift);
        named_checked++;
        if (count != 1 || u.sample != (m & 16'hFFFF)) begin
          named_bad++;
          if (named_first == "") begin
            if (count == 0) named_first = $sformatf("no update named in the %s, m %0d", at, m);
            else if (count > 1) named_first = $sformatf("%0d updates named in the %s, m %0d", count, at, m);
            else
              named_first = $sformatf("update sample %0d named at front-end sample %0d for the %s, m %0d (%0d)",
                                      u.sample, u.s, at, m & 16'hFFFF, m);
          end
        end

        // the earlier window's tail, now that its gap is known
        if (tail_open && gap >= EDGE_GAP) edge_check(tail_ratio, tail_at, "last");
      end
      tail_open = 0;

      // without a named update the words at the naming sample stand in, so a lost update shows in the front end
      if (u == null) begin
        int index = (s_prev + n_prev - 64) & (dln_decisions::RING - 1);
        u = dln_decisions::make_update(0, s_prev + n_prev - 64, 0, 0, dln_decisions::freq_ring[index],
                                       dln_decisions::phase_ring[index], dln_decisions::rate_ring[index]);
      end
      k_u = longint'($floor(time_of(m))) + 1;
      apply(k_u, m, u);
      word_sample.push_back(origin + k_u);
      word_freq.push_back(u.freq);
      word_rate.push_back(u.rate);
    end
    prev = w;
    if (!have_words) return;

    timing = real'(origin) + time_of(w.start + w.shift);
    sym = match(w, timing);
    if (sym == null) begin
      unmatched++;
      return;
    end
    sym.timing_error = timing - real'(sym.start_tx) * (1.0 + ppm * 1e-6);
    advance = sym.cfg.g / 4;
    if (advance > 32) advance = 32;
    // The bound holds for the windows read out to the output; warm windows serve the loops' pull-in. A window
    // of a symbol that must never be output, which the scoreboard fails if it is, is held at its fill and
    // discarded later, so its descriptor does not show it.
    if (w.warm || w.discard || sym.forbid) timing_skipped++;
    else begin
      if (sym.timing_error < timing_lo) timing_lo = sym.timing_error;
      if (sym.timing_error > timing_hi) timing_hi = sym.timing_error;
    end
    if (!w.warm && !w.discard && !sym.forbid && (sym.timing_error < -TIMING_EARLY || sym.timing_error > advance)) begin
      timing_bad++;
      if (timing_first == "")
        timing_first = $sformatf("frame %0d l %0d: symbol timing %0.2f samples from the first path, allowed %0.0f to %0d",
                                 sym.frame, sym.l, sym.timing_error, -TIMING_EARLY, advance);
    end
    // a window transformed but never read out leaves the channel estimate alone
    if (w.discard && !w.warm) return;
    run(w, sym, gap);
  endfunction

  function void edge_check(real ratio, string at, string which);
    edge_count++;
    if (show) $display("decisions: %s, error power of the %s %0d samples %0.2f times the window's", at, which, EDGE, ratio);
    if (ratio > edge_worst) edge_worst = ratio;
    if (ratio > EDGE_RATIO) begin
      edge_bad++;
      if (edge_first == "")
        edge_first = $sformatf("%s: error power of the %s %0d samples %0.2f times the window's", at, which, EDGE, ratio);
    end
  endfunction

  // the last window's tail, with the gap after it taken as G
  function void finish();
    if (tail_open && tail_g >= EDGE_GAP) edge_check(tail_ratio, tail_at, "last");
    tail_open = 0;
  endfunction

  // the window's samples from the core's input with the replayed words, then the receiver on its bins
  function void run(dln_window_rec w, dln_sym sym, int gap);
    dln_cfg cfg = sym.cfg;
    int n = cfg.n;
    real wr[], wi[], yr[], yi[];
    real xr[], xi[];
    real t0 = time_of(w.start), t1 = time_of(w.start + n - 1);
    longint lo = longint'($floor(t0)) - dln_channel::HALF, hi = longint'($floor(t1)) + dln_channel::HALF + 1;
    real e2 = 0.0, s2 = 0.0, fe_db, e_head = 0.0, e_tail = 0.0;

    // derotated input over the window's span
    xr = new[hi - lo + 1];
    xi = new[hi - lo + 1];
    for (longint k = lo; k <= hi; k++) begin
      longint a = origin + k;
      longint ph = phi + (k - k_ref) * longint'(freq);
      real turns = real'(ph & 64'hFFFF_FFFF) / 4294967296.0 + real'(phase) / 65536.0;
      real c = $cos(2.0 * PI * turns), sn = $sin(2.0 * PI * turns);
      if (a < 0 || a >= in_re.size()) continue;
      xr[k-lo] = in_re[a] * c + in_im[a] * sn;
      xi[k-lo] = in_im[a] * c - in_re[a] * sn;
    end

    // interpolated at each front-end sample's input time
    wr = new[n];
    wi = new[n];
    for (int m = 0; m < n; m++) begin
      longint t = tau + longint'(w.start + m - n_ref) * (64'sd4294967296 + rate);
      longint k0 = t >>> 32;
      if ((t & 64'hFFFF_FFFF) == 0) begin
        wr[m] = xr[k0-lo];
        wi[m] = xi[k0-lo];
      end else begin
        real f = real'(t & 64'hFFFF_FFFF) / 4294967296.0;
        for (longint k = k0 - dln_channel::HALF + 1; k <= k0 + dln_channel::HALF; k++) begin
          real kw = ch.kernel(f + real'(k0 - k));
          wr[m] += kw * xr[k-lo];
          wi[m] += kw * xi[k-lo];
        end
      end
    end

    // the front end's own samples of the window against these
    if (dln_decisions::present) begin
      if (!fe_fixed) begin
        real cr = 0.0, ci = 0.0, mag;
        for (int m = 0; m < n; m++) begin
          int v = dln_decisions::fe_ring[(w.start + m) & (dln_decisions::RING - 1)];
          real fi = $signed(v[11:0]), fq = $signed(v[23:12]);
          cr += fi * wr[m] + fq * wi[m];
          ci += fq * wr[m] - fi * wi[m];
        end
        mag = $sqrt(cr * cr + ci * ci);
        fe_turn_re = (mag > 0.0) ? cr / mag : 1.0;
        fe_turn_im = (mag > 0.0) ? ci / mag : 0.0;
        fe_fixed = 1;
      end
      for (int m = 0; m < n; m++) begin
        int v = dln_decisions::fe_ring[(w.start + m) & (dln_decisions::RING - 1)];
        real fi = $signed(v[11:0]), fq = $signed(v[23:12]);
        real rr = FE_GAIN * (wr[m] * fe_turn_re - wi[m] * fe_turn_im);
        real ri = FE_GAIN * (wr[m] * fe_turn_im + wi[m] * fe_turn_re);
        real em = (fi - rr) ** 2 + (fq - ri) ** 2;
        e2 += em;
        s2 += rr * rr + ri * ri;
        if (m < EDGE) e_head += em;
        if (m >= n - EDGE) e_tail += em;
      end
      fe_db = (e2 <= 0.0) ? 999.0 : 10.0 * $log10(s2 / e2);

      // A word applied inside the window shows first at its edges. Where the specification lets the
      // change reach a window (a gap under EDGE_GAP samples), that edge is not compared.
      if (e2 > 0.0) begin
        string at = $sformatf("frame %0d l %0d", sym.frame, sym.l);
        if (gap >= EDGE_GAP) edge_check((e_head / EDGE) / (e2 / n), at, "first");
        tail_open = 1;
        tail_ratio = (e_tail / EDGE) / (e2 / n);
        tail_g = sym.cfg.g;
        tail_at = at;
      end
      if (show)
        $display("decisions: frame %0d l %0d window from %0d W %0d, timing %0.2f, words %0d %0d %0d, front end %0.2f dB, held turn %0.4f",
                 sym.frame, sym.l, w.start, w.shift, sym.timing_error, $signed(freq), phase, rate, fe_db,
                 $atan2(fe_turn_im, fe_turn_re) / (2.0 * PI));
      fe_windows++;
      if (fe_db < fe_worst) fe_worst = fe_db;
      if (fe_db < FE_MER_MIN_DB) begin
        // where the front end's samples match best, for the report
        int best_d = 0;
        real best_c = -1.0;
        for (int d = -8; d <= 8; d++) begin
          real cr = 0.0, ci = 0.0;
          for (int m = 8; m < n - 8; m++) begin
            int v = dln_decisions::fe_ring[(w.start + m) & (dln_decisions::RING - 1)];
            real fi = $signed(v[11:0]), fq = $signed(v[23:12]);
            cr += fi * wr[m+d] + fq * wi[m+d];
            ci += fq * wr[m+d] - fi * wi[m+d];
          end
          if (cr * cr + ci * ci > best_c) begin
            best_c = cr * cr + ci * ci;
            best_d = d;
          end
        end
        if (show) $display("decisions: frame %0d l %0d: the front end's samples match the replay best %0d samples on", sym.frame, sym.l, best_d);
        fe_bad++;
        if (fe_first == "")
          fe_first = $sformatf("frame %0d l %0d: front-end samples %0d to %0d at %0.2f dB against the replayed words",
                               sym.frame, sym.l, w.start, w.start + n - 1, fe_db);
      end
    end

    dln_fft::fft_bins(wr, wi, yr, yi);
    dln_rx::turn_bins(cfg, yr, yi, w.shift);
    rx.estimate(sym, yr, yi, n * lvl * sym.scale, n * 2.0 * sigma * sigma, ch, 1);
  endfunction
endclass

// VECTOR EXPORT
// Files for the NumPy cross-check, format in EXPORT.rst
class dln_export;
  static function void write_cplx(string path, real re[], real im[]);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s", path));
      return;
    end
    foreach (re[i]) $fdisplay(fd, "%.17g %.17g", re[i], im[i]);
    $fclose(fd);
  endfunction

  static function void write_index(string path, int h[]);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s", path));
      return;
    end
    foreach (h[i]) $fdisplay(fd, "%0d", h[i]);
    $fclose(fd);
  endfunction

  static function string perm_text(int p[]);
    string s = "";
    foreach (p[i]) s = {s, $sformatf(" %0d", p[i])};
    return s;
  endfunction

  // first data symbol of the first frame, its reference-receiver window, the last preamble
  static function void write(string dir, dln_tx tx, ref real st_re[], ref real st_im[],
                             input int seed);
    dln_sym sym = null;
    dln_cfg cfg;
    real ore[], oim[], wre[], wim[];
    int fd;
    foreach (tx.syms[i]) if (sym == null && !tx.syms[i].p2) sym = tx.syms[i];
    if (sym == null) begin
      tb_error("export: no data symbol");
      return;
    end
    cfg = sym.cfg;
    write_cplx({dir, "/ifft_in.txt"}, sym.x_re, sym.x_im);
    dln_fft::ifft_bins(sym.x_re, sym.x_im, ore, oim);
    write_cplx({dir, "/ifft_out.txt"}, ore, oim);
    wre = new[cfg.n];
    wim = new[cfg.n];
    for (int m = 0; m < cfg.n; m++) begin
      wre[m] = st_re[sym.start_tx-cfg.window_offset()+m];
      wim[m] = st_im[sym.start_tx-cfg.window_offset()+m];
    end
    write_cplx({dir, "/fft_in.txt"}, wre, wim);
    dln_fft::fft_bins(wre, wim, ore, oim);
    write_cplx({dir, "/fft_out.txt"}, ore, oim);
    dln_rx::turn_bins(cfg, ore, oim);
    write_cplx({dir, "/turn_out.txt"}, ore, oim);
    write_cplx({dir, "/pre_ifft_in.txt"}, tx.pre_cells_re, tx.pre_cells_im);
    write_cplx({dir, "/pre_ifft_out.txt"}, tx.pre_a_re, tx.pre_a_im);
    write_index({dir, "/deint_even_data.txt"}, cfg.h_even_data);
    write_index({dir, "/deint_odd_data.txt"}, cfg.h_odd_data);
    write_index({dir, "/deint_even_p2.txt"}, cfg.h_even_p2);
    write_index({dir, "/deint_odd_p2.txt"}, cfg.h_odd_p2);
    fd = $fopen({dir, "/params.txt"}, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s/params.txt", dir));
      return;
    end
    $fdisplay(fd, "fft_log2 %0d", cfg.fft_log2);
    $fdisplay(fd, "n %0d", cfg.n);
    $fdisplay(fd, "nr %0d", cfg.nr);
    $fdisplay(fd, "independent %0d", cfg.independent);
    $fdisplay(fd, "even_taps %0d", cfg.taps_even);
    $fdisplay(fd, "odd_taps %0d", cfg.taps_odd);
    $fdisplay(fd, "even_perm%s", perm_text(cfg.perm_even));
    $fdisplay(fd, "odd_perm%s", perm_text(cfg.perm_odd));
    $fdisplay(fd, "cd_data %0d", cfg.cd_data);
    $fdisplay(fd, "cd_p2 %0d", cfg.cd_p2);
    $fdisplay(fd, "g %0d", cfg.g);
    $fdisplay(fd, "backoff %0d", cfg.backoff);
    $fdisplay(fd, "k0 %0d", cfg.k0);
    $fdisplay(fd, "c %0d", cfg.c);
    $fdisplay(fd, "seed %0d", seed);
    $fclose(fd);
    $display("export: vectors of %s written to %s", cfg.describe(), dir);
  endfunction
endclass
