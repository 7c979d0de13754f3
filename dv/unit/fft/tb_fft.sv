// Unit testbench for dln_fft against numpy.fft vectors
module tb_fft #(
    parameter int FFT_MAX_LOG2 = 15
);

  localparam int MIN_LOG2 = 6;
  localparam int N_MAX = 1 << FFT_MAX_LOG2;
  localparam int RD_LAT = 3;
  localparam int DL_LAT = 3;
  localparam int CAP_DEPTH = 256;
  localparam string CASE_DIR = "build/cases/fft/";
  localparam string SMALL_GENERATOR = "python3 dv/py/fft_vectors.py --out ";
  localparam string GENERATOR = "python3 dv/py/fft_vectors.py --large --out ";
  // The chain may lose 0.5 dB of MER at 30 dB SNR, so all implementation noise
  // stays 39 dB under the signal. Half of that noise power goes to the FFT.
  localparam real SQNR_MIN_DB = 42.0;
  localparam real DC_MAX_LSB = 2.0;
  // Small inputs end at exponent 0, where the output grid itself limits the
  // SQNR. The bound is then the SQNR of ideal rounding to that grid, less a margin.
  localparam real GRID_MARGIN_DB = 4.0;
  // A bin whose error stands far out of the error's spread is a bias or a bad
  // twiddle, which the SQNR over all bins hides at 8K and above.
  localparam real OUTLIER_SIGMA = 6.0;
  localparam longint WATCHDOG_CYCLES = 5_000_000;
  localparam int N = 32768;
  localparam int SYMBOL_CYCLES = 231168;  // 33,024 samples x 7 cycles, GI 1/128
  localparam int CARRIERS = 27841;
  localparam string KINDS[4] = '{"small", "impulse", "tone", "dc"};
  localparam int SIZES[4] = '{6, 7, 10, 11};

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  logic sw_rst = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DUT PORTS
  logic        sync_tracking = 1'b0;
  logic        sync_fill_valid = 1'b0;
  logic [14:0] sync_fill_addr = '0;
  logic [23:0] sync_fill_data = '0;
  logic        sync_fill_done = 1'b0;
  logic [47:0] sync_fill_desc = '0;
  logic        gi_dl_en = 1'b0;
  logic        gi_dl_we = 1'b0;
  logic [15:0] gi_dl_addr = '0;
  logic [23:0] gi_dl_wdata = '0;
  logic [23:0] fft_dl_rdata;
  wire fft_dl_ready;
  logic        sig_fft_req = 1'b0;
  logic        fft_pre_active;
  logic        fft_pre_done;
  logic [ 4:0] fft_pre_exp;
  logic [ 3:0] fft_cap_en;
  logic [ 3:0] fft_cap_we;
  logic [31:0] fft_cap_addr;
  logic [95:0] fft_cap_wdata;
  logic [95:0] cap_rdata;
  logic        fft_work_valid;
  logic [47:0] fft_work_desc;
  logic        fft_work_abort;
  logic        fft_rd_en = 1'b0;
  logic [14:0] fft_rd_addr = '0;
  logic [23:0] fft_rd_data;
  logic        work_done = 1'b0;
  logic        fft_drop;
  logic [ 1:0] sync_open = 2'b00;
  logic [ 1:0] sync_discard = 2'b00;
  logic        fft_tag;
  logic        fft_tag_bank;
  logic        sync_miss_hold = 1'b0;
  logic        sync_miss_discard = 1'b0;
  logic [ 6:0] sync_slot_cancel = 7'd0;
  logic        pmap_own = 1'b0;
  logic        fft_untag;
  logic        fft_take;
  logic [ 6:0] fft_slot_free;

  dln_fft #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .MIN_LOG2    (MIN_LOG2)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (sw_rst),
      .sync_tracking  (sync_tracking),
      .sync_fill_valid(sync_fill_valid),
      .sync_fill_addr (sync_fill_addr),
      .sync_fill_data (sync_fill_data),
      .sync_fill_done (sync_fill_done),
      .sync_fill_desc (sync_fill_desc),
      .sync_open      (sync_open),
      .sync_discard   (sync_discard),
      .sync_miss_hold (sync_miss_hold),
      .sync_miss_discard(sync_miss_discard),
      .sync_slot_cancel(sync_slot_cancel),
      .pmap_own       (pmap_own),
      .gi_dl_en       (gi_dl_en),
      .gi_dl_we       (gi_dl_we),
      .gi_dl_addr     (gi_dl_addr),
      .gi_dl_wdata    (gi_dl_wdata),
      .fft_dl_rdata   (fft_dl_rdata),
      .fft_dl_ready   (fft_dl_ready),
      .sig_fft_req    (sig_fft_req),
      .fft_pre_active (fft_pre_active),
      .fft_pre_done   (fft_pre_done),
      .fft_pre_exp    (fft_pre_exp),
      .fft_cap_en     (fft_cap_en),
      .fft_cap_we     (fft_cap_we),
      .fft_cap_addr   (fft_cap_addr),
      .fft_cap_wdata  (fft_cap_wdata),
      .cap_rdata      (cap_rdata),
      .fft_work_valid (fft_work_valid),
      .fft_work_desc  (fft_work_desc),
      .fft_work_abort (fft_work_abort),
      .fft_rd_en      (fft_rd_en),
      .fft_rd_addr    (fft_rd_addr),
      .fft_rd_data    (fft_rd_data),
      .work_done      (work_done),
      .fft_drop       (fft_drop),
      .fft_tag        (fft_tag),
      .fft_tag_bank   (fft_tag_bank),
      .fft_untag      (fft_untag),
      .fft_take       (fft_take),
      .fft_slot_free  (fft_slot_free)
  );

  // CAPTURE BANK MODEL
  logic [23:0] cap_mem[4][CAP_DEPTH];
  logic [95:0] cap_rdata_q = '0;
  assign cap_rdata = cap_rdata_q;

  always @(posedge clk) begin
    for (int k = 0; k < 4; k++) begin
      if (fft_cap_en[k]) begin
        if (!fft_pre_active) $error("capture bank %0d enabled while fft_pre_active is low", k);
        if (fft_cap_we[k]) cap_mem[k][fft_cap_addr[8*k+:8]] <= fft_cap_wdata[24*k+:24];
        else cap_rdata_q[24*k+:24] <= cap_mem[k][fft_cap_addr[8*k+:8]];
      end
    end
  end

  // EVENT COUNTERS
  int abort_count = 0;
  int drop_count = 0;
  int pre_done_count = 0;
  int tag_count = 0;
  logic last_tag_bank = 1'b0;
  always @(posedge clk) begin
    if (fft_tag) begin
      tag_count <= tag_count + 1;
      last_tag_bank <= fft_tag_bank;
    end
  end

  int untag_count = 0;
  logic last_untag_bank = 1'b0;
  int take_count = 0;
  always @(posedge clk) begin
    if (fft_untag) begin
      untag_count <= untag_count + 1;
      last_untag_bank <= fft_tag_bank;
    end
    if (fft_take) take_count <= take_count + 1;
  end

  // With no pmap taking symbols, every symbol leaves the work buffer here and
  // releases its slot once.
  int free_count = 0;
  logic [6:0] last_free = '0;
  always @(posedge clk) begin
    if (fft_slot_free != '0) begin
      free_count <= free_count + $countones(fft_slot_free);
      last_free  <= fft_slot_free;
    end
  end

  always @(posedge clk) begin
    if (fft_work_abort) abort_count <= abort_count + 1;
    if (fft_drop) drop_count <= drop_count + 1;
    if (fft_pre_done) pre_done_count <= pre_done_count + 1;
  end

  // READ MONITORS
  logic [23:0] result[N_MAX];
  logic [RD_LAT-1:0] rd_hist_v = '0;
  logic [14:0] rd_hist_a[RD_LAT];
  logic [DL_LAT-1:0] dl_hist_v = '0;
  logic [23:0] dl_hist_e[DL_LAT];
  int dl_checked = 0;
  bit dl_owned = 1'b1;  // gi owns the buffers
  logic [23:0] dl_model[int];
  int errors = 0;

  always @(posedge clk) begin
    if (rd_hist_v[RD_LAT-1]) result[rd_hist_a[RD_LAT-1]] = fft_rd_data;
    for (int i = RD_LAT - 1; i > 0; i--) begin
      rd_hist_v[i] = rd_hist_v[i-1];
      rd_hist_a[i] = rd_hist_a[i-1];
    end
    rd_hist_v[0] = fft_rd_en;
    rd_hist_a[0] = fft_rd_addr;

    if (dl_hist_v[DL_LAT-1]) begin
      dl_checked++;
      if (fft_dl_rdata !== dl_hist_e[DL_LAT-1]) begin
        errors++;
        $error("delay line read: got %06x expected %06x", fft_dl_rdata, dl_hist_e[DL_LAT-1]);
      end
    end else if (rst_n && fft_dl_rdata !== 24'd0) begin
      errors++;
      $error("delay line data %06x in a cycle without a read", fft_dl_rdata);
    end
    for (int i = DL_LAT - 1; i > 0; i--) begin
      dl_hist_v[i] = dl_hist_v[i-1];
      dl_hist_e[i] = dl_hist_e[i-1];
    end
    dl_hist_v[0] = gi_dl_en && !gi_dl_we;
    // either reset drops the reads in flight
    if (sw_rst || !rst_n) dl_hist_v = '0;
    dl_hist_e[0] = (dl_owned && dl_model.exists(int'(gi_dl_addr))) ? dl_model[int'(gi_dl_addr)] :
        24'd0;
    if (gi_dl_en && gi_dl_we && dl_owned) dl_model[int'(gi_dl_addr)] = gi_dl_wdata;
  end

  // VECTORS
  logic [23:0] in_mem[N_MAX];
  logic [63:0] out_mem[N_MAX];
  logic [23:0] pre_in_mem[1024];
  logic [63:0] pre_out_mem[1024];

  string large_dir = "build/cases/fft/";

  task automatic load_case(input string name, input string dir = CASE_DIR);
    int fd = $fopen({dir, name, ".out.hex"}, "r");
    if (fd == 0) $fatal(1, "case %s not found in %s", name, dir);
    $fclose(fd);
    $readmemh({dir, name, ".in.hex"}, in_mem);
    $readmemh({dir, name, ".out.hex"}, out_mem);
  endtask

  // every vector is written at start-up from the committed generator, up to 8K first
  task automatic make_small_cases();
    int status = $system({SMALL_GENERATOR, CASE_DIR});
    if (status != 0) $fatal(1, "vector generator failed with status %0d", status);
  endtask

  task automatic make_large_cases();
    int status;
    void'($value$plusargs("LARGE_CASES=%s", large_dir));
    status = $system({GENERATOR, large_dir});
    if (status != 0) $fatal(1, "vector generator failed with status %0d", status);
  endtask

  function automatic real mant(input logic [11:0] value);
    return real'($signed(value));
  endfunction

  // compare mantissas x 2^exp with the numpy spectrum, bin by bin
  task automatic check_spectrum(input string name, input int n, input int exponent,
                                input bit preamble, input real sqnr_min, input real lsb_max);
    real scale = 2.0 ** exponent;
    real sig = 0.0;
    real err = 0.0;
    real grid = 0.0;
    real worst = 0.0;
    real sqnr;
    real grid_sqnr;
    real bound;
    real spread;
    for (int b = 0; b < n; b++) begin
      logic [23:0] got;
      logic [63:0] expected = preamble ? pre_out_mem[b] : out_mem[b];
      real exp_re = real'($signed(expected[63:32])) / 16.0;
      real exp_im = real'($signed(expected[31:0])) / 16.0;
      real got_re, got_im, d_re, d_im;
      if (preamble) got = cap_mem[digit_sum(b, 5)][b_rev(b)>>2];
      else got = result[b^(n/2)];
      got_re = mant(got[11:0]) * scale;
      got_im = mant(got[23:12]) * scale;
      d_re   = got_re - exp_re;
      d_im   = got_im - exp_im;
      sig += exp_re * exp_re + exp_im * exp_im;
      grid += (exp_re - scale * $floor(
          exp_re / scale + 0.5
      )) ** 2 + (exp_im - scale * $floor(
          exp_im / scale + 0.5
      )) ** 2;
      err += d_re * d_re + d_im * d_im;
      if ((d_re < 0 ? -d_re : d_re) / scale > worst) worst = (d_re < 0 ? -d_re : d_re) / scale;
      if ((d_im < 0 ? -d_im : d_im) / scale > worst) worst = (d_im < 0 ? -d_im : d_im) / scale;
    end
    sqnr = (err == 0.0) ? 200.0 : 10.0 * $log10(sig / err);
    grid_sqnr = (grid == 0.0) ? 200.0 : 10.0 * $log10(sig / grid);
    bound = (grid_sqnr - GRID_MARGIN_DB < sqnr_min) ? grid_sqnr - GRID_MARGIN_DB : sqnr_min;
    spread = $sqrt(err / (2.0 * n)) / scale;
    $display("- case %s N=%0d exp=%2d worst error %6.2f LSB (%4.1f sigma)  SQNR %6.1f dB (min %4.1f)", name, n,
             exponent, worst, (spread == 0.0) ? 0.0 : worst / spread, sqnr, bound);
    if (worst > OUTLIER_SIGMA * spread + 1.0) begin
      errors++;
      $error("%s: worst error %0.2f LSB is %0.1f times the rms error", name, worst, worst / spread);
    end
    if (sqnr < bound) begin
      errors++;
      $error("%s: SQNR %0.1f dB below %0.1f dB", name, sqnr, bound);
    end
    if (lsb_max > 0.0 && worst > lsb_max) begin
      errors++;
      $error("%s: worst error %0.2f LSB above %0.2f", name, worst, lsb_max);
    end
  endtask

  // base-4 digit reversal of a 10-bit preamble bin
  function automatic int b_rev(input int b);
    int r = 0;
    for (int d = 0; d < 5; d++) r |= ((b >> (2 * d)) & 3) << (2 * (4 - d));
    return r;
  endfunction

  // capture bank of the sample at the position of bin b
  function automatic int digit_sum(input int b, input int digits);
    int m = b_rev(b);
    int s = 0;
    for (int d = 0; d < digits; d++) s += (m >> (2 * d)) & 3;
    return s & 3;
  endfunction

  // DRIVERS
  task automatic fill(input int n, input logic [47:0] desc, input bit from_mem,
                      input logic [23:0] value);
    for (int m = 0; m < n; m++) begin
      @(posedge clk);
      sync_fill_valid <= 1'b1;
      sync_fill_addr  <= 15'(m);
      sync_fill_data  <= from_mem ? in_mem[m] : value;
      if ($urandom_range(3) == 0) begin
        @(posedge clk);
        sync_fill_valid <= 1'b0;
      end
    end
    @(posedge clk);
    sync_fill_valid <= 1'b0;
    sync_fill_done  <= 1'b1;
    sync_fill_desc  <= desc;
    @(posedge clk);
    sync_fill_done <= 1'b0;
  endtask

  task automatic wait_valid(output longint cycles);
    longint start = cycle;
    while (!fft_work_valid) @(posedge clk);
    cycles = cycle - start;
  endtask

  task automatic read_out(input int n, input bit gaps);
    for (int sb = 0; sb < n; sb++) begin
      @(posedge clk);
      fft_rd_en   <= 1'b1;
      fft_rd_addr <= 15'(sb);
      if (gaps && $urandom_range(7) == 0) begin
        @(posedge clk);
        fft_rd_en <= 1'b0;
      end
    end
    @(posedge clk);
    fft_rd_en <= 1'b0;
    repeat (RD_LAT + 1) @(posedge clk);
  endtask

  task automatic release_work();
    @(posedge clk);
    work_done <= 1'b1;
    @(posedge clk);
    work_done <= 1'b0;
    @(posedge clk);
    if (fft_work_valid) begin
      errors++;
      $error("fft_work_valid still high after work_done");
    end
  endtask

  function automatic logic [47:0] make_desc(input int log2);
    logic [47:0] desc = {$urandom, $urandom};
    desc[19:16] = 4'(log2);
    desc[24:20] = 5'd0;
    desc[27] = 1'b0;
    return desc;
  endfunction

  function automatic int passes(input int log2);
    return (log2 + 1) / 2;
  endfunction

  // one symbol from fill to checked spectrum
  task automatic run_symbol(input string kind, input int log2, input string dir = CASE_DIR);
    string name = $sformatf("%s_%0d", kind, 1 << log2);
    int n = 1 << log2;
    logic [47:0] desc = make_desc(log2);
    longint cycles;
    longint budget = longint'(passes(log2)) * (n / 4 + 40) + 40;
    load_case(name, dir);
    fill(n, desc, 1'b1, '0);
    wait_valid(cycles);
    // every field but the exponent passes, the window offset included
    if (fft_work_desc[19:0] !== desc[19:0] || fft_work_desc[47:25] !== desc[47:25]) begin
      errors++;
      $error("%s: descriptor %012x, filled %012x", name, fft_work_desc, desc);
    end
    $display("- case %s transform %0d cycles (budget %0d)", name, cycles, budget);
    if (cycles > budget) begin
      errors++;
      $error("%s: transform took %0d cycles, budget %0d", name, cycles, budget);
    end
    read_out(n, 1'b1);
    check_spectrum(name, n, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();
  endtask

  // DELAY LINE
  task automatic dl_write(input int addr, input logic [23:0] data);
    @(posedge clk);
    gi_dl_en    <= 1'b1;
    gi_dl_we    <= 1'b1;
    gi_dl_addr  <= 16'(addr);
    gi_dl_wdata <= data;
    @(posedge clk);
    gi_dl_en <= 1'b0;
    gi_dl_we <= 1'b0;
  endtask

  task automatic dl_read(input int addr);
    @(posedge clk);
    gi_dl_en   <= 1'b1;
    gi_dl_we   <= 1'b0;
    gi_dl_addr <= 16'(addr);
    @(posedge clk);
    gi_dl_en <= 1'b0;
  endtask

  task automatic delay_line_test();
    int addrs[64];
    logic [23:0] data[64];
    for (int i = 0; i < 64; i++) begin
      addrs[i] = (i < 4) ? (i * N_MAX / 2 + i) : $urandom_range(2 * N_MAX - 1);
      for (int j = 0; j < i; j++) if (addrs[j] == addrs[i]) addrs[i] = (addrs[i] + 1) % (2 * N_MAX);
      data[i] = 24'($urandom);
    end
    foreach (addrs[i]) dl_write(addrs[i], data[i]);
    foreach (addrs[i]) dl_read(addrs[i]);
    repeat (DL_LAT + 2) @(posedge clk);
  endtask

  // back-to-back reads and writes, one access per cycle
  task automatic delay_line_stream();
    logic [23:0] data[32];
    for (int i = 0; i < 32; i++) begin
      data[i] = 24'($urandom);
      @(posedge clk);
      gi_dl_en    <= 1'b1;
      gi_dl_we    <= 1'b1;
      gi_dl_addr  <= 16'(N_MAX - 16 + i);
      gi_dl_wdata <= data[i];
    end
    for (int i = 0; i < 32; i++) begin
      @(posedge clk);
      gi_dl_en   <= 1'b1;
      gi_dl_we   <= 1'b0;
      gi_dl_addr <= 16'(N_MAX - 16 + i);
    end
    @(posedge clk);
    gi_dl_en <= 1'b0;
    repeat (DL_LAT + 2) @(posedge clk);
  endtask

  // PREAMBLE
  task automatic load_capture();
    $readmemh({CASE_DIR, "pre_1024.in.hex"}, pre_in_mem);
    $readmemh({CASE_DIR, "pre_1024.out.hex"}, pre_out_mem);
    for (int m = 0; m < 1024; m++) begin
      int s = 0;
      for (int d = 0; d < 5; d++) s += (m >> (2 * d)) & 3;
      cap_mem[s&3][m>>2] = pre_in_mem[m];
    end
  endtask

  task automatic run_preamble(output longint cycles);
    longint start;
    int done_before = pre_done_count;
    load_capture();
    @(posedge clk);
    sig_fft_req <= 1'b1;
    start = cycle;
    while (!fft_pre_done) @(posedge clk);
    cycles = cycle - start;
    sig_fft_req <= 1'b0;
    @(posedge clk);
    if (fft_pre_active) begin
      errors++;
      $error("fft_pre_active high after fft_pre_done");
    end
    repeat (4) @(posedge clk);
    if (pre_done_count != done_before + 1) begin
      errors++;
      $error("fft_pre_done pulsed %0d times", pre_done_count - done_before);
    end
    check_spectrum("pre_1024", 1024, int'(fft_pre_exp), 1'b1, SQNR_MIN_DB, 0.0);
  endtask

  // SEQUENCES
  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic swap_tests();
    longint cycles;
    int aborts = abort_count;
    int drops = drop_count;
    logic [47:0] desc;

    // readout not finished at the swap: abort and drop
    load_case("random_256");
    fill(256, make_desc(8), 1'b1, '0);
    wait_valid(cycles);
    load_case("random_128");
    desc = make_desc(7);
    fill(128, desc, 1'b1, '0);
    repeat (3) @(posedge clk);
    if (abort_count != aborts + 1 || drop_count != drops + 1) begin
      errors++;
      $error("swap over a valid work buffer: %0d aborts, %0d drops", abort_count - aborts,
             drop_count - drops);
    end
    wait_valid(cycles);
    read_out(128, 1'b0);
    check_spectrum("random_128", 128, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();

    // swap during a transform: drop without abort
    aborts = abort_count;
    drops  = drop_count;
    load_case("random_2048");
    fill(2048, make_desc(11), 1'b1, '0);
    repeat (200) @(posedge clk);
    if (fft_work_valid) begin
      errors++;
      $error("2K transform finished within 200 cycles");
    end
    load_case("random_64");
    fill(64, make_desc(6), 1'b1, '0);
    wait_valid(cycles);
    if (abort_count != aborts || drop_count != drops + 1) begin
      errors++;
      $error("swap over a transform: %0d aborts, %0d drops", abort_count - aborts,
             drop_count - drops);
    end
    read_out(64, 1'b0);
    check_spectrum("random_64", 64, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();
  endtask

  // a preamble request meets a pending symbol, then a running one
  task automatic priority_tests();
    longint cycles;
    longint start;
    load_capture();
    load_case("random_1024");
    fork
      fill(1024, make_desc(10), 1'b1, '0);
      begin
        while (!sync_fill_done) @(posedge clk);
        sig_fft_req <= 1'b1;
      end
    join
    while (!fft_pre_done) @(posedge clk);
    start = cycle;
    sig_fft_req <= 1'b0;
    if (fft_work_valid) begin
      errors++;
      $error("symbol transformed before the preamble that met it pending");
    end
    wait_valid(cycles);
    cycles = cycle - start;
    $display("- symbol after a preamble: valid %0d cycles after the preamble ended", cycles);
    if (cycles > passes(10) * (1024 / 4 + 40) + 40) begin
      errors++;
      $error("symbol waited more than one preamble transform");
    end
    check_spectrum("pre_1024", 1024, int'(fft_pre_exp), 1'b1, SQNR_MIN_DB, 0.0);
    read_out(1024, 1'b0);
    check_spectrum("random_1024", 1024, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();

    // preamble requested while a symbol transforms waits for it
    load_capture();
    load_case("random_2048");
    fill(2048, make_desc(11), 1'b1, '0);
    repeat (50) @(posedge clk);
    sig_fft_req <= 1'b1;
    repeat (20) @(posedge clk);
    if (fft_pre_active) begin
      errors++;
      $error("preamble started during a symbol transform");
    end
    while (!fft_pre_done) @(posedge clk);
    sig_fft_req <= 1'b0;
    if (!fft_work_valid) begin
      errors++;
      $error("symbol transform not finished before the waiting preamble");
    end
    check_spectrum("pre_1024", 1024, int'(fft_pre_exp), 1'b1, SQNR_MIN_DB, 0.0);
    read_out(2048, 1'b0);
    check_spectrum("random_2048", 2048, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();
  endtask

  // 32K constant input: bin 0 holds N x value, every other bin is zero
  task automatic throughput_32k();
    longint cycles;
    longint total;
    int exponent;
    real worst = 0.0;
    fill(N, make_desc(15), 1'b0, {12'sd1000, -12'sd700});
    wait_valid(cycles);
    exponent = int'(fft_work_desc[24:20]);
    read_out(N, 1'b0);
    for (int b = 0; b < N; b++) begin
      logic [23:0] got = result[b^(N/2)];
      real exp_re = (b == 0) ? -700.0 * N : 0.0;
      real exp_im = (b == 0) ? 1000.0 * N : 0.0;
      real d_re = mant(got[11:0]) * (2.0 ** exponent) - exp_re;
      real d_im = mant(got[23:12]) * (2.0 ** exponent) - exp_im;
      if (d_re < 0) d_re = -d_re;
      if (d_im < 0) d_im = -d_im;
      if (d_re / (2.0 ** exponent) > worst) worst = d_re / (2.0 ** exponent);
      if (d_im / (2.0 ** exponent) > worst) worst = d_im / (2.0 ** exponent);
    end
    total = cycles + 2 * CARRIERS;
    $display("- case dc_32768 N=32768 exp=%2d worst error %6.2f LSB, transform %0d cycles",
             exponent, worst, cycles);
    $display(
        "- 32K transform plus readout of %0d carriers at 2 cycles: %0d of %0d cycles (%0.1f %%)",
        CARRIERS, total, SYMBOL_CYCLES, 100.0 * real'(total) / real'(SYMBOL_CYCLES));
    if (worst > DC_MAX_LSB) begin
      errors++;
      $error("32K constant input: worst error %0.2f LSB", worst);
    end
    if (total > SYMBOL_CYCLES) begin
      errors++;
      $error("32K transform and readout exceed the symbol period");
    end
    release_work();
  endtask

  // tracking ends with a valid work buffer: gi waits for its readout
  task automatic drain_test();
    longint cycles;
    load_case("random_64");
    fill(64, make_desc(6), 1'b1, '0);
    wait_valid(cycles);
    @(posedge clk);
    sync_tracking <= 1'b0;
    repeat (3) @(posedge clk);
    // fill strobes after tracking has ended write nothing
    for (int m = 0; m < 4; m++) begin
      sync_fill_valid <= 1'b1;
      sync_fill_addr  <= 15'(m);
      sync_fill_data  <= 24'h0f0f0f;
      @(posedge clk);
    end
    sync_fill_valid <= 1'b0;
    dl_read(7);
    dl_write(7, 24'h654321);
    // tracking resumes before the drain ends, then ends again
    sync_tracking <= 1'b1;
    repeat (3) @(posedge clk);
    dl_read(9);
    sync_tracking <= 1'b0;
    repeat (3) @(posedge clk);
    read_out(64, 1'b0);
    check_spectrum("random_64", 64, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();
    repeat (3) @(posedge clk);
    dl_model.delete();
    dl_owned = 1'b1;
    delay_line_test();
  endtask

  // software reset in the middle of a transform, or with the work buffer offered, then a clean symbol
  task automatic reset_in_traffic(input bit offered);
    longint cycles;
    sync_tracking <= 1'b1;
    dl_owned = 1'b0;
    repeat (2) @(posedge clk);
    load_case("random_2048");
    fill(2048, make_desc(11), 1'b1, '0);
    if (offered) wait_valid(cycles);
    else repeat (300) @(posedge clk);
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;
    @(posedge clk);
    if (fft_work_valid || dut.u_engine.eng_busy) begin
      errors++;
      $error("state left after a software reset");
    end
    sync_tracking <= 1'b0;
    repeat (4) @(posedge clk);
    dl_model.delete();
    dl_owned = 1'b1;
    delay_line_test();
    sync_tracking <= 1'b1;
    dl_owned = 1'b0;
    repeat (2) @(posedge clk);
    run_symbol("random", 9);
  endtask

  // software reset after a delay-line read, with nothing else on the port, then a write in the
  // first cycle after it, read back at once
  task automatic reset_after_read();
    sync_tracking <= 1'b0;
    repeat (4) @(posedge clk);
    dl_model.delete();
    dl_owned = 1'b1;
    dl_write(21, 24'h5a5a5a);
    dl_read(21);
    repeat (DL_LAT + 2) @(posedge clk);
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;
    repeat (DL_LAT + 2) @(posedge clk);
    dl_read(21);
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst      <= 1'b0;
    gi_dl_en    <= 1'b1;
    gi_dl_we    <= 1'b1;
    gi_dl_addr  <= 16'd33;
    gi_dl_wdata <= 24'h3c3c3c;
    @(posedge clk);
    gi_dl_we <= 1'b0;
    @(posedge clk);
    gi_dl_en <= 1'b0;
    repeat (DL_LAT + 2) @(posedge clk);
    sync_tracking <= 1'b1;
    dl_owned = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // asynchronous reset during a readout, then delay-line accesses from the
  // first cycle after it ends
  task automatic hard_reset_in_traffic();
    longint cycles;
    load_case("random_256");
    fill(256, make_desc(8), 1'b1, '0);
    wait_valid(cycles);
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      fft_rd_en   <= 1'b1;
      fft_rd_addr <= 15'(i);
    end
    @(posedge clk);
    rst_n         <= 1'b0;
    fft_rd_en     <= 1'b0;
    sync_tracking <= 1'b0;
    repeat (3) @(posedge clk);
    dl_model.delete();
    dl_owned = 1'b1;
    rst_n       <= 1'b1;
    gi_dl_en    <= 1'b1;
    gi_dl_we    <= 1'b1;
    gi_dl_addr  <= 16'd77;
    gi_dl_wdata <= 24'hc0ffee;
    @(posedge clk);
    if (fft_work_valid) begin
      errors++;
      $error("fft_work_valid high after rst_n");
    end
    gi_dl_we <= 1'b0;
    @(posedge clk);
    gi_dl_en <= 1'b0;
    repeat (DL_LAT + 2) @(posedge clk);
    sync_tracking <= 1'b1;
    dl_owned = 1'b0;
    repeat (2) @(posedge clk);
    run_symbol("random", 7);
  endtask

  // random sizes, kinds, release delays and preamble requests
  task automatic random_traffic(input int symbols);
    string kinds[3] = '{"random", "tone", "small"};
    bit pre_busy = 1'b0;
    bit kept = 1'b0;
    for (int i = 0; i < symbols; i++) begin
      int log2 = $urandom_range(11, 6);
      string kind = (log2 == 6 || log2 == 7 || log2 >= 10) ? kinds[$urandom_range(2)] : "random";
      string name = $sformatf("%s_%0d", kind, 1 << log2);
      bit keep = $urandom_range(4) == 0;
      int aborts = abort_count;
      longint cycles;
      load_case(name);
      if (!pre_busy && $urandom_range(2) == 0) begin
        pre_busy = 1'b1;
        fork
          begin
            repeat ($urandom_range(3000)) @(posedge clk);
            load_capture();
            sig_fft_req <= 1'b1;
            while (!fft_pre_done) @(posedge clk);
            sig_fft_req <= 1'b0;
            check_spectrum("pre_1024", 1024, int'(fft_pre_exp), 1'b1, SQNR_MIN_DB, 0.0);
            pre_busy = 1'b0;
          end
        join_none
      end
      fill(1 << log2, make_desc(log2), 1'b1, '0);
      if (kept) begin
        // the swap aborts the unreleased symbol before the new one is valid
        repeat (3) @(posedge clk);
        if (abort_count != aborts + 1) begin
          errors++;
          $error("unreleased symbol not aborted at the swap");
        end
      end
      kept = keep;
      wait_valid(cycles);
      if (keep) begin
        // the next fill finds this buffer unreleased
        repeat ($urandom_range(50)) @(posedge clk);
        continue;
      end
      read_out(1 << log2, 1'b1);
      check_spectrum(name, 1 << log2, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
      repeat ($urandom_range(20)) @(posedge clk);
      release_work();
    end
    while (pre_busy) @(posedge clk);
    if (fft_work_valid) release_work();
  endtask

  // HELD SYMBOLS
  // A held symbol is transformed but not offered until its bank's frame
  // leaves sync_open. It is then offered as filled, or with DISCARD set when
  // the frame ended tracking, and a held symbol met by the next swap is
  // dropped without an abort.
  task automatic expect_true(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic logic [47:0] held_desc(input int log2, input logic bank);
    logic [47:0] desc = make_desc(log2);
    desc[15] = bank;
    desc[25] = 1'b0;
    desc[27] = 1'b1;
    return desc;
  endfunction

  task automatic hold_tests();
    logic [47:0] desc;
    int tags, drops, aborts;
    longint cycles;

    // released with its bank
    sync_open <= 2'b01;
    desc = held_desc(8, 1'b0);
    tags = tag_count;
    load_case("random_256");
    fill(256, desc, 1'b1, '0);
    repeat (4 * (256 / 4 + 40) + 200) @(posedge clk);
    expect_true(!fft_work_valid, "held symbol offered while its frame is open");
    expect_true(tag_count == tags, "held symbol tagged while its frame is open");
    sync_open <= 2'b00;
    wait_valid(cycles);
    expect_true(cycles < 8, $sformatf("held symbol offered %0d cycles after the verdict", cycles));
    expect_true(!fft_work_desc[27] && !fft_work_desc[25], "released symbol keeps HOLD or has DISCARD");
    expect_true(fft_work_desc[19:0] == desc[19:0], "released symbol's descriptor changed");
    repeat (2) @(posedge clk);
    expect_true(tag_count == tags + 1 && last_tag_bank == 1'b0, "release did not tag bank 0");
    read_out(256, 1'b1);
    check_spectrum("held_256", 256, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();

    // released before the transform ends, offered when it ends
    sync_open <= 2'b10;
    desc = held_desc(11, 1'b1);
    tags = tag_count;
    load_case("random_2048");
    fill(2048, desc, 1'b1, '0);
    repeat (20) @(posedge clk);
    sync_open <= 2'b00;
    wait_valid(cycles);
    expect_true(tag_count == tags + 1 && last_tag_bank == 1'b1, "early release did not tag bank 1");
    read_out(2048, 1'b1);
    check_spectrum("held_2048", 2048, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();

    // discarded: offered with DISCARD, without a tag
    sync_open <= 2'b10;
    desc = held_desc(8, 1'b1);
    tags = tag_count;
    load_case("random_256");
    fill(256, desc, 1'b1, '0);
    repeat (600) @(posedge clk);
    sync_open    <= 2'b00;
    sync_discard <= 2'b10;
    wait_valid(cycles);
    expect_true(!fft_work_desc[27] && fft_work_desc[25], "discarded symbol not offered with DISCARD alone");
    expect_true(tag_count == tags, "discarded symbol tagged");
    release_work();
    sync_discard <= 2'b00;

    // a held symbol met by the next swap is dropped, neither aborted nor ended
    sync_open <= 2'b01;
    tags   = tag_count;
    drops  = drop_count;
    aborts = abort_count;
    fill(256, held_desc(8, 1'b0), 1'b1, '0);
    repeat (600) @(posedge clk);
    desc = make_desc(8);
    desc[25] = 1'b0;
    fill(256, desc, 1'b1, '0);
    repeat (3) @(posedge clk);
    expect_true(drop_count == drops + 1, "held symbol not dropped at the swap");
    expect_true(abort_count == aborts, "held symbol aborted at the swap");
    sync_open <= 2'b00;
    wait_valid(cycles);
    expect_true(fft_work_desc[27] == 1'b0 && fft_work_desc[19:0] == desc[19:0],
                "symbol after the dropped held one not offered as filled");
    expect_true(tag_count == tags, "the dropped held symbol was tagged later");
    release_work();
  endtask

  // PREAMBLES OFF THE EXPECTED START
  // A held symbol also waits for the miss hold and is discarded with it. A
  // symbol that sync takes back is made unread (untagged if it was tagged)
  // before it is offered, and its readout is aborted after, without a drop.
  function automatic logic [31:0] plain_desc(input int log2, input logic bank, input int sym);
    logic [31:0] desc = make_desc(log2);
    desc[11:0] = 12'(sym);
    desc[15] = bank;
    desc[25] = 1'b0;
    desc[29] = 1'b0;
    return desc;
  endfunction

  task automatic take_tests();
    logic [31:0] desc;
    int tags, untags, takes, drops, aborts, frees;
    longint cycles;

    // held by the miss hold alone, released when it ends
    sync_miss_hold <= 1'b1;
    tags = tag_count;
    load_case("random_256");
    fill(256, held_desc(8, 1'b0), 1'b1, '0);
    repeat (4 * (256 / 4 + 40) + 200) @(posedge clk);
    expect_true(!fft_work_valid, "held symbol offered during the miss hold");
    sync_miss_hold <= 1'b0;
    wait_valid(cycles);
    expect_true(cycles < 8 && !fft_work_desc[27] && !fft_work_desc[25],
                "held symbol not released as readable after the miss hold");
    repeat (2) @(posedge clk);
    expect_true(tag_count == tags + 1, "release after the miss hold did not tag");
    release_work();

    // discarded when tracking ended during the miss hold
    sync_miss_hold <= 1'b1;
    tags = tag_count;
    fill(256, held_desc(8, 1'b1), 1'b1, '0);
    repeat (600) @(posedge clk);
    sync_miss_hold    <= 1'b0;
    sync_miss_discard <= 1'b1;
    wait_valid(cycles);
    expect_true(!fft_work_desc[27] && fft_work_desc[25], "held symbol not discarded with the miss hold");
    expect_true(tag_count == tags, "discarded symbol tagged");
    release_work();
    sync_miss_discard <= 1'b0;

    // a tagged symbol taken back in its transform: unread, untagged once, not aborted
    untags = untag_count;
    aborts = abort_count;
    drops  = drop_count;
    desc   = plain_desc(8, 1'b1, 5);
    desc[31:30] = 2'd2;
    fill(256, desc, 1'b1, '0);
    sync_slot_cancel <= 7'b0000100;
    wait_valid(cycles);
    expect_true(fft_work_desc[25] && !fft_work_desc[29] && !fft_work_desc[27],
                "symbol taken back before its readout not offered unread");
    expect_true(untag_count == untags + 1 && last_untag_bank == 1'b1, "taken-back symbol not untagged once in bank 1");
    expect_true(abort_count == aborts && drop_count == drops, "symbol taken back before its readout aborted or dropped");
    frees = free_count;
    release_work();
    repeat (2) @(posedge clk);
    expect_true(free_count == frees + 1 && last_free == 7'b0000100, "unread symbol did not release slot 2 once");
    sync_slot_cancel <= 7'd0;

    // a held symbol taken back: unread, never tagged nor untagged
    untags = untag_count;
    tags   = tag_count;
    sync_open <= 2'b01;
    desc = held_desc(8, 1'b0) & ~32'hFFF | 32'd7;
    desc[31:30] = 2'd0;
    fill(256, desc, 1'b1, '0);
    repeat (20) @(posedge clk);
    sync_slot_cancel <= 7'b0000001;
    repeat (4) @(posedge clk);
    sync_open <= 2'b00;
    wait_valid(cycles);
    expect_true(fft_work_desc[25] && !fft_work_desc[27], "held symbol taken back not offered unread");
    expect_true(untag_count == untags && tag_count == tags, "held symbol taken back tagged or untagged");
    release_work();
    sync_slot_cancel <= 7'd0;

    // an offered symbol taken back: readout aborted without a drop, the other
    // tag left alone
    takes  = take_count;
    aborts = abort_count;
    drops  = drop_count;
    untags = untag_count;
    desc   = plain_desc(8, 1'b0, 9);
    desc[31:30] = 2'd1;
    fill(256, desc, 1'b1, '0);
    sync_slot_cancel <= 7'b0001000;
    wait_valid(cycles);
    repeat (10) @(posedge clk);
    expect_true(fft_work_valid, "symbol taken back for another slot's cancel bit");
    frees = free_count;
    sync_slot_cancel <= 7'b0000010;
    repeat (3) @(posedge clk);
    expect_true(!fft_work_valid, "offered symbol taken back still valid");
    expect_true(take_count == takes + 1 && abort_count == aborts + 1 && drop_count == drops,
                "offered symbol taken back without one abort, or with a drop");
    expect_true(untag_count == untags, "aborted symbol untagged by fft");
    expect_true(free_count == frees + 1 && last_free == 7'b0000010, "aborted symbol did not release slot 1 once");
    sync_slot_cancel <= 7'd0;
    repeat (4) @(posedge clk);
  endtask

  // SOFTWARE RESET OVER A HELD SYMBOL
  // The reset clears the held symbol and sync's frame records with it. No
  // verdict may follow for the empty buffer, since no symbol would end the
  // bank use that its tag starts. Clearing ENABLE holds the same reset.
  task automatic held_reset_tests();
    int tags, untags, frees, drops, aborts, takes;
    longint cycles;
    for (int held_case = 0; held_case < 3; held_case++) begin
      sync_tracking <= 1'b1;
      dl_owned = 1'b0;
      sync_open <= 2'b01;
      repeat (2) @(posedge clk);
      tags   = tag_count;
      untags = untag_count;
      frees  = free_count;
      drops  = drop_count;
      aborts = abort_count;
      takes  = take_count;
      if (held_case == 1) begin
        fill(2048, held_desc(11, 1'b0), 1'b0, 24'h012345);
        repeat (20) @(posedge clk);
        expect_true(dut.u_engine.eng_busy, "held 2K symbol not in its transform at the reset");
      end else begin
        fill(256, held_desc(8, 1'b0), 1'b0, 24'h012345);
        repeat (4 * (256 / 4 + 40) + 200) @(posedge clk);
        expect_true(!dut.u_engine.eng_busy && !fft_work_valid, "held symbol not transformed and kept");
      end
      sw_rst        <= 1'b1;
      sync_open     <= 2'b00;
      sync_tracking <= 1'b0;
      repeat ((held_case == 2) ? 200 : 1) @(posedge clk);
      sw_rst <= 1'b0;
      repeat (40) @(posedge clk);
      expect_true(tag_count == tags, $sformatf("case %0d: %0d tags after the reset cleared a held symbol",
                                               held_case, tag_count - tags));
      expect_true(untag_count == untags && take_count == takes,
                  $sformatf("case %0d: untag or take-back after the reset", held_case));
      expect_true(free_count == frees, $sformatf("case %0d: slot released after the reset", held_case));
      expect_true(drop_count == drops && abort_count == aborts,
                  $sformatf("case %0d: drop or abort after the reset", held_case));
      expect_true(!fft_work_valid, $sformatf("case %0d: work buffer offered after the reset", held_case));
    end

    // the next held symbol is released with one tag
    sync_tracking <= 1'b1;
    dl_owned = 1'b0;
    sync_open <= 2'b10;
    repeat (2) @(posedge clk);
    tags = tag_count;
    load_case("random_256");
    fill(256, held_desc(8, 1'b1), 1'b1, '0);
    repeat (4 * (256 / 4 + 40) + 200) @(posedge clk);
    sync_open <= 2'b00;
    wait_valid(cycles);
    repeat (2) @(posedge clk);
    expect_true(tag_count == tags + 1 && last_tag_bank == 1'b1, "held symbol after the reset not tagged once");
    read_out(256, 1'b1);
    check_spectrum("held_256_after_reset", 256, int'(fft_work_desc[24:20]), 1'b0, SQNR_MIN_DB, 0.0);
    release_work();
  endtask

  // MAIN
  initial begin
    longint cycles;

    make_small_cases();
    reset_dut();

    $display("- delay line while acquiring");
    delay_line_test();
    delay_line_stream();

    @(posedge clk);
    sync_tracking <= 1'b1;
    dl_owned = 1'b0;
    repeat (2) @(posedge clk);
    $display("- delay line while tracking reads zero");
    dl_read(3);
    dl_write(3, 24'h123456);
    repeat (DL_LAT + 2) @(posedge clk);

    $display("- preamble transform");
    run_preamble(cycles);
    $display("- preamble transform took %0d cycles", cycles);

    for (int log2 = 6; log2 <= 11; log2++) run_symbol("random", log2);
    foreach (KINDS[k]) foreach (SIZES[s]) run_symbol(KINDS[k], SIZES[s]);
    run_symbol("random", 13);
    if (FFT_MAX_LOG2 == 15) begin
      make_large_cases();
      for (int log2 = 14; log2 <= 15; log2++) begin
        run_symbol("random", log2, large_dir);
        run_symbol("low", log2, large_dir);
      end
    end

    $display("- swap, abort and drop");
    swap_tests();
    $display("- held symbols");
    hold_tests();
    $display("- miss hold and take-back");
    take_tests();
    $display("- software reset over a held symbol");
    held_reset_tests();
    $display("- preamble and symbol priority");
    priority_tests();
    if (FFT_MAX_LOG2 == 15) begin
      $display("- 32K throughput");
      throughput_32k();
    end
    $display("- random traffic");
    random_traffic(24);
    $display("- end of tracking");
    drain_test();
    $display("- software reset during a transform");
    reset_in_traffic(1'b0);
    $display("- software reset with the work buffer offered");
    reset_in_traffic(1'b1);
    $display("- software reset after a delay-line read");
    reset_after_read();
    $display("- asynchronous reset during a readout");
    hard_reset_in_traffic();

    if (dl_checked < 100) begin
      errors++;
      $error("only %0d delay-line reads checked", dl_checked);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
