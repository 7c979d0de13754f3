// dln_sig against capture-bank images and decodes from the NumPy preamble model
module tb_sig;

  localparam integer FFT_MAX_LOG2 = 15;
  localparam integer PRE_FFT_CYCLES = 2927;  // preamble transform of dln_fft, measured in unit_fft
  localparam integer BOUND_FULL = 7700;  // decode bound of the specification, full range
  localparam integer BOUND_NARROW = 5500;  // and narrow range
  localparam integer ACK_BOUND = 14;
  localparam integer WATCHDOG = 2000000;
  localparam integer CASES = 13;
  localparam [15:0] SIG_BASE = 16'h5000;
  localparam [15:0] PMAP_BASE = 16'h5400;

  string case_names[CASES] = '{
      "offset_plus7",
      "offset_plus32_edge",
      "offset_minus32_edge",
      "range20_minus20",
      "range0_centre",
      "no_scrambler_minus3",
      "foreign_signature_weak",
      "tie_to_lower_index",
      "unmapped_size",
      "low_snr_plus19",
      "size_32k",
      "quarter_turn_phase",
      "early_window_edge_bin"
  };

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  logic sw_rst = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [511:0] cfg_acq = '0;
  logic sync_tracking = 1'b0;
  logic sync_stop = 1'b0;
  bit full_pass = 1'b1;  // the decode under test uses the full range
  logic tbl_req = 1'b0;
  logic tbl_we = 1'b0;
  logic [15:0] tbl_addr = '0;
  logic [31:0] tbl_wdata = '0;
  wire tbl_ack;
  wire [31:0] tbl_rdata;
  logic pre_cap_ready = 1'b0;
  logic [31:0] pre_cap_index = '0;
  logic [31:0] pre_cap_frac = '0;
  wire sig_fft_req;
  logic fft_pre_done = 1'b0;
  logic [4:0] fft_pre_exp = 5'd3;
  wire [3:0] sig_cap_en;
  wire [31:0] sig_cap_addr;
  logic [95:0] cap_rdata = '0;
  wire sig_cap_release;
  wire sig_done;
  wire [2:0] sig_s1;
  wire [3:0] sig_s2;
  wire [6:0] sig_dist1;
  wire [8:0] sig_dist2;
  wire [6:0] sig_int_offset;
  wire [3:0] sig_size_log2;
  wire sig_strong;
  wire sig_size_ok;
  wire [31:0] sig_index;
  wire [31:0] sig_frac_word;

  dln_sig #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .sync_tracking  (sync_tracking),
      .sync_stop      (sync_stop),
      .tbl_req        (tbl_req),
      .tbl_we         (tbl_we),
      .tbl_addr       (tbl_addr),
      .tbl_wdata      (tbl_wdata),
      .tbl_ack        (tbl_ack),
      .tbl_rdata      (tbl_rdata),
      .pre_cap_ready  (pre_cap_ready),
      .pre_cap_index  (pre_cap_index),
      .pre_cap_frac   (pre_cap_frac),
      .sig_fft_req    (sig_fft_req),
      .fft_pre_done   (fft_pre_done),
      .fft_pre_exp    (fft_pre_exp),
      .sig_cap_en     (sig_cap_en),
      .sig_cap_addr   (sig_cap_addr),
      .cap_rdata      (cap_rdata),
      .sig_cap_release(sig_cap_release),
      .sig_done       (sig_done),
      .sig_s1         (sig_s1),
      .sig_s2         (sig_s2),
      .sig_dist1      (sig_dist1),
      .sig_dist2      (sig_dist2),
      .sig_int_offset (sig_int_offset),
      .sig_size_log2  (sig_size_log2),
      .sig_strong     (sig_strong),
      .sig_size_ok    (sig_size_ok),
      .sig_index      (sig_index),
      .sig_frac_word  (sig_frac_word)
  );

  // CAPTURE-BANK MODEL
  logic [23:0] bank_mem[0:1023];
  logic cap_owned_by_sig = 1'b0;
  integer errors = 0;

  always @(posedge clk) begin
    for (int b = 0; b < 4; b++) begin
      if (sig_cap_en[b]) begin
        cap_rdata[24*b+:24] <= bank_mem[256*b+int'(sig_cap_addr[8*b+:8])];
        if (!cap_owned_by_sig) begin
          $error("capture bank %0d read while the transform owns the banks", b);
          errors++;
        end
      end
    end
  end

  // TRANSFORM MODEL
  // Answers a request after the measured preamble transform; the banks already hold the bins.
  integer fft_count = 0;
  always @(posedge clk) begin
    fft_pre_done <= 1'b0;
    if (sig_fft_req && !fft_pre_done && !cap_owned_by_sig) begin
      fft_count <= fft_count + 1;
      if (fft_count == PRE_FFT_CYCLES - 1) begin
        fft_pre_done <= 1'b1;
        cap_owned_by_sig <= 1'b1;
        fft_count <= 0;
      end
    end else if (!sig_fft_req) begin
      fft_count <= 0;
    end
    if (sig_cap_release || !pre_cap_ready) begin
      cap_owned_by_sig <= 1'b0;
    end
  end

  // TABLE ACK BOUND
  integer tbl_wait = 0;
  integer tbl_wait_max = 0;
  always @(posedge clk) begin
    if (tbl_req && !tbl_ack) begin
      tbl_wait <= tbl_wait + 1;
      if (tbl_wait + 1 > ACK_BOUND) begin
        $error("table access waited %0d cycles", tbl_wait + 1);
        errors++;
      end
    end else begin
      tbl_wait <= 0;
    end
    if (tbl_ack && tbl_wait + 1 > tbl_wait_max) begin
      tbl_wait_max <= tbl_wait + 1;
    end
  end

  // TABLE ACCESSES MEETING THE DISTANCE PASS
  integer slots_taken = 0;
  integer slots_waited = 0;
  always @(posedge clk) begin
    if (dut.distance_want && dut.tbl_ram_grant) slots_taken <= slots_taken + 1;
    if (dut.distance_want && dut.tbl_pending && !dut.tbl_is_map && !dut.tbl_grant) begin
      slots_waited <= slots_waited + 1;
    end
  end

  // WATCHDOG
  integer cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no progress after %0d cycles", WATCHDOG);
    end
  end

  // TABLE ACCESS
  logic [23:0] sig_shadow[0:255];
  logic [31:0] pmap_shadow[0:31];
  integer table_accesses = 0;

  task automatic table_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                              output logic [31:0] rdata);
    tbl_req   <= 1'b1;
    tbl_we    <= write;
    tbl_addr  <= addr;
    tbl_wdata <= data;
    @(posedge clk);
    while (!tbl_ack) @(posedge clk);
    rdata = tbl_rdata;
    tbl_req <= 1'b0;
    tbl_we  <= 1'b0;
    table_accesses++;
    @(posedge clk);
  endtask

  task automatic table_check_read(input logic [15:0] addr);
    logic [31:0] rdata;
    logic [31:0] expected;
    table_access(1'b0, addr, 32'd0, rdata);
    expected = addr[10] ? pmap_shadow[addr[6:2]] : {8'd0, sig_shadow[addr[9:2]]};
    if (rdata !== expected) begin
      $error("table read %h returned %h, expected %h", addr, rdata, expected);
      errors++;
    end
  endtask

  // CASES
  // written at start-up from the committed generator
  string case_dir = "build/cases/sig/";

  task automatic make_cases();
    int status;
    void'($value$plusargs("SIG_CASES=%s", case_dir));
    status = $system({"python3 dv/py/sig_cases.py --out ", case_dir});
    if (status != 0) $fatal(1, "case generator failed with status %0d", status);
  endtask

  task automatic load_tables(input string name);
    logic [31:0] unused;
    $readmemh({case_dir, name, "/sig.hex"}, sig_shadow);
    $readmemh({case_dir, name, "/pmap.hex"}, pmap_shadow);
    for (int k = 0; k < 256; k++) begin
      table_access(1'b1, SIG_BASE + 16'(4 * k), {8'd0, sig_shadow[k]}, unused);
    end
    for (int w = 0; w < 32; w++) begin
      table_access(1'b1, PMAP_BASE + 16'(4 * w), pmap_shadow[w], unused);
    end
    for (int k = 0; k < 256; k += 17) table_check_read(SIG_BASE + 16'(4 * k));
    for (int w = 0; w < 32; w += 5) table_check_read(PMAP_BASE + 16'(4 * w));
  endtask

  // Random reads, and rewrites of unchanged entries, while the decoder runs,
  // to load the shared RAM port.
  logic traffic_on = 1'b0;
  task automatic table_traffic();
    logic [31:0] unused;
    while (traffic_on) begin
      if ($urandom_range(0, 7) == 0) begin
        int k;
        k = $urandom_range(0, 255);
        table_access(1'b1, SIG_BASE + 16'(4 * k), {8'd0, sig_shadow[k]}, unused);
      end else if (dut.distance_want && $urandom_range(0, 1) == 0) begin
        // the word the distance pass reads now
        table_check_read(SIG_BASE + 16'(4 * dut.distance_addr));
      end else if ($urandom_range(0, 3) == 0) begin
        table_check_read(PMAP_BASE + 16'(4 * $urandom_range(0, 31)));
      end else begin
        table_check_read(SIG_BASE + 16'(4 * $urandom_range(0, 255)));
      end
    end
  endtask

  // ONE DECODE
  logic [31:0] expect_words[0:11];
  integer decode_cycles;
  integer sig_cycles;

  // with restart low the decode follows the previous one of the same acquisition;
  // narrow, when not negative, is written into SIG[30:26]; a decode that cannot
  // give the case's full-range result is checked by the caller
  integer narrow_field = -1;
  bit restart = 1'b1;
  bit check_result = 1'b1;

  task automatic run_case(input string name, input bit with_traffic, input bit abort_midway);
    integer start_cycle;
    integer fft_done_cycle;
    integer e_s1, e_s2, e_d1, e_d2, e_off, e_size, e_strong, e_size_ok;
    logic [31:0] index_value;
    logic [31:0] frac_value;

    $readmemh({case_dir, name, "/bank.hex"}, bank_mem);
    $readmemh({case_dir, name, "/expect.hex"}, expect_words);
    cfg_acq[32*7+:32]  = expect_words[0];
    if (narrow_field >= 0) cfg_acq[32*7+26+:5] = 5'(narrow_field);
    cfg_acq[32*8+:32]  = expect_words[1];
    cfg_acq[32*9+:32]  = expect_words[2];
    cfg_acq[32*10+:32] = expect_words[3];
    e_s1               = expect_words[4];
    e_s2               = expect_words[5];
    e_d1               = expect_words[6];
    e_d2               = expect_words[7];
    e_off              = expect_words[8];
    e_size             = expect_words[9];
    e_strong           = expect_words[10];
    e_size_ok          = ((e_size >= 10) && (e_size <= FFT_MAX_LOG2)) ? 1 : 0;
    index_value        = $urandom;
    frac_value         = $urandom;

    // a case is the first decode of an acquisition unless it follows another
    @(posedge clk);
    sync_stop <= restart;
    @(posedge clk);
    sync_stop <= 1'b0;
    @(posedge clk);
    pre_cap_ready <= 1'b1;
    pre_cap_index <= index_value;
    pre_cap_frac  <= frac_value;
    start_cycle = cycle;
    if (with_traffic) begin
      traffic_on = 1'b1;
      fork
        table_traffic();
      join_none
    end

    @(posedge clk);
    while (!fft_pre_done) @(posedge clk);
    fft_done_cycle = cycle;

    if (abort_midway) begin
      repeat ($urandom_range(100, 1500)) @(posedge clk);
      sw_rst <= 1'b1;
      pre_cap_ready <= 1'b0;
      @(posedge clk);
      sw_rst <= 1'b0;
      repeat (5000) begin
        @(posedge clk);
        if (sig_done || sig_cap_release || sig_fft_req) begin
          $error("%s: activity after a software reset", name);
          errors++;
        end
      end
      traffic_on = 1'b0;
      wait (!tbl_req);
      repeat (4) @(posedge clk);
      $display("%s: software reset in mid-decode, quiet afterwards", name);
      return;
    end

    while (!sig_done) @(posedge clk);
    decode_cycles = cycle - start_cycle;
    sig_cycles = cycle - fft_done_cycle;
    if (!check_result) begin
    end else if (sig_s1 !== 3'(e_s1) || sig_s2 !== 4'(e_s2)) begin
      $error("%s: S1 %0d S2 %0d, expected %0d %0d", name, sig_s1, sig_s2, e_s1, e_s2);
      errors++;
    end
    if (check_result && (sig_dist1 !== 7'((e_d1 > 127) ? 127 : e_d1) || sig_dist2 !== 9'(e_d2))) begin
      $error("%s: distances %0d %0d, expected %0d %0d", name, sig_dist1, sig_dist2, e_d1, e_d2);
      errors++;
    end
    if (check_result && sig_int_offset !== 7'(e_off)) begin
      $error("%s: offset %0d, expected %0d", name, $signed(sig_int_offset), $signed(7'(e_off)));
      errors++;
    end
    if (check_result && (sig_size_log2 !== 4'(e_size) || sig_size_ok !== 1'(e_size_ok) ||
                         sig_strong !== 1'(e_strong))) begin
      $error("%s: size %0d ok %0d strong %0d, expected %0d %0d %0d", name, sig_size_log2,
             sig_size_ok, sig_strong, e_size, e_size_ok, e_strong);
      errors++;
    end
    if (sig_index !== index_value || sig_frac_word !== frac_value) begin
      $error("%s: index or fractional word not passed through", name);
      errors++;
    end
    // the bound of the specification, with the transform time of dln_fft
    if (sig_cycles + PRE_FFT_CYCLES > (full_pass ? BOUND_FULL : BOUND_NARROW)) begin
      $error("%s: decode ends %0d cycles after the capture with the engine idle, bound %0d", name,
             sig_cycles + PRE_FFT_CYCLES, full_pass ? BOUND_FULL : BOUND_NARROW);
      errors++;
    end

    @(posedge clk);
    if (!sig_cap_release) begin
      $error("%s: no release after the result", name);
      errors++;
    end
    pre_cap_ready <= 1'b0;
    traffic_on = 1'b0;
    wait (!tbl_req);
    repeat (3) @(posedge clk);
    $display(
        "%s: S1 %0d S2 %0d d %0d/%0d offset %0d size %0d strong %0d, %0d cycles (%0d after the transform)",
        name, sig_s1, sig_s2, sig_dist1, sig_dist2, $signed(sig_int_offset), sig_size_log2,
        sig_strong, decode_cycles, sig_cycles);
  endtask

  // TABLE WRITE CUT BY RST_N
  // Tables are kept across rst_n. A write meets the distance pass, and rst_n falls 2 ns before
  // the edge: path 0 while the pass takes the RAM and the write waits, path 1 once the write has
  // waited its limit and the pass waits, path 2 a carrier-map write during the pass. The table
  // port is driven as the control unit drives it, from flops that change at an edge.
  integer cuts_checked = 0;

  task automatic table_write_cut(input int path);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] data;
    logic [15:0] addr;
    bit is_map = (path == 2);
    int index = is_map ? $urandom_range(31, 0) : $urandom_range(255, 0);
    bit cut = 1'b0;
    expected = is_map ? pmap_shadow[index] : {8'd0, sig_shadow[index]};
    data = is_map ? $urandom : {8'd0, 24'($urandom)};
    if (data == expected) data = data ^ 32'd1;
    addr = (is_map ? PMAP_BASE : SIG_BASE) + 16'(4 * index);

    @(posedge clk);
    sync_stop <= 1'b1;
    @(posedge clk);
    sync_stop <= 1'b0;
    pre_cap_ready <= 1'b1;
    pre_cap_index <= 32'd0;
    while (!dut.distance_want) @(posedge clk);
    for (int t = 0; t < 300 && !cut && dut.distance_want; t++) begin
      @(posedge clk);
      #1;
      if (!tbl_req) begin
        tbl_req   = 1'b1;
        tbl_we    = 1'b1;
        tbl_addr  = addr;
        tbl_wdata = data;
      end
      #1;
      case (path)
        0: cut = dut.distance_issue && dut.tbl_pending && !dut.tbl_grant;
        1: cut = dut.tbl_ram_grant && dut.distance_want;
        default: cut = dut.tbl_grant && dut.tbl_is_map && dut.distance_want;
      endcase
      if (cut) #6 rst_n = 1'b0;
    end
    if (!cut) begin
      $error("table write cut, path %0d: the write never met the distance pass", path);
      errors++;
    end

    // the port falls at the edge, as the control unit's request does in reset
    @(posedge clk);
    #1;
    tbl_req = 1'b0;
    tbl_we = 1'b0;
    pre_cap_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // the written entry holds either word, and every other entry is kept
    for (int k = 0; k < 256; k++) begin
      table_access(1'b0, SIG_BASE + 16'(4 * k), 32'd0, rdata);
      if (!is_map && k == index && rdata === data) continue;
      if (rdata !== {8'd0, sig_shadow[k]}) begin
        $error("table write cut, path %0d: signature word %0d read %h, expected %h", path, k, rdata,
               sig_shadow[k]);
        errors++;
      end
    end
    for (int w = 0; w < 32; w++) begin
      table_access(1'b0, PMAP_BASE + 16'(4 * w), 32'd0, rdata);
      if (is_map && w == index && rdata === data) continue;
      if (rdata !== pmap_shadow[w]) begin
        $error("table write cut, path %0d: carrier-map word %0d read %h, expected %h", path, w, rdata,
               pmap_shadow[w]);
        errors++;
      end
    end
    table_access(1'b1, addr, expected, rdata);
    cuts_checked++;
  endtask

  // NARROW RANGE
  // After an accepted decode (strong, mapped, outside tracking) the next
  // capture is searched over plus or minus SIG[30:26], at most 10, in one pass.
  // A weak narrow decode outside tracking and every restart bring back the
  // full range.
  task automatic expect_true(input bit ok, input string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  function automatic int offset_now();
    return int'($signed(sig_int_offset));
  endfunction

  task automatic narrow_tests();
    integer full_cycles;
    load_tables("offset_plus7");

    // accepted full-range decode, then a narrow one of range 10 finds +7 in one pass
    narrow_field = 10;
    run_case("offset_plus7", 1'b0, 1'b0);
    full_cycles = sig_cycles;
    restart = 1'b0;
    full_pass = 1'b0;
    run_case("offset_plus7", 1'b0, 1'b0);
    expect_true(full_cycles - sig_cycles >= 2 * 1024, $sformatf(
                "narrow decode took %0d cycles after the transform, full range %0d", sig_cycles,
                full_cycles));

    // range 3 cannot reach +7; the weak result outside tracking restores the full range
    narrow_field = 3;
    check_result = 1'b0;
    run_case("offset_plus7", 1'b0, 1'b0);
    expect_true(offset_now() >= -3 && offset_now() <= 3, $sformatf(
                "narrow range 3 gave offset %0d", offset_now()));
    if (!sig_strong) begin
      check_result = 1'b1;
      full_pass = 1'b1;
      run_case("offset_plus7", 1'b0, 1'b0);
    end else begin
      $display("narrow decode at range 3 was strong; the full range is not restored");
    end

    // in tracking a weak narrow decode keeps the narrow range
    check_result = 1'b1;
    full_pass = 1'b1;
    restart = 1'b1;
    run_case("offset_plus7", 1'b0, 1'b0);
    restart = 1'b0;
    sync_tracking <= 1'b1;
    check_result = 1'b0;
    full_pass = 1'b0;
    run_case("offset_plus7", 1'b0, 1'b0);
    run_case("offset_plus7", 1'b0, 1'b0);
    expect_true(offset_now() >= -3 && offset_now() <= 3, $sformatf(
                "second decode in tracking searched beyond the narrow range, offset %0d", offset_now()));
    // the end of tracking restores the full range
    sync_tracking <= 1'b0;
    check_result = 1'b1;
    full_pass = 1'b1;
    restart = 1'b1;
    run_case("offset_plus7", 1'b0, 1'b0);

    // a narrow field above 10 searches plus or minus 10
    load_tables("range20_minus20");
    narrow_field = 31;
    run_case("range20_minus20", 1'b0, 1'b0);
    restart = 1'b0;
    check_result = 1'b0;
    full_pass = 1'b0;
    run_case("range20_minus20", 1'b0, 1'b0);
    expect_true(offset_now() >= -10 && offset_now() <= 10, $sformatf(
                "narrow field 31 gave offset %0d", offset_now()));

    // a software reset restores the full range
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;
    check_result = 1'b1;
    full_pass = 1'b1;
    run_case("range20_minus20", 1'b0, 1'b0);
    restart = 1'b1;
    narrow_field = -1;
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] unused;
    make_cases();
    repeat (3) @(posedge clk);
    rst_n  <= 1'b1;
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;

    for (int c = 0; c < CASES; c++) begin
      load_tables(case_names[c]);
      run_case(case_names[c], (c % 2) == 0, 1'b0);
    end

    // software reset in mid-decode, then the same case again
    load_tables(case_names[0]);
    run_case(case_names[0], 1'b1, 1'b1);
    run_case(case_names[0], 1'b0, 1'b0);

    // reset in mid-decode; tables survive it and the port works in the first cycle after
    pre_cap_ready <= 1'b1;
    pre_cap_index <= 32'd0;
    while (!fft_pre_done) @(posedge clk);
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    pre_cap_ready <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    table_check_read(SIG_BASE + 16'h0040);
    table_check_read(PMAP_BASE + 16'h0010);
    run_case(case_names[0], 1'b1, 1'b0);

    // table writes cut by rst_n while the distance pass reads, then the same case again
    for (int path = 0; path < 3; path++) table_write_cut(path);
    if (cuts_checked != 3) begin
      $error("table writes cut by rst_n not checked");
      errors++;
    end
    run_case(case_names[0], 1'b0, 1'b0);

    narrow_tests();

    $display("table accesses %0d, longest wait %0d cycles", table_accesses, tbl_wait_max);
    $display("table writes cut by rst_n %0d, every entry read back after each", cuts_checked);
    $display("signature RAM accesses during distance passes: %0d granted, %0d waiting cycles",
             slots_taken, slots_waited);
    if (slots_taken < 10 || slots_waited < 10) begin
      $error("table traffic met the distance pass too rarely");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
