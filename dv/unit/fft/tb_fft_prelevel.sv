// Preamble transform of low-level inputs against a direct DFT
module tb_fft_prelevel #(
    parameter int FFT_MAX_LOG2 = 15
);

  localparam int N_PRE = 1024;
  localparam int CAP_DEPTH = 256;
  localparam int MANT_MAX = 2047;
  // Block floating point keeps a low-level preamble near the output grid, so
  // the error bound is the grid of the smallest exponent that holds the
  // spectrum, one bit of headroom allowed, less the unit test's grid margin.
  localparam int HEADROOM_BITS = 1;
  localparam real GRID_MARGIN_DB = 4.0;
  localparam real SQNR_MIN_DB = 42.0;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int LEVELS[3] = '{2, 8, 64};

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DUT PORTS
  logic        sig_fft_req = 1'b0;
  logic        fft_pre_active;
  logic        fft_pre_done;
  logic [ 4:0] fft_pre_exp;
  logic [ 3:0] fft_cap_en;
  logic [ 3:0] fft_cap_we;
  logic [31:0] fft_cap_addr;
  logic [95:0] fft_cap_wdata;
  logic [95:0] cap_rdata;
  logic [23:0] fft_dl_rdata;
  logic        fft_dl_ready;
  logic        fft_work_valid;
  logic [47:0] fft_work_desc;
  logic        fft_work_abort;
  logic [23:0] fft_rd_data;
  logic        fft_drop;

  dln_fft #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (1'b0),
      .sync_tracking  (1'b0),
      .sync_fill_valid(1'b0),
      .sync_fill_addr (15'd0),
      .sync_fill_data (24'd0),
      .sync_fill_done (1'b0),
      .sync_fill_desc (48'd0),
      .sync_open      (2'b00),
      .sync_discard   (2'b00),
      .sync_miss_hold (1'b0),
      .sync_miss_discard(1'b0),
      .sync_slot_cancel(7'd0),
      .pmap_own       (1'b0),
      .gi_dl_en       (1'b0),
      .gi_dl_we       (1'b0),
      .gi_dl_addr     (16'd0),
      .gi_dl_wdata    (24'd0),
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
      .fft_rd_en      (1'b0),
      .fft_rd_addr    (15'd0),
      .fft_rd_data    (fft_rd_data),
      .work_done      (1'b0),
      .fft_drop       (fft_drop),
      .fft_tag        (),
      .fft_tag_bank   (),
      .fft_untag      (),
      .fft_take       (),
      .fft_slot_free  ()
  );

  // CAPTURE BANK MODEL
  logic [23:0] cap_mem[4][CAP_DEPTH];
  logic [95:0] cap_rdata_q = '0;
  assign cap_rdata = cap_rdata_q;

  // no symbol is filled, so the work port stays idle
  int port_errors = 0;
  always @(posedge clk) begin
    if (rst_n && (fft_work_valid || fft_work_abort || fft_drop)) begin
      port_errors <= port_errors + 1;
      $error("work buffer port active without a fill");
    end
    for (int k = 0; k < 4; k++) begin
      if (fft_cap_en[k]) begin
        if (!fft_pre_active) $error("capture bank %0d enabled while fft_pre_active is low", k);
        if (fft_cap_we[k]) cap_mem[k][fft_cap_addr[8*k+:8]] <= fft_cap_wdata[24*k+:24];
        else cap_rdata_q[24*k+:24] <= cap_mem[k][fft_cap_addr[8*k+:8]];
      end
    end
  end

  // LAYOUT
  function automatic int digit_reverse(input int value);
    int reversed = 0;
    for (int d = 0; d < 5; d++) reversed |= ((value >> (2 * d)) & 3) << (2 * (4 - d));
    return reversed;
  endfunction

  function automatic int bank_of(input int position);
    int sum = 0;
    for (int d = 0; d < 5; d++) sum += (position >> (2 * d)) & 3;
    return sum & 3;
  endfunction

  // REFERENCE DFT
  real in_re[N_PRE];
  real in_im[N_PRE];
  real ref_re[N_PRE];
  real ref_im[N_PRE];
  real cos_table[N_PRE];
  real sin_table[N_PRE];

  task automatic reference_dft();
    for (int k = 0; k < N_PRE; k++) begin
      real acc_re = 0.0;
      real acc_im = 0.0;
      for (int m = 0; m < N_PRE; m++) begin
        int t = (k * m) % N_PRE;
        // X[k] = sum x[m] exp(-j 2 pi k m / N)
        acc_re += in_re[m] * cos_table[t] + in_im[m] * sin_table[t];
        acc_im += in_im[m] * cos_table[t] - in_re[m] * sin_table[t];
      end
      ref_re[k] = acc_re;
      ref_im[k] = acc_im;
    end
  endtask

  int errors = 0;

  task automatic run_level(input int level);
    real peak = 0.0;
    int ideal_exp = 0;
    int got_exp;
    real scale;
    real sig = 0.0;
    real err = 0.0;
    real grid = 0.0;
    real grid_step;
    real sqnr;
    real bound;
    for (int m = 0; m < N_PRE; m++) begin
      int i_value = $urandom_range(2 * level) - level;
      int q_value = $urandom_range(2 * level) - level;
      in_re[m] = real'(i_value);
      in_im[m] = real'(q_value);
      cap_mem[bank_of(m)][m>>2] = {12'(q_value), 12'(i_value)};
    end
    reference_dft();
    for (int k = 0; k < N_PRE; k++) begin
      if ((ref_re[k] < 0 ? -ref_re[k] : ref_re[k]) > peak) peak = (ref_re[k] < 0 ? -ref_re[k] : ref_re[k]);
      if ((ref_im[k] < 0 ? -ref_im[k] : ref_im[k]) > peak) peak = (ref_im[k] < 0 ? -ref_im[k] : ref_im[k]);
    end
    while (peak / (2.0 ** ideal_exp) > real'(MANT_MAX)) ideal_exp++;

    @(posedge clk);
    sig_fft_req <= 1'b1;
    while (!fft_pre_done) @(posedge clk);
    got_exp = int'(fft_pre_exp);
    sig_fft_req <= 1'b0;
    repeat (4) @(posedge clk);

    scale = 2.0 ** got_exp;
    grid_step = 2.0 ** (ideal_exp + HEADROOM_BITS);
    for (int k = 0; k < N_PRE; k++) begin
      int position = digit_reverse(k);
      logic [23:0] word = cap_mem[bank_of(position)][position>>2];
      real got_re = real'($signed(word[11:0])) * scale;
      real got_im = real'($signed(word[23:12])) * scale;
      sig += ref_re[k] * ref_re[k] + ref_im[k] * ref_im[k];
      err += (got_re - ref_re[k]) ** 2 + (got_im - ref_im[k]) ** 2;
      grid += (ref_re[k] - grid_step * $floor(ref_re[k] / grid_step + 0.5)) ** 2 +
          (ref_im[k] - grid_step * $floor(ref_im[k] / grid_step + 0.5)) ** 2;
    end
    sqnr  = (err == 0.0) ? 200.0 : 10.0 * $log10(sig / err);
    bound = (grid == 0.0) ? SQNR_MIN_DB : 10.0 * $log10(sig / grid) - GRID_MARGIN_DB;
    if (bound > SQNR_MIN_DB) bound = SQNR_MIN_DB;
    $display("- level %0d: exponent %0d (smallest holding %0d), SQNR %0.1f dB (min %0.1f)", level,
             got_exp, ideal_exp, sqnr, bound);
    if (sqnr < bound) begin
      errors++;
      $error("level %0d: SQNR %0.1f dB below %0.1f dB", level, sqnr, bound);
    end
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(20261220));
    for (int t = 0; t < N_PRE; t++) begin
      cos_table[t] = $cos(2.0 * 3.14159265358979323846 * real'(t) / real'(N_PRE));
      sin_table[t] = $sin(2.0 * 3.14159265358979323846 * real'(t) / real'(N_PRE));
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    foreach (LEVELS[i]) run_level(LEVELS[i]);
    if (errors + port_errors != 0) $fatal(1, "%0d errors", errors + port_errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
