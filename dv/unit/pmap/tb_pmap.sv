`timescale 1ns / 1ps

module tb_pmap;

  parameter int FFT_MAX_LOG2 = 15;

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam int WATCHDOG = 3_000_000;
  localparam int TBL_BOUND = 14;
  localparam int OUT_OF_BUFFER = 24'h5A5A5A;

  // DUT SIGNALS
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  logic                  sw_rst = 1'b0;
  logic [ DLN_SYM_W-1:0] cfg_sym0 = '0;
  logic [ DLN_SYM_W-1:0] cfg_sym1 = '0;
  logic                  tbl_req = 1'b0;
  logic                  tbl_we = 1'b0;
  logic [          15:0] tbl_addr = '0;
  logic [          31:0] tbl_wdata = '0;
  logic                  tbl_ack;
  logic [          31:0] tbl_rdata;
  logic                  fft_work_valid = 1'b0;
  logic [DLN_DESC_W-1:0] fft_work_desc = '0;
  logic                  fft_work_abort = 1'b0;
  logic                  fft_drop = 1'b0;
  logic                  fft_take = 1'b0;
  logic [ DLN_SLOTS-1:0] sync_slot_cancel = '0;
  logic                  pmap_drop_end;
  logic [ DLN_SLOTS-1:0] pmap_slot_free;
  logic                  fft_rd_en;
  logic [          14:0] fft_rd_addr;
  logic [          23:0] fft_rd_data;
  logic                  pmap_work_done;
  logic                  trk_search_active = 1'b0;
  logic                  trk_rd_en = 1'b0;
  logic [          14:0] trk_rd_addr = '0;
  logic                  trk_cp_en = 1'b0;
  logic [          10:0] trk_cp_addr = '0;
  logic [          15:0] pmap_cp_data;
  logic                  pm_valid;
  logic                  pm_ready = 1'b0;
  logic [          23:0] pm_cell;
  logic [           2:0] pm_type;
  logic                  pm_ref;
  logic [           1:0] pm_boost;
  logic [          14:0] pm_carrier;
  logic                  pm_first;
  logic                  pm_last;
  logic                  pm_abort;
  logic [DLN_DESC_STREAM_W-1:0] pm_desc;
  logic                  pmap_drop_sym;
  logic [          15:0] pmap_drop_cells;
  logic                  pmap_count_err;
  logic                  pmap_cfg_err;
  logic [           5:0] pmap_cfg_cause;
  logic                  sync_fill_valid = 1'b0;
  logic [          14:0] sync_fill_addr = '0;
  logic                  pmap_late;
  logic [          11:0] pmap_late_sym;
  logic                  pmap_drop_bank;
  logic                  pmap_drop_held;
  logic                  pmap_cfg_bank;

  dln_pmap #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sw_rst           (sw_rst),
      .cfg_sym0         (cfg_sym0),
      .cfg_sym1         (cfg_sym1),
      .tbl_req          (tbl_req),
      .tbl_we           (tbl_we),
      .tbl_addr         (tbl_addr),
      .tbl_wdata        (tbl_wdata),
      .tbl_ack          (tbl_ack),
      .tbl_rdata        (tbl_rdata),
      .fft_work_valid   (fft_work_valid),
      .fft_work_desc    (fft_work_desc),
      .fft_work_abort   (fft_work_abort),
      .fft_drop         (fft_drop),
      .fft_take         (fft_take),
      .sync_slot_cancel (sync_slot_cancel),
      .fft_rd_en        (fft_rd_en),
      .fft_rd_addr      (fft_rd_addr),
      .fft_rd_data      (fft_rd_data),
      .pmap_work_done   (pmap_work_done),
      .sync_fill_valid  (sync_fill_valid),
      .sync_fill_addr   (sync_fill_addr),
      .trk_search_active(trk_search_active),
      .trk_rd_en        (trk_rd_en),
      .trk_rd_addr      (trk_rd_addr),
      .trk_cp_en        (trk_cp_en),
      .trk_cp_addr      (trk_cp_addr),
      .pmap_cp_data     (pmap_cp_data),
      .pm_valid         (pm_valid),
      .pm_ready         (pm_ready),
      .pm_cell          (pm_cell),
      .pm_type          (pm_type),
      .pm_ref           (pm_ref),
      .pm_boost         (pm_boost),
      .pm_carrier       (pm_carrier),
      .pm_first         (pm_first),
      .pm_last          (pm_last),
      .pm_abort         (pm_abort),
      .pm_desc          (pm_desc),
      .pmap_late        (pmap_late),
      .pmap_late_sym    (pmap_late_sym),
      .pmap_drop_sym    (pmap_drop_sym),
      .pmap_drop_end    (pmap_drop_end),
      .pmap_drop_cells  (pmap_drop_cells),
      .pmap_drop_bank   (pmap_drop_bank),
      .pmap_drop_held   (pmap_drop_held),
      .pmap_count_err   (pmap_count_err),
      .pmap_cfg_err     (pmap_cfg_err),
      .pmap_cfg_bank    (pmap_cfg_bank),
      .pmap_cfg_cause   (pmap_cfg_cause),
      .pmap_own         (),
      .pmap_slot_free   (pmap_slot_free)
  );

  always #5 clk = ~clk;

  // CONFIGURATION
  typedef struct {
    int dx;
    int dy;
    int dp2;
    bit tr_en;
    int k0;
    int c;
    int ksp;
    int cells_data;
    int cells_p2;
    int cp_len;
    int tr_len;
    int prbs_taps;
    int prbs_init;
    int prbs_len;
    int pn_taps;
    int pn_init;
    int pn_len;
  } sym_cfg_t;

  typedef struct {
    logic [23:0] value;
    logic [2:0]  ctype;
    logic        ref_bit;
    logic [1:0]  boost;
    logic [14:0] carrier;
    logic        first;
    logic        last;
    logic        abort;
  } beat_t;

  typedef struct {
    beat_t beats[$];
    logic [DLN_DESC_W-1:0] desc;
    bit aborted;
    bit complete_ok;
    bit taken;  // taken back, so never a drop
    int id;
    int cells_prog;
  } sym_exp_t;

  sym_cfg_t       cfg;
  int             cp_list                 [$];
  int             tr_list                 [$];
  int             cp_table                [int];
  int             tr_table                [int];
  sym_exp_t       exp_q                   [$];
  beat_t          seen_q                  [$];

  int             errors = 0;
  int             cycle = 0;
  int             symbols_checked = 0;
  int             beats_checked = 0;
  int             aborts_checked = 0;
  int             tbl_accesses = 0;
  int             tbl_worst = 0;
  int             count_err_seen = 0;
  int             cfg_err_seen = 0;
  logic     [5:0] cfg_cause_seen;
  int             ready_percent = 100;
  bit             tbl_traffic = 1'b0;
  bit             tbl_busy = 1'b0;
  bit             force_run = 1'b0;
  int             tbl_gap_max = 6;
  int             cell_tag = 0;
  int             reads_this_buffer = 0;
  int             next_read_addr = 0;
  int             first_read_cycle = 0;
  int             aborts_requested = 0;
  int             force_abort_mode = -1;
  int             last_read_cycle = 0;
  int             rate_checks = 0;
  int             done_seen = 0;
  int             drops_seen = 0;
  int             drop_cells_seen = 0;
  int             drops_expected = 0;
  int             drop_cells_expected = 0;
  bit             reinit_next = 1'b0;  // a P2 symbol was dropped before its readout

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // REFERENCE MODEL
  function automatic bit [15:0] lfsr_mask(input int len);
    lfsr_mask = (len >= 16) ? 16'hFFFF : 16'((1 << len) - 1);
  endfunction

  // output bits of the generator, one per step
  function automatic void lfsr_run(input int taps, input int init, input int len, input int steps,
                                   ref bit out[$]);
    bit [15:0] state;
    bit feedback;
    out.delete();
    state = 16'(init) & lfsr_mask(len);
    for (int i = 0; i < steps; i++) begin
      out.push_back(state[0]);
      feedback = ^(state & 16'(taps));
      state = state >> 1;
      if (len >= 1) state[len-1] = feedback;
    end
  endfunction

  function automatic int cell_value(input int tag, input int addr);
    int unsigned h;
    h = tag * 32'h9E3779B1 + addr * 32'h85EBCA77;
    h = h ^ (h >> 13);
    return int'(h & 24'hFFFFFF);
  endfunction

  // TURN MODEL
  // Readout address a holds bin a - N/2, which a window b samples early turns by
  // -2 pi (a - N/2) b / N, so the cell comes out turned back by as much.
  localparam int TURN_TOL = 2;  // LSB per component
  int turn_err_max = 0;
  int turn_checked = 0;
  int force_shift = -1;  // window offset of the next descriptors, random when negative

  function automatic logic [23:0] turn_model(input logic [23:0] raw, input int addr, input int log2,
                                             input int shift);
    longint n = longint'(1) << log2;
    longint turns = ((longint'(addr % n) - n / 2) * shift) % n;
    real theta = 2.0 * 3.141592653589793 * real'(turns) / real'(n);
    real in_i = real'($signed(raw[11:0]));
    real in_q = real'($signed(raw[23:12]));
    int out_i = $rtoi($floor(in_i * $cos(theta) - in_q * $sin(theta) + 0.5));
    int out_q = $rtoi($floor(in_i * $sin(theta) + in_q * $cos(theta) + 0.5));
    out_i = (out_i > 2047) ? 2047 : (out_i < -2048) ? -2048 : out_i;
    out_q = (out_q > 2047) ? 2047 : (out_q < -2048) ? -2048 : out_q;
    return {12'(out_q), 12'(out_i)};
  endfunction

  function automatic bit cell_near(input logic [23:0] got, input logic [23:0] want);
    int di = int'($signed(got[11:0])) - int'($signed(want[11:0]));
    int dq = int'($signed(got[23:12])) - int'($signed(want[23:12]));
    if (di < 0) di = -di;
    if (dq < 0) dq = -dq;
    if (di > turn_err_max) turn_err_max = di;
    if (dq > turn_err_max) turn_err_max = dq;
    turn_checked++;
    return $isunknown(got) ? 1'b0 : (di <= TURN_TOL && dq <= TURN_TOL);
  endfunction

  // expected beats of symbol l and its data-cell count
  function automatic int model_symbol(input sym_cfg_t c, input int l, input bit p2, input int tag,
                                      ref beat_t beats[$]);
    bit prbs[$];
    bit pn[$];
    int data_count = 0;
    bit in_cp[int];
    bit in_tr[int];
    beats.delete();
    foreach (cp_list[i]) in_cp[cp_list[i]] = 1'b1;
    if (c.tr_en) foreach (tr_list[i]) in_tr[tr_list[i]] = 1'b1;
    lfsr_run(c.prbs_taps, c.prbs_init, c.prbs_len, c.c, prbs);
    lfsr_run(c.pn_taps, c.pn_init, c.pn_len, l + 1, pn);
    for (int k = 0; k < c.c; k++) begin
      beat_t b;
      b.value = 24'(cell_value(tag, c.k0 + k));
      b.carrier = 15'(k);
      b.first = (k == 0);
      b.last = (k == c.c - 1);
      b.abort = 1'b0;
      b.ref_bit = prbs[k] ^ pn[l];
      b.boost = 2'd0;
      if (p2) begin
        if ((c.dp2 != 0 && (k % c.dp2) == 0) || k == c.c - 1) begin
          b.ctype = DLN_CT_P2;
          b.boost = 2'(DLN_BOOST_P2);
        end else if (in_cp.exists(k)) begin
          b.ctype = DLN_CT_CP;
          b.boost = 2'(DLN_BOOST_CP);
        end else if (in_tr.exists(k)) begin
          b.ctype = DLN_CT_TR;
        end else begin
          b.ctype = DLN_CT_DATA;
        end
      end else begin
        if (k == 0 || k == c.c - 1) begin
          b.ctype = DLN_CT_EDGE;
          b.boost = 2'(DLN_BOOST_EDGE);
        end else if (c.dx * c.dy != 0 && ((k + c.ksp) % (c.dx * c.dy)) == c.dx * (l % c.dy)) begin
          b.ctype = DLN_CT_SP;
          b.boost = 2'(DLN_BOOST_SP);
        end else if (in_cp.exists(k)) begin
          b.ctype = DLN_CT_CP;
          b.boost = 2'(DLN_BOOST_CP);
        end else if (in_tr.exists(k)) begin
          b.ctype = DLN_CT_TR;
        end else begin
          b.ctype = DLN_CT_DATA;
        end
      end
      if (b.ctype == DLN_CT_DATA) data_count++;
      beats.push_back(b);
    end
    return data_count;
  endfunction

  // configuration causes from the specification's limits
  function automatic logic [5:0] model_cause(input sym_cfg_t c, input bit p2);
    logic [5:0] cause = '0;
    cause[DLN_CFGERR_CELLS] = (c.cells_data > DLN_CMAX) || (c.cells_p2 > DLN_CMAX) || (c.c == 0) ||
        ((p2 ? c.cells_p2 : c.cells_data) == 0);
    cause[DLN_CFGERR_PILOT] = (c.dx == 0) || (c.dy == 0) || (c.dx * c.dy > 64);
    cause[DLN_CFGERR_GRID]  = (c.dx != 0) && (c.c / c.dx + 1 > DLN_GRID_MAX);
    cause[DLN_CFGERR_TABLE] = (c.cp_len > DLN_CP_MAX) || (c.tr_len > DLN_TR_MAX);
    return cause;
  endfunction

  function automatic logic [DLN_SYM_W-1:0] pack_cfg(input sym_cfg_t c);
    logic [DLN_SYM_W-1:0] w;
    w = '0;
    for (int i = 0; i < DLN_SYM_WORDS; i++) w[32*i+:32] = $urandom();
    w[32*DLN_S_PILOT+:32] = '0;
    w[32*DLN_S_PILOT+0+:6] = 6'(c.dx);
    w[32*DLN_S_PILOT+8+:5] = 5'(c.dy);
    w[32*DLN_S_PILOT+16+:6] = 6'(c.dp2);
    w[32*DLN_S_PILOT+24] = c.tr_en;
    w[32*DLN_S_CARRIERS+:32] = {1'b0, 15'(c.c), 1'b0, 15'(c.k0)};
    w[32*DLN_S_SPOFF+:32] = {17'd0, 15'(c.ksp)};
    w[32*DLN_S_CELLS+:32] = {1'b0, 15'(c.cells_p2), 1'b0, 15'(c.cells_data)};
    w[32*DLN_S_TABLES+:32] = {6'd0, 10'(c.tr_len), 4'd0, 12'(c.cp_len)};
    w[32*DLN_S_PRBS+:32] = {16'(c.prbs_init), 16'(c.prbs_taps)};
    w[32*DLN_S_PN+:32] = {16'(c.pn_init), 16'(c.pn_taps)};
    w[32*DLN_S_LFSR_LEN+:32] = {19'd0, 5'(c.pn_len), 3'd0, 5'(c.prbs_len)};
    return w;
  endfunction

  // random sorted subset of 0 .. c-1
  function automatic void random_list(input int c, input int count, ref int list[$]);
    bit taken[int];
    list.delete();
    while (list.size() < count) begin
      int k = $urandom_range(c - 1, 0);
      if (!taken.exists(k)) begin
        taken[k] = 1'b1;
        list.push_back(k);
      end
    end
    list.sort();
  endfunction

  function automatic sym_cfg_t random_cfg(input int c_max);
    sym_cfg_t c;
    do begin
      c.dx = $urandom_range(12, 1);
      c.dy = $urandom_range(8, 1);
    end while (c.dx * c.dy > 64);
    c.dp2 = $urandom_range(9, 0);
    c.tr_en = $urandom_range(1, 0);
    c.c = $urandom_range(c_max, 40);
    c.k0 = $urandom_range((1 << 15) - c.c - 1, 0);
    c.ksp = $urandom_range(32767, 0);
    c.cp_len = $urandom_range((c.c / 6 < DLN_CP_MAX) ? c.c / 6 : DLN_CP_MAX, 0);
    // dense lists keep the prefetch busy every cycle, so the register port must force its way
    if ($urandom_range(3, 0) == 0) c.cp_len = (c.c * 3 / 4 < DLN_CP_MAX) ? c.c * 3 / 4 : DLN_CP_MAX;
    c.tr_len = $urandom_range((c.c / 10 < DLN_TR_MAX) ? c.c / 10 : DLN_TR_MAX, 0);
    c.prbs_len = $urandom_range(16, 1);
    c.prbs_taps = $urandom_range(16'hFFFF, 1) & lfsr_mask(c.prbs_len);
    c.prbs_init = $urandom_range(16'hFFFF, 1);
    c.pn_len = $urandom_range(16, 1);
    c.pn_taps = $urandom_range(16'hFFFF, 1) & lfsr_mask(c.pn_len);
    c.pn_init = $urandom_range(16'hFFFF, 1);
    c.cells_data = 1;
    c.cells_p2 = 1;
    return c;
  endfunction

  // TABLE PORT
  task automatic tbl_access(input bit write, input bit is_cp, input int index, input int data,
                            output int rdata);
    int wait_cycles = 0;
    @(negedge clk);
    tbl_busy = 1'b1;
    tbl_req = 1'b1;
    tbl_we = write;
    tbl_addr = 16'((is_cp ? DLN_TBL_CP_BASE : DLN_TBL_TR_BASE) + 4 * index);
    tbl_wdata = data;
    do begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end while (!tbl_ack && wait_cycles < 100);
    rdata = tbl_rdata;
    if (!tbl_ack) fail("table access never answered");
    if (wait_cycles > TBL_BOUND) fail($sformatf("table answer after %0d cycles", wait_cycles));
    if (wait_cycles > tbl_worst) tbl_worst = wait_cycles;
    tbl_accesses++;
    // the answer is taken at the next edge, as a registered requester would
    @(posedge clk);
    #1;
    tbl_req  = 1'b0;
    tbl_we   = 1'b0;
    tbl_busy = 1'b0;
  endtask

  task automatic load_tables();
    int rdata;
    cp_table.delete();
    tr_table.delete();
    foreach (cp_list[i]) begin
      int entry = cp_list[i] | ($urandom_range(1, 0) << 15);
      tbl_access(1'b1, 1'b1, i, entry | 32'hABCD0000, rdata);
      cp_table[i] = entry;
    end
    foreach (tr_list[i]) begin
      tbl_access(1'b1, 1'b0, i, tr_list[i] | 32'h12340000, rdata);
      tr_table[i] = tr_list[i];
    end
    // read back a few
    for (int n = 0; n < 4 && cp_list.size() > 0; n++) begin
      int i = $urandom_range(cp_list.size() - 1, 0);
      tbl_access(1'b0, 1'b1, i, 0, rdata);
      if (rdata != cp_table[i])
        fail($sformatf("CP entry %0d read %h, wrote %h", i, rdata, cp_table[i]));
    end
  endtask

  // background register-port traffic while symbols stream
  initial begin
    int rdata;
    forever begin
      @(negedge clk);
      if (tbl_traffic && rst_n && (cp_list.size() > 0 || tr_list.size() > 0)) begin
        bit use_cp;
        int i;
        bit write;
        int value;
        // claim the port before the main thread can see it idle
        tbl_busy = 1'b1;
        use_cp = (tr_list.size() == 0) || (cp_list.size() > 0 && $urandom_range(1, 0) == 1);
        i = $urandom_range((use_cp ? cp_list.size() : tr_list.size()) - 1, 0);
        write = ($urandom_range(3, 0) == 0);
        value = use_cp ? cp_table[i] : tr_table[i];
        tbl_access(write, use_cp, i, value, rdata);
        if (!write && rdata != value) begin
          fail($sformatf(
               "%s entry %0d read %h under load, expected %h", use_cp ? "CP" : "TR", i, rdata, value
               ));
        end
        repeat ($urandom_range(tbl_gap_max, 0)) @(negedge clk);
      end
    end
  end

  // WORK BUFFER MODEL
  bit stall_planned = 1'b0;  // a test stalls the stream in mid-symbol
  int force_log2 = -1;  // FFT size field of the next descriptors, random when negative
  int late_seen = 0;
  int drop_end_seen = 0;
  int slot_free_seen = 0;
  int late_cycle = 0;
  int late_sym_seen = 0;

  logic [23:0] rd_pipe       [0:DLN_RD_LAT-1];
  logic        rd_from_buffer[0:DLN_RD_LAT-1];
  assign fft_rd_data = rd_pipe[DLN_RD_LAT-1];

  always @(posedge clk) begin
    rd_pipe[0] <= (fft_rd_en && fft_work_valid && !fft_work_abort) ? 24'(cell_value(
        cell_tag, fft_rd_addr
    )) : 24'(OUT_OF_BUFFER);
    for (int i = 1; i < DLN_RD_LAT; i++) rd_pipe[i] <= rd_pipe[i-1];
    if (rst_n && fft_rd_en && !trk_search_active) begin
      if (!fft_work_valid) fail("read without a work buffer");
      if (fft_rd_addr != 15'(next_read_addr)) begin
        fail($sformatf("read address %0d, expected %0d", fft_rd_addr, next_read_addr));
      end
      next_read_addr <= next_read_addr + 1;
      reads_this_buffer <= reads_this_buffer + 1;
      if (reads_this_buffer == 0) first_read_cycle <= cycle;
      last_read_cycle <= cycle;
    end
    if (rst_n && pmap_work_done) done_seen <= done_seen + 1;
    if (rst_n && pmap_drop_end) drop_end_seen <= drop_end_seen + 1;
    if (rst_n) slot_free_seen <= slot_free_seen + $countones(pmap_slot_free);
    if (rst_n && pmap_late) begin
      late_seen     <= late_seen + 1;
      late_cycle    <= cycle;
      late_sym_seen <= pmap_late_sym;
    end
    if (rst_n && pmap_count_err) count_err_seen <= count_err_seen + 1;
    if (rst_n && pmap_drop_sym) begin
      drops_seen      <= drops_seen + 1;
      drop_cells_seen <= drop_cells_seen + int'(pmap_drop_cells);
    end
    if (rst_n && pmap_cfg_err) begin
      cfg_err_seen   <= cfg_err_seen + 1;
      cfg_cause_seen <= pmap_cfg_cause;
    end
  end

  // BANK-USE ENDS
  // The ends that pmap reports, counted per bank as the core counts them: a
  // drop or take-back of a symbol that sync had released, and a refused
  // configuration.
  int bank_ends[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && !sw_rst) begin
      if (pmap_drop_end && !pmap_drop_held) bank_ends[pmap_drop_bank]++;
      if (pmap_cfg_err) bank_ends[pmap_cfg_bank]++;
    end
  end

  // STREAM MONITOR
  always @(posedge clk) begin
    if (rst_n) pm_ready <= ($urandom_range(99, 0) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && pm_valid && pm_ready) begin
      beat_t b;
      b.value = pm_cell;
      b.ctype = pm_type;
      b.ref_bit = pm_ref;
      b.boost = pm_boost;
      b.carrier = pm_carrier;
      b.first = pm_first;
      b.last = pm_last;
      b.abort = pm_abort;
      seen_q.push_back(b);
      if (pm_last) check_symbol(pm_desc);
    end
  end

  task automatic check_symbol(input logic [DLN_DESC_STREAM_W-1:0] desc);
    sym_exp_t e;
    int n;
    if (exp_q.size() == 0) begin
      fail("symbol on the stream that was not expected");
      seen_q.delete();
      return;
    end
    e = exp_q.pop_front();
    if (desc != e.desc[DLN_DESC_STREAM_W-1:0])
      fail($sformatf("symbol %0d descriptor %h, expected %h", e.id, desc, e.desc[DLN_DESC_STREAM_W-1:0]));
    n = seen_q.size();
    if (e.aborted && e.complete_ok && !seen_q[n-1].abort) begin
      // the readout had finished when the buffer was taken
      if (n != e.beats.size()) fail($sformatf("symbol %0d: %0d beats after a late abort", e.id, n));
    end else if (e.aborted) begin
      beat_t last_beat = seen_q[n-1];
      if (!last_beat.abort || !last_beat.last) fail($sformatf("symbol %0d: no abort beat", e.id));
      if (last_beat.first != (n == 1)) fail($sformatf("symbol %0d: abort beat first flag", e.id));
      if (n - 1 > e.beats.size()) fail($sformatf("symbol %0d: too many beats before abort", e.id));
      n = n - 1;
      aborts_checked++;
      // a symbol that ends with an abort beat is dropped, and pmap counts it
      // unless it was discarded or taken back
      if (!e.desc[DLN_DESC_DISCARD] && !e.taken) begin
        drops_expected++;
        drop_cells_expected += e.cells_prog;
      end
    end else if (n != e.beats.size()) begin
      fail($sformatf("symbol %0d: %0d beats, expected %0d", e.id, n, e.beats.size()));
    end
    for (int i = 0; i < n && i < e.beats.size(); i++) begin
      beat_t s = seen_q[i];
      beat_t x = e.beats[i];
      bit pilot = (x.ctype != DLN_CT_DATA) && (x.ctype != DLN_CT_TR);
      if (s.abort || !cell_near(s.value, x.value) || s.ctype !== x.ctype || s.ref_bit !== x.ref_bit ||
          (pilot && s.boost !== x.boost) || s.carrier !== x.carrier || s.first !== x.first ||
          s.last !== x.last) begin
        fail($sformatf(
             {
               "symbol %0d carrier %0d: got cell %h type %0d ref %0d boost %0d k %0d ",
               "f%0d l%0d a%0d, expected cell %h type %0d ref %0d boost %0d k %0d f%0d l%0d"
             },
             e.id,
             i,
             s.value,
             s.ctype,
             s.ref_bit,
             s.boost,
             s.carrier,
             s.first,
             s.last,
             s.abort,
             x.value,
             x.ctype,
             x.ref_bit,
             x.boost,
             x.carrier,
             x.first,
             x.last
             ));
      end
      beats_checked++;
    end
    symbols_checked++;
    seen_q.delete();
  endtask

  // SYMBOL DRIVER
  int sym_id = 0;

  // kinds of symbol
  localparam int K_NORMAL = 0;
  localparam int K_MISMATCH = 1;
  localparam int K_DISCARD = 2;
  localparam int K_ABORT = 3;
  localparam int K_CFGERR = 4;
  localparam int K_WARM = 5;  // discarded but read out whole, never counted
  localparam int K_WARM_ABORT = 6;  // the same, taken back
  localparam int K_WARM_MISMATCH = 7;  // the same, with a count mismatch that is not reported

  task automatic run_symbol(input int l, input bit p2, input int kind);
    beat_t beats[$];
    sym_exp_t e;
    int count;
    int start_done;
    int start_count_err;
    int start_cfg_err;
    int abort_after;
    int abort_mode;
    int ready_at_start;
    int late_delay;
    int late_count = 0;
    bit bank;
    bit aborted = 1'b0;
    bit expect_stream;
    logic [5:0] cause;
    logic [DLN_DESC_W-1:0] desc;
    sym_cfg_t c = cfg;
    bit warm = (kind == K_WARM) || (kind == K_WARM_ABORT) || (kind == K_WARM_MISMATCH);

    // a warm symbol streams as a normal one
    if (kind == K_WARM) kind = K_NORMAL;
    if (kind == K_WARM_ABORT) kind = K_ABORT;
    if (kind == K_WARM_MISMATCH) kind = K_MISMATCH;
    cell_tag = $urandom();
    ready_at_start = ready_percent;
    count = model_symbol(c, l, p2, cell_tag, beats);
    if (kind == K_MISMATCH) begin
      int delta = (count == 0 || $urandom_range(1, 0)) ? 1 : -1;
      c.cells_data = p2 ? $urandom_range(DLN_CMAX, 0) : count + delta;
      c.cells_p2   = p2 ? count + delta : $urandom_range(DLN_CMAX, 0);
    end else if (kind != K_CFGERR) begin
      c.cells_data = p2 ? $urandom_range(DLN_CMAX, 0) : count;
      c.cells_p2   = p2 ? count : $urandom_range(DLN_CMAX, 0);
    end
    cause = model_cause(c, p2);
    // a symbol with no carrier or no data cell is refused like any other configuration error
    if (kind != K_DISCARD && cause != 0) kind = K_CFGERR;
    if (kind == K_CFGERR && cause == 0) fail("test configuration has no error");

    bank = $urandom_range(1, 0);
    desc = {$urandom(), $urandom()};
    if ($urandom_range(3, 0) == 0) desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W] = '0;
    if (force_shift >= 0) desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W] = 15'(force_shift);
    desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'(l);
    desc[DLN_DESC_P2] = p2;
    desc[DLN_DESC_BANK] = bank;
    desc[DLN_DESC_DISCARD] = (kind == K_DISCARD) || warm;
    // the warm bit alone, without DISCARD, changes nothing
    if (kind == K_DISCARD || warm) desc[DLN_DESC_WARM] = warm;
    if (force_log2 >= 0) desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W] = 4'(force_log2);
    if (bank) begin
      cfg_sym1 = pack_cfg(c);
      cfg_sym0 = ~pack_cfg(c);
    end else begin
      cfg_sym0 = pack_cfg(c);
      cfg_sym1 = ~pack_cfg(c);
    end

    expect_stream = (kind == K_NORMAL || kind == K_MISMATCH || kind == K_ABORT);
    foreach (beats[k]) begin
      beats[k].value = turn_model(beats[k].value, c.k0 + k, int'(desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W]),
                                  int'(desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]));
    end
    e.beats = beats;
    e.desc = desc;
    // pmap marks the first symbol it streams after a P2 symbol dropped unread
    e.desc[DLN_DESC_REINIT] = reinit_next;
    if (expect_stream) reinit_next = 1'b0;
    e.aborted = 1'b0;
    e.complete_ok = 1'b0;
    e.id = sym_id;
    e.cells_prog = p2 ? c.cells_p2 : c.cells_data;
    if (expect_stream && c.c != 0) exp_q.push_back(e);

    start_done = done_seen;
    start_count_err = count_err_seen;
    start_cfg_err = cfg_err_seen;
    abort_after = $urandom_range(c.c + 60, 1);
    // every third abort comes right after the first read, before any carrier is out, and
    // every third one a few cycles after the last read
    abort_mode = (force_abort_mode >= 0) ? force_abort_mode : aborts_requested % 3;
    late_delay = $urandom_range(5, 0);
    if (kind == K_ABORT) aborts_requested++;

    @(negedge clk);
    next_read_addr = c.k0;
    reads_this_buffer = 0;
    fft_work_desc = desc;
    fft_work_valid = 1'b1;
    for (int t = 0;; t++) begin
      @(posedge clk);
      #1;
      if (done_seen != start_done) break;
      if (kind == K_ABORT && abort_mode == 2 && reads_this_buffer == c.c) late_count++;
      if (kind == K_ABORT && ((abort_mode == 0 && t == abort_after) ||
                              (abort_mode == 1 && reads_this_buffer > 0) ||
                              (abort_mode == 2 && late_count > late_delay))) begin
        int started;
        @(negedge clk);
        if (done_seen != start_done || pmap_work_done) break;
        started = reads_this_buffer + (fft_rd_en ? 1 : 0);
        fft_work_abort = 1'b1;
        fft_drop = 1'b1;
        fft_work_valid = 1'b0;
        aborted = 1'b1;
        // every symbol taken back ends with an abort beat, also one whose
        // readout has not started
        if (c.c == 0) exp_q.push_back(e);
        exp_q[exp_q.size()-1].aborted = 1'b1;
        exp_q[exp_q.size()-1].complete_ok = (started == c.c);
        @(negedge clk);
        fft_work_abort = 1'b0;
        fft_drop = 1'b0;
        break;
      end
    end
    // a slow buffer model keeps valid for a few cycles after the release
    repeat ($urandom_range(3, 1)) @(negedge clk);
    fft_work_valid = 1'b0;

    if (!aborted) begin
      if (kind == K_CFGERR || kind == K_DISCARD || kind == K_NORMAL || kind == K_MISMATCH) begin
        int want_reads = (kind == K_CFGERR || kind == K_DISCARD) ? 0 : c.c;
        if (reads_this_buffer != want_reads) begin
          fail($sformatf(
               "symbol %0d: %0d reads, expected %0d", sym_id, reads_this_buffer, want_reads));
        end
      end
      // one carrier per cycle when nothing holds the stream back
      if (kind == K_NORMAL && ready_at_start == 100 && ready_percent == 100 && !tbl_traffic &&
          !stall_planned && c.c > 0) begin
        if (last_read_cycle - first_read_cycle + 1 > c.c + 8) begin
          fail($sformatf(
               "symbol %0d: %0d carriers read in %0d cycles",
               sym_id,
               c.c,
               last_read_cycle - first_read_cycle + 1
               ));
        end
        rate_checks++;
      end
      if ((count_err_seen - start_count_err) != ((kind == K_MISMATCH && !warm) ? 1 : 0)) begin
        fail($sformatf(
             "symbol %0d: %0d count errors, expected %0d",
             sym_id,
             count_err_seen - start_count_err,
             (kind == K_MISMATCH && !warm) ? 1 : 0
             ));
      end
      if ((cfg_err_seen - start_cfg_err) != ((kind == K_CFGERR) ? 1 : 0)) begin
        fail($sformatf(
             "symbol %0d kind %0d: configuration error pulses %0d, cause %b",
             sym_id,
             kind,
             cfg_err_seen - start_cfg_err,
             cfg_cause_seen
             ));
      end else if (kind == K_CFGERR && cfg_cause_seen != cause) begin
        fail($sformatf("symbol %0d: cause %b, expected %b", sym_id, cfg_cause_seen, cause));
      end
    end
    sym_id++;
    repeat ($urandom_range(20, 2)) @(negedge clk);
  endtask

  task automatic drain_stream();
    int t = 0;
    while ((exp_q.size() != 0 || pm_valid) && t < 200000) begin
      @(negedge clk);
      t++;
    end
    if (exp_q.size() != 0) fail($sformatf("%0d symbols never arrived", exp_q.size()));
    repeat (2) @(negedge clk);
    if (drops_seen != drops_expected || drop_cells_seen != drop_cells_expected) begin
      fail($sformatf(
           "%0d drops of %0d cells reported, expected %0d of %0d",
           drops_seen,
           drop_cells_seen,
           drops_expected,
           drop_cells_expected
           ));
      drops_seen = drops_expected;
      drop_cells_seen = drop_cells_expected;
    end
  endtask

  // TAKEBACKS WHILE THE STREAM STALLS
  // Symbol A is taken back while its abort beat waits behind a full output.
  // B becomes valid and is taken back before pmap reaches it, C is taken back
  // before its transform ends, and D likewise but marked DISCARD. Each of A,
  // B and C is counted once, with its own programmed cell count.
  task automatic stalled_takebacks();
    sym_cfg_t c;
    sym_cfg_t other;
    beat_t beats[$];
    sym_exp_t e;
    int count;
    logic [DLN_DESC_W-1:0] desc_a = '0;
    logic [DLN_DESC_W-1:0] desc_b = '0;
    logic [DLN_DESC_W-1:0] desc_c = '0;
    logic [DLN_DESC_W-1:0] desc_d = '0;
    do new_group(300); while (cfg.c < 40);
    c = cfg;
    ready_percent = 0;
    cell_tag = $urandom();
    count = model_symbol(c, 1, 1'b0, cell_tag, beats);
    c.cells_data = count;
    c.cells_p2 = count + 7;
    other = c;
    other.cells_data = count + 3;
    other.cells_p2 = count + 5;
    cfg_sym0 = pack_cfg(c);
    cfg_sym1 = pack_cfg(other);
    desc_a[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd1;
    desc_b[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd0;
    desc_b[DLN_DESC_P2] = 1'b1;
    desc_b[DLN_DESC_BANK] = 1'b1;
    desc_c[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd3;
    desc_c[DLN_DESC_BANK] = 1'b1;
    desc_d[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd4;
    desc_d[DLN_DESC_DISCARD] = 1'b1;
    e.beats = beats;
    e.desc = desc_a;
    e.aborted = 1'b1;
    e.complete_ok = 1'b0;
    e.id = sym_id;
    e.cells_prog = count;
    exp_q.push_back(e);
    sym_id++;

    @(negedge clk);
    next_read_addr = c.k0;
    reads_this_buffer = 0;
    fft_work_desc = desc_a;
    fft_work_valid = 1'b1;
    while (reads_this_buffer < 8) @(negedge clk);
    repeat (30) @(negedge clk);
    if (reads_this_buffer >= c.c) fail("stalled readout finished");
    fft_work_abort = 1'b1;
    fft_drop = 1'b1;
    fft_work_valid = 1'b0;
    @(negedge clk);
    fft_work_abort = 1'b0;
    fft_drop = 1'b0;

    // B waits unread, then the swap takes it back and shows C's descriptor
    repeat (5) @(negedge clk);
    fft_work_desc  = desc_b;
    fft_work_valid = 1'b1;
    repeat (40) @(negedge clk);
    fft_work_abort = 1'b1;
    fft_drop = 1'b1;
    fft_work_valid = 1'b0;
    fft_work_desc = desc_c;
    @(negedge clk);
    fft_work_abort = 1'b0;
    fft_drop = 1'b0;
    drops_expected++;
    drop_cells_expected += count + 5;
    reinit_next = 1'b1;

    // C and D are taken back before their transforms end
    repeat (10) @(negedge clk);
    fft_drop = 1'b1;
    fft_work_desc = desc_d;
    @(negedge clk);
    fft_drop = 1'b0;
    drops_expected++;
    drop_cells_expected += count + 3;
    repeat (10) @(negedge clk);
    fft_drop = 1'b1;
    fft_work_desc = '0;
    @(negedge clk);
    fft_drop = 1'b0;

    repeat (20) @(negedge clk);
    ready_percent = 100;
    drain_stream();
  endtask

  // TAKE-BACK WITH AN EXTRA CELL
  // A data symbol is programmed with half its data cells, so its readout
  // pushes an extra data cell in mid-symbol. fft takes it back during its
  // readout: its stream ends with an abort beat and no drop is counted. Taken
  // back before the extra cell, its bank's use ends here, once. Taken back
  // once two extra cells are pushed, fdi receives one, since chest holds the
  // newest back, and ends the symbol at that cell, so it ends nowhere here.
  // Either way the symbol reached the stream, so fdi releases its slot.
  task automatic extra_cell_takeback(input bit after_extra);
    sym_cfg_t c;
    beat_t beats[$];
    sym_exp_t e;
    int count;
    int ends_before;
    int frees_before;
    int drops_before;
    logic [DLN_DESC_W-1:0] desc = '0;
    string what = after_extra ? "take-back after the extra cell" : "take-back before the extra cell";
    do new_group(400); while (cfg.c < 80);
    c = cfg;
    ready_percent = 100;
    cell_tag = $urandom();
    count = model_symbol(c, 2, 1'b0, cell_tag, beats);
    if (count < 8) begin
      fail($sformatf("%s: %0d data cells, too few for the case", what, count));
      return;
    end
    c.cells_data = count / 2;
    c.cells_p2 = count;
    cfg_sym0 = pack_cfg(c);
    cfg_sym1 = ~pack_cfg(c);
    desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd2;
    desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W] = 3'd5;
    foreach (beats[k]) begin
      beats[k].value = turn_model(beats[k].value, c.k0 + k, int'(desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W]),
                                  int'(desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]));
    end
    e.beats = beats;
    e.desc = desc;
    e.desc[DLN_DESC_REINIT] = reinit_next;
    reinit_next = 1'b0;
    e.aborted = 1'b1;
    e.complete_ok = 1'b0;
    e.taken = 1'b1;
    e.id = sym_id;
    e.cells_prog = c.cells_data;
    exp_q.push_back(e);
    sym_id++;
    ends_before = drop_end_seen;
    frees_before = slot_free_seen;
    drops_before = drops_seen;

    @(negedge clk);
    next_read_addr = c.k0;
    reads_this_buffer = 0;
    fft_work_desc = desc;
    fft_work_valid = 1'b1;
    if (after_extra) begin
      while (!dut.u_sym.drop_excess) @(negedge clk);
    end else begin
      while (reads_this_buffer < 4) @(negedge clk);
      if (dut.u_sym.drop_excess) fail($sformatf("%s: extra cell already pushed", what));
    end
    if (dut.u_sym.sym_state_q != 4'd8) fail($sformatf("%s: readout not running", what));
    sync_slot_cancel[5] = 1'b1;
    fft_work_abort = 1'b1;
    fft_take = 1'b1;
    fft_work_valid = 1'b0;
    @(negedge clk);
    fft_work_abort = 1'b0;
    fft_take = 1'b0;
    drain_stream();
    sync_slot_cancel[5] = 1'b0;
    if (drop_end_seen - ends_before != (after_extra ? 0 : 1)) begin
      fail($sformatf("%s: %0d bank-use ends here, expected %0d", what, drop_end_seen - ends_before,
                     after_extra ? 0 : 1));
    end
    if (drops_seen != drops_before) fail($sformatf("%s: counted as a drop", what));
    if (slot_free_seen != frees_before) fail($sformatf("%s: slot released here", what));
  endtask

  // REFUSAL MEETS A SWAP
  // A symbol of one bank is refused for its pilot spacing while the swap
  // takes its buffer and shows a symbol of the other bank. With the swap's
  // abort in the cycle of the check, the symbol is dropped at the swap: it
  // ends with an abort beat, counts as a drop and reports no refusal. With
  // the abort a cycle later, the refusal stands and the swap finds nothing
  // left to drop. Either way its bank's use ends once, in its own bank.
  task automatic refused_meets_swap(input bit at_check);
    sym_cfg_t bad;
    sym_cfg_t other;
    sym_exp_t e;
    bit bank = $urandom_range(1, 0);
    int ends_before[2];
    int cfg_before;
    int drops_before;
    int t = 0;
    logic [DLN_DESC_W-1:0] desc = '0;
    logic [DLN_DESC_W-1:0] next_desc = '0;
    string what = at_check ? "refusal meets the swap's abort" : "refusal before the swap's abort";
    new_group(300);
    ready_percent = 100;
    bad = cfg;
    bad.dy = 0;
    bad.cells_data = $urandom_range(200, 1);
    bad.cells_p2 = $urandom_range(200, 1);
    other = cfg;
    other.cells_data = bad.cells_data + 1;
    other.cells_p2 = bad.cells_p2 + 1;
    if (bank) begin
      cfg_sym1 = pack_cfg(bad);
      cfg_sym0 = pack_cfg(other);
    end else begin
      cfg_sym0 = pack_cfg(bad);
      cfg_sym1 = pack_cfg(other);
    end
    desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd3;
    desc[DLN_DESC_BANK] = bank;
    desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W] = 3'd2;
    next_desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd4;
    next_desc[DLN_DESC_BANK] = !bank;
    next_desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W] = 3'd3;
    if (at_check) begin
      e.desc = desc;
      e.desc[DLN_DESC_REINIT] = reinit_next;
      reinit_next = 1'b0;
      e.aborted = 1'b1;
      e.complete_ok = 1'b0;
      e.taken = 1'b0;
      e.id = sym_id;
      e.cells_prog = bad.cells_data;
      exp_q.push_back(e);
    end
    sym_id++;
    ends_before = bank_ends;
    cfg_before = cfg_err_seen;
    drops_before = drops_expected;

    @(negedge clk);
    fft_work_desc = desc;
    fft_work_valid = 1'b1;
    while (dut.u_sym.sym_state_q != 4'd3 && t < 5000) begin
      @(negedge clk);
      t++;
    end
    if (t >= 5000) fail($sformatf("%s: the check never came", what));
    if (!at_check) @(negedge clk);
    fft_work_abort = 1'b1;
    fft_drop = 1'b1;
    fft_work_valid = 1'b0;
    fft_work_desc = next_desc;
    @(negedge clk);
    fft_work_abort = 1'b0;
    fft_drop = 1'b0;
    repeat (40) @(negedge clk);
    fft_work_desc = '0;
    drain_stream();
    if (bank_ends[bank] - ends_before[bank] != 1 || bank_ends[!bank] != ends_before[!bank]) begin
      fail($sformatf("%s: bank-use ends %0d in its bank %0d and %0d in the other, expected 1 and 0", what,
                     bank_ends[bank] - ends_before[bank], bank, bank_ends[!bank] - ends_before[!bank]));
    end
    if (cfg_err_seen - cfg_before != (at_check ? 0 : 1)) begin
      fail($sformatf("%s: %0d refusals reported, expected %0d", what, cfg_err_seen - cfg_before,
                     at_check ? 0 : 1));
    end
    if (drops_expected - drops_before != (at_check ? 1 : 0)) fail($sformatf("%s: no abort beat", what));
  endtask

  // ONE EXTRA CELL AT A SWAP
  // A data symbol is programmed with one data cell fewer than its carriers
  // hold, and the swap takes its buffer after its last data carrier and
  // before its last carrier. chest drops its newest data cell at an abort,
  // so fdi sees exactly the programmed count and then the abort beat, and
  // ends nothing. The symbol is a drop here: it counts its programmed cells
  // and its bank's use ends here, once.
  task automatic one_extra_cell_swap();
    sym_cfg_t c;
    beat_t beats[$];
    sym_exp_t e;
    int count;
    int ends_before[2];
    int t = 0;
    bit bank = $urandom_range(1, 0);
    logic [DLN_DESC_W-1:0] desc = '0;
    do begin
      new_group(400);
      c = cfg;
      cell_tag = $urandom();
      count = model_symbol(c, 1, 1'b0, cell_tag, beats);
    end while (count < 2);
    ready_percent = 100;
    c.cells_data = count - 1;
    c.cells_p2 = count;
    if (bank) begin
      cfg_sym1 = pack_cfg(c);
      cfg_sym0 = ~pack_cfg(c);
    end else begin
      cfg_sym0 = pack_cfg(c);
      cfg_sym1 = ~pack_cfg(c);
    end
    desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd1;
    desc[DLN_DESC_BANK] = bank;
    desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W] = 3'd4;
    foreach (beats[k]) begin
      beats[k].value = turn_model(beats[k].value, c.k0 + k, int'(desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W]),
                                  int'(desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]));
    end
    e.beats = beats;
    e.desc = desc;
    e.desc[DLN_DESC_REINIT] = reinit_next;
    reinit_next = 1'b0;
    e.aborted = 1'b1;
    e.complete_ok = 1'b0;
    e.taken = 1'b0;
    e.id = sym_id;
    e.cells_prog = c.cells_data;
    exp_q.push_back(e);
    sym_id++;
    ends_before = bank_ends;

    @(negedge clk);
    next_read_addr = c.k0;
    reads_this_buffer = 0;
    fft_work_desc = desc;
    fft_work_valid = 1'b1;
    while (dut.u_sym.sym_state_q != 4'd8) @(negedge clk);
    while (dut.u_sym.push_data_q != 16'(count) && t < 20000) begin
      @(negedge clk);
      t++;
    end
    if (dut.u_sym.drop_closed || t >= 20000) fail("one extra cell: last carrier already pushed");
    fft_work_abort = 1'b1;
    fft_drop = 1'b1;
    fft_work_valid = 1'b0;
    @(negedge clk);
    fft_work_abort = 1'b0;
    fft_drop = 1'b0;
    drain_stream();
    if (bank_ends[bank] - ends_before[bank] != 1 || bank_ends[!bank] != ends_before[!bank]) begin
      fail($sformatf("one extra cell: bank-use ends %0d in its bank and %0d in the other, expected 1 and 0",
                     bank_ends[bank] - ends_before[bank], bank_ends[!bank] - ends_before[!bank]));
    end
  endtask

  // new configuration group with its own tables
  task automatic new_group(input int c_max);
    drain_stream();
    tbl_traffic = 1'b0;
    wait (!tbl_busy);
    repeat (2) @(negedge clk);
    cfg = random_cfg(c_max);
    random_list(cfg.c, cfg.cp_len, cp_list);
    // one list in eight is a single run of consecutive carriers up to the edge
    if ((force_run || $urandom_range(7, 0) == 0) && cfg.c > 20) begin
      int run_start = $urandom_range(
          cfg.c - 2, (cfg.c > 2 * DLN_CP_MAX) ? cfg.c - DLN_CP_MAX : cfg.c / 2
      );
      cp_list.delete();
      for (int k = run_start; k < cfg.c - 1; k++) cp_list.push_back(k);
      cfg.cp_len = cp_list.size();
    end
    random_list(cfg.c, cfg.tr_len, tr_list);
    load_tables();
  endtask

  task automatic run_frame(input int symbols, input int np2, input int kind_mix);
    int l = 0;
    for (int n = 0; n < symbols; n++) begin
      int kind = K_NORMAL;
      if (kind_mix == K_MISMATCH && $urandom_range(2, 0) == 0) kind = K_MISMATCH;
      if (kind_mix == K_ABORT && $urandom_range(1, 0) == 0) kind = K_ABORT;
      if (kind_mix == K_DISCARD && $urandom_range(2, 0) == 0) kind = K_DISCARD;
      if (kind_mix == K_WARM) begin
        case ($urandom_range(3, 0))
          0: kind = K_WARM_ABORT;
          1: kind = K_WARM_MISMATCH;
          default: kind = K_WARM;
        endcase
      end
      run_symbol(l, (l < np2), kind);
      l = l + (($urandom_range(4, 0) == 0) ? 2 : 1);
    end
  endtask

  // SEARCH PASS-THROUGH
  task automatic search_window();
    int issued = 0;
    int expected_cp[$];
    logic [14:0] addr;
    sym_cfg_t c = cfg;
    drain_stream();
    @(negedge clk);
    tbl_traffic = 1'b1;
    trk_search_active = 1'b1;
    cfg_sym0 = pack_cfg(c);
    cfg_sym1 = pack_cfg(c);
    fft_work_desc = '0;
    fft_work_valid = 1'b1;
    for (int t = 0; t < 400; t++) begin
      @(negedge clk);
      trk_rd_en   = $urandom_range(1, 0);
      trk_rd_addr = $urandom();
      trk_cp_en   = (t % 2 == 0) && cp_list.size() > 0;
      trk_cp_addr = (cp_list.size() > 0) ? 11'($urandom_range(cp_list.size() - 1, 0)) : '0;
      expected_cp.push_back(trk_cp_en ? int'(trk_cp_addr) : -1);
      if (t >= 2 && expected_cp[t-2] >= 0) begin
        if (pmap_cp_data !== 16'(cp_table[expected_cp[t-2]])) begin
          fail($sformatf(
               "search table read %h, expected %h", pmap_cp_data, cp_table[expected_cp[t-2]]));
        end
        issued++;
      end
      if (pm_valid) fail("carrier stream while the search holds the buffer");
      if (pmap_work_done) fail("release while the search holds the buffer");
    end
    trk_rd_en = 1'b0;
    trk_cp_en = 1'b0;
    fft_work_valid = 1'b0;
    tbl_traffic = 1'b0;
    @(negedge clk);
    trk_search_active = 1'b0;
    repeat (5) @(negedge clk);
    if (cp_list.size() > 0 && issued < 100) fail("search window checked too few table reads");
  endtask

  // SOFTWARE RESET IN MID-STREAM
  task automatic reset_mid_stream(input bit hard);
    sym_cfg_t c = cfg;
    beat_t beats[$];
    int count;
    drain_stream();
    tbl_traffic = 1'b0;
    wait (!tbl_busy);
    cell_tag = $urandom();
    count = model_symbol(c, 3, 1'b0, cell_tag, beats);
    c.cells_data = count;
    cfg_sym0 = pack_cfg(c);
    @(negedge clk);
    next_read_addr = c.k0;
    fft_work_desc = '0;
    fft_work_desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd3;
    fft_work_valid = 1'b1;
    repeat ($urandom_range(c.c / 2, 5)) @(negedge clk);
    if (hard) begin
      // table contents survive the reset, and the port answers in the first cycle after it
      rst_n = 1'b0;
      fft_work_valid = 1'b0;
      #1;
      if (pm_valid || tbl_ack || fft_rd_en) fail("outputs active in reset");
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      seen_q.delete();
      tbl_req  = 1'b1;
      tbl_we   = 1'b0;
      tbl_addr = DLN_TBL_CP_BASE;
      do begin
        @(posedge clk);
        #1;
      end while (!tbl_ack);
      if (cp_list.size() > 0 && tbl_rdata != cp_table[0]) fail("CP entry lost across the reset");
      @(posedge clk);
      #1;
      tbl_req = 1'b0;
    end else begin
      // the buffer model clears at the same edge, so valid falls after it
      sw_rst = 1'b1;
      @(negedge clk);
      sw_rst = 1'b0;
      fft_work_valid = 1'b0;
      seen_q.delete();
    end
    @(negedge clk);
    if (pm_valid) fail("stream still valid after the reset");
    reinit_next = 1'b0;
  endtask

  // TABLE WRITE CUT BY RST_N
  // Tables are kept across rst_n. Firmware writes an entry past the list while a list read
  // (or the search's read) is taken and the write waits, and rst_n falls 2 ns before the edge.
  // The table port is driven as the control unit drives it, from flops that change at an edge.
  int cp_full[DLN_CP_MAX];
  int tr_full[DLN_TR_MAX];
  int cuts_checked = 0;

  task automatic fill_tables();
    int rdata;
    for (int i = 0; i < DLN_CP_MAX; i++) begin
      cp_full[i] = (i < cp_list.size()) ? cp_table[i] : $urandom_range(16'hFFFF, 0);
      tbl_access(1'b1, 1'b1, i, cp_full[i], rdata);
    end
    for (int i = 0; i < DLN_TR_MAX; i++) begin
      tr_full[i] = (i < tr_list.size()) ? tr_table[i] : $urandom_range(15'h7FFF, 0);
      tbl_access(1'b1, 1'b0, i, tr_full[i], rdata);
    end
  endtask

  task automatic check_tables(input bit is_cp, input int index, input int data, input string what);
    int rdata;
    for (int i = 0; i < DLN_CP_MAX; i++) begin
      tbl_access(1'b0, 1'b1, i, 0, rdata);
      if (is_cp && i == index && (rdata == data || rdata == cp_full[i])) cp_full[i] = rdata;
      else if (rdata != cp_full[i])
        fail($sformatf("%s: CP entry %0d read %h, expected %h", what, i, rdata, cp_full[i]));
    end
    for (int i = 0; i < DLN_TR_MAX; i++) begin
      tbl_access(1'b0, 1'b0, i, 0, rdata);
      if (!is_cp && i == index && (rdata == data || rdata == tr_full[i])) tr_full[i] = rdata;
      else if (rdata != tr_full[i])
        fail($sformatf("%s: TR entry %0d read %h, expected %h", what, i, rdata, tr_full[i]));
    end
  endtask

  // path 0: CP list read, 1: TR list read, 2: search read of the CP table
  task automatic table_write_cut(input int path);
    sym_cfg_t c;
    beat_t beats[$];
    string what = (path == 0) ? "CP list" : (path == 1) ? "TR list" : "search";
    bit is_cp = (path != 1);
    int index;
    int data;
    bit cut = 1'b0;
    do new_group(500); while (cfg.cp_len == 0 || cfg.tr_len == 0);
    c = cfg;
    c.tr_en = 1'b1;
    fill_tables();
    index = is_cp ? $urandom_range(DLN_CP_MAX - 1, c.cp_len) : $urandom_range(DLN_TR_MAX - 1, c.tr_len);
    data = is_cp ? $urandom_range(16'hFFFF, 0) : $urandom_range(15'h7FFF, 0);
    if (data == (is_cp ? cp_full[index] : tr_full[index])) data = data ^ 1;
    if (path == 2) begin
      @(negedge clk);
      trk_search_active = 1'b1;
    end else begin
      cell_tag = $urandom();
      c.cells_data = model_symbol(c, 3, 1'b0, cell_tag, beats);
    end
    cfg_sym0 = pack_cfg(c);
    @(negedge clk);
    next_read_addr = c.k0;
    fft_work_desc = '0;
    fft_work_desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W] = 12'd3;
    fft_work_valid = 1'b1;
    for (int t = 0; t < 5000 && !cut; t++) begin
      @(posedge clk);
      #1;
      if (path == 2) begin
        trk_cp_en   = 1'b1;
        trk_cp_addr = 11'($urandom_range(c.cp_len - 1, 0));
      end
      if ((path == 0 && dut.cp_list_req) || (path == 1 && dut.tr_list_req) || path == 2) begin
        tbl_busy  = 1'b1;
        tbl_req   = 1'b1;
        tbl_we    = 1'b1;
        tbl_addr  = 16'((is_cp ? DLN_TBL_CP_BASE : DLN_TBL_TR_BASE) + 4 * index);
        tbl_wdata = data;
        #1;
        cut = is_cp ? (dut.cp_path_read && !dut.tbl_cp_grant) : (dut.tr_list_grant && !dut.tbl_tr_grant);
        if (!cut) fail($sformatf("%s: the data-path read did not take the table before the write", what));
        #6 rst_n = 1'b0;
      end
    end
    if (!cut) fail($sformatf("%s: no data-path read of the table to meet", what));

    // the port falls at the edge, as the control unit's request does in reset
    @(posedge clk);
    #1;
    tbl_req = 1'b0;
    tbl_we = 1'b0;
    trk_cp_en = 1'b0;
    trk_search_active = 1'b0;
    fft_work_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seen_q.delete();
    tbl_busy = 1'b0;
    check_tables(is_cp, index, data, {what, " read met by a write cut by rst_n"});
    reinit_next = 1'b0;
    cuts_checked++;
  endtask

  // LATE READOUT
  // The stream stalls in mid-symbol while the next window fills. pmap must
  // flag the symbol once, at the first fill sample where six cycles per
  // sample left no longer cover two cycles per carrier left plus 1,024.
  task automatic late_readout(input int log2_size, input int stall_at);
    int n = 1 << log2_size;
    int expect_addr = -1;
    int flagged_addr = -1;
    int late_before;
    drain_stream();
    new_group(1200);
    while (cfg.c < 2 * stall_at) new_group(1200);
    tbl_traffic = 1'b0;
    ready_percent = 100;
    force_log2 = log2_size;
    stall_planned = 1'b1;
    late_before = late_seen;
    fork
      run_frame(1, 0, K_NORMAL);
      begin
        wait (reads_this_buffer >= stall_at);
        ready_percent = 0;
        repeat (60) @(negedge clk);
        for (int a = 0; a < n; a++) begin
          int k = reads_this_buffer;
          if (expect_addr < 0 && 6 * (n - 1 - a) < 2 * (cfg.c - k) + 1024) expect_addr = a;
          sync_fill_valid = 1'b1;
          sync_fill_addr  = 15'(a);
          @(negedge clk);
          sync_fill_valid = 1'b0;
          repeat (3) @(negedge clk);
          if (late_seen != late_before && flagged_addr < 0) flagged_addr = a;
          if (expect_addr >= 0 && a >= expect_addr + 2) break;
        end
        ready_percent = 100;
      end
    join
    force_log2 = -1;
    stall_planned = 1'b0;
    drain_stream();
    if (late_seen - late_before != 1 || flagged_addr != expect_addr ||
        late_sym_seen != 0) begin
      fail($sformatf("late readout at %0d points, %0d flags at fill %0d (symbol %0d), expected one at %0d",
                     n, late_seen - late_before, flagged_addr, late_sym_seen, expect_addr));
    end
    late_checks++;
  endtask

  int late_checks = 0;

  // FEWER CARRIERS THAN THE SYMBOL BEFORE
  // Each symbol after a longer one is checked with its own carriers read so
  // far, from its first check on. Every fill sample lies in the first 256 of
  // a 1K window, where 6 * (N - 1 - a) stays above 2 * C + 1024 for any C
  // used here, so no symbol may be found late.
  function automatic sym_cfg_t narrowed(input sym_cfg_t c, input int shrink);
    c.c   = c.c - shrink;
    c.k0  = c.k0 + shrink / 2;
    c.dp2 = 0;
    return c;
  endfunction

  // every symbol of the case must reach the stream, so each needs a data cell
  function automatic bit fewer_usable(input int shrink);
    beat_t beats[$];
    int full_cp[$] = cp_list;
    int full_tr[$] = tr_list;
    sym_cfg_t c = narrowed(cfg, shrink);
    bit usable;
    if (cfg.c < 2 * shrink + 40) return 1'b0;
    usable = model_symbol(cfg, 5, 1'b0, 0, beats) > 0 && model_symbol(cfg, 6, 1'b0, 0, beats) > 0;
    cp_list.delete();
    tr_list.delete();
    foreach (full_cp[i]) if (full_cp[i] < c.c - 1) cp_list.push_back(full_cp[i]);
    foreach (full_tr[i]) if (full_tr[i] < c.c - 1) tr_list.push_back(full_tr[i]);
    usable = usable && model_symbol(c, 0, 1'b1, 0, beats) > 0;
    cp_list = full_cp;
    tr_list = full_tr;
    return usable;
  endfunction

  task automatic fewer_carriers(input int shrink);
    sym_cfg_t full;
    int full_cp[$];
    int full_tr[$];
    int late_before;
    int streamed_before;
    bit running = 1'b1;
    drain_stream();
    do new_group(800); while (!fewer_usable(shrink));
    tbl_traffic = 1'b0;
    ready_percent = 100;
    force_log2 = 10;
    full = cfg;
    full_cp = cp_list;
    full_tr = tr_list;
    if (6 * (1023 - 255) < 2 * full.c + 1024) fail("fill addresses leave no margin for the carriers");
    late_before = late_seen;
    streamed_before = symbols_checked;
    fork
      begin
        run_symbol(5, 1'b0, K_NORMAL);

        // the band narrowed and kept centred, the lists cut below the new last carrier
        cfg = narrowed(full, shrink);
        cp_list.delete();
        tr_list.delete();
        foreach (full_cp[i]) if (full_cp[i] < cfg.c - 1) cp_list.push_back(full_cp[i]);
        foreach (full_tr[i]) if (full_tr[i] < cfg.c - 1) tr_list.push_back(full_tr[i]);
        cfg.cp_len = cp_list.size();
        cfg.tr_len = tr_list.size();
        run_symbol(0, 1'b1, K_NORMAL);

        // two carriers, both edge pilots, with one cell programmed
        cfg = full;
        cp_list = full_cp;
        tr_list = full_tr;
        run_symbol(6, 1'b0, K_NORMAL);
        cfg.c = 2;
        cp_list.delete();
        tr_list.delete();
        cfg.cp_len = 0;
        cfg.tr_len = 0;
        run_symbol(7, 1'b0, K_MISMATCH);
        drain_stream();
        running = 1'b0;
      end
      begin
        int a = 0;
        while (running) begin
          sync_fill_valid = 1'b1;
          sync_fill_addr  = 15'(a);
          a = (a + 1) % 256;
          @(negedge clk);
        end
        sync_fill_valid = 1'b0;
      end
    join
    cfg = full;
    cp_list = full_cp;
    tr_list = full_tr;
    force_log2 = -1;
    if (symbols_checked != streamed_before + 4) begin
      fail($sformatf("%0d of 4 symbols after a longer one streamed", symbols_checked - streamed_before));
    end
    if (late_seen != late_before) begin
      fail($sformatf("%0d late flags for symbols after a longer one, symbol %0d last", late_seen - late_before,
                     late_sym_seen));
    end
  endtask

  // MAIN
  initial begin
    int rdata;
    for (int i = 0; i < DLN_RD_LAT; i++) rd_pipe[i] = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // first access in the cycle after reset
    tbl_access(1'b1, 1'b1, 0, 32'h0000_8001, rdata);
    tbl_access(1'b0, 1'b1, 0, 0, rdata);
    if (rdata != 32'h8001) fail($sformatf("first table read %h", rdata));

    // directed: full ready, small carrier counts
    ready_percent = 100;
    for (int g = 0; g < 3; g++) begin
      new_group(300);
      tbl_traffic = (g != 0);
      run_frame(6, 2, K_NORMAL);
    end

    // random groups under backpressure and table load
    for (int g = 0; g < 8; g++) begin
      ready_percent = (g % 3 == 0) ? 100 : (g % 3 == 1) ? 50 : 15;
      new_group(1200);
      tbl_traffic = 1'b1;
      run_frame(
          5, $urandom_range(2, 0),
          (g % 4 == 1) ? K_MISMATCH : (g % 4 == 2) ? K_ABORT : (g % 4 == 3) ? K_DISCARD : K_NORMAL);
    end

    // count mismatch and abort each again, with backpressure
    ready_percent = 40;
    new_group(600);
    tbl_traffic = 1'b1;
    run_frame(6, 1, K_MISMATCH);
    new_group(600);
    tbl_traffic = 1'b1;
    run_frame(8, 1, K_ABORT);

    // symbols before the first output frame, read out whole or taken back
    ready_percent = 100;
    new_group(600);
    tbl_traffic = 1'b0;
    run_frame(6, 2, K_WARM);
    ready_percent = 40;
    new_group(600);
    tbl_traffic = 1'b1;
    run_frame(8, 1, K_WARM);

    // a consecutive CP run under back-to-back table traffic drains the look-ahead FIFO
    ready_percent = 100;
    force_run = 1'b1;
    tbl_gap_max = 0;
    for (int g = 0; g < 3; g++) begin
      new_group(1500);
      tbl_traffic = 1'b1;
      run_frame(3, 1, K_NORMAL);
    end
    force_run   = 1'b0;
    tbl_gap_max = 6;

    // abort while the stream is stalled: the abort beat waits, and the next buffer is
    // already valid when it goes out
    for (int n = 0; n < 3; n++) begin
      new_group(300);
      ready_percent = 0;
      force_abort_mode = 0;
      fork
        begin
          repeat (cfg.c + 400) @(negedge clk);
          ready_percent = 100;
        end
      join_none
      run_symbol(1, 1'b0, K_ABORT);
      run_symbol(2, 1'b0, K_NORMAL);
      force_abort_mode = -1;
      drain_stream();
    end

    stalled_takebacks();

    // configuration errors
    ready_percent = 100;
    new_group(400);
    begin
      sym_cfg_t keep;
      keep   = cfg;
      cfg.dx = 9;
      cfg.dy = 8;
      run_symbol(2, 1'b0, K_CFGERR);
      cfg = keep;
      cfg.dy = 0;
      run_symbol(2, 1'b0, K_CFGERR);
      cfg = keep;
      cfg.cp_len = DLN_CP_MAX + 1;
      run_symbol(2, 1'b0, K_CFGERR);
      cfg = keep;
      cfg.cells_data = DLN_CMAX + 1;
      run_symbol(2, 1'b0, K_CFGERR);
      cfg = keep;
      cfg.dx = 1;
      cfg.dy = 1;
      cfg.c = DLN_GRID_MAX + 3;
      run_symbol(2, 1'b0, K_CFGERR);
      // grid limit at its boundary: C / Dx + 1 equal to the store passes, one more fails
      cfg.dx = 2;
      cfg.dy = 3;
      cfg.k0 = 0;
      cfg.c  = 2 * DLN_GRID_MAX - 1;
      run_symbol(2, 1'b0, K_NORMAL);
      cfg.c = 2 * DLN_GRID_MAX;
      run_symbol(2, 1'b0, K_CFGERR);
      cfg = keep;
      run_symbol(2, 1'b0, K_NORMAL);
      // no active carriers, or no cell programmed for the symbol's kind: refused
      cfg.c = 0;
      run_symbol(3, 1'b0, K_CFGERR);
      run_symbol(4, 1'b1, K_CFGERR);
      cfg = keep;
      cfg.cells_data = 0;
      cfg.cells_p2 = 1;
      run_symbol(5, 1'b0, K_CFGERR);
      cfg.cells_data = 1;
      cfg.cells_p2 = 0;
      run_symbol(0, 1'b1, K_CFGERR);
      cfg = keep;
    end

    // an address outside both lists answers 0 and changes nothing
    begin
      int rdata;
      @(negedge clk);
      tbl_req  = 1'b1;
      tbl_we   = 1'b0;
      tbl_addr = 16'h6000;
      do begin
        @(posedge clk);
        #1;
      end while (!tbl_ack);
      if (tbl_rdata != 0) fail("read outside the lists returned data");
      @(posedge clk);
      #1;
      tbl_req = 1'b0;
      tbl_access(1'b0, 1'b1, 0, 0, rdata);
      if (cp_list.size() > 0 && rdata != cp_table[0]) fail("CP entry changed by a stray access");
    end

    // a new generator whose first symbol seen lies beyond the old state's index
    for (int g = 0; g < 6; g++) begin
      new_group(200);
      run_symbol(100 + 50 * g, 1'b0, K_NORMAL);
      run_symbol(101 + 50 * g, 1'b0, K_NORMAL);
    end

    // search pass-through, then normal symbols again
    new_group(500);
    search_window();
    tbl_traffic = 1'b1;
    run_frame(3, 1, K_NORMAL);

    // software reset in mid-symbol, then a clean symbol
    reset_mid_stream(1'b0);
    run_frame(2, 0, K_NORMAL);
    reset_mid_stream(1'b1);
    run_frame(2, 0, K_NORMAL);

    // table writes cut by rst_n while a list or search read is taken
    for (int path = 0; path < 3; path++) table_write_cut(path);
    if (cuts_checked != 3) fail("table writes cut by rst_n not checked");
    run_frame(2, 0, K_NORMAL);

    // readout turn at real sizes and offsets, 8K first with the first carrier at 688,
    // the offset changed from symbol to symbol
    begin
      automatic int sizes[3] = '{13, 10, 15};
      automatic int firsts[3] = '{688, 88, 2752};
      automatic int shifts[5] = '{0, 32, 48, 16, 8192};
      ready_percent = 100;
      for (int i = 0; i < 3; i++) begin
        new_group(1200);
        cfg.k0 = firsts[i];
        force_log2 = sizes[i];
        foreach (shifts[j]) begin
          force_shift = shifts[j];
          run_symbol(j + 1, 1'b0, K_NORMAL);
        end
      end
      force_log2  = -1;
      force_shift = -1;
    end

    drain_stream();
    tbl_traffic = 1'b0;
    repeat (20) @(negedge clk);

    // taken back with an extra data cell, before and after that cell
    extra_cell_takeback(1'b0);
    extra_cell_takeback(1'b1);

    // a refusal meets the swap, and a swap finds one extra data cell
    refused_meets_swap(1'b1);
    refused_meets_swap(1'b0);
    one_extra_cell_swap();

    // no readout is late without a fill, then two late readouts
    if (late_seen != 0) fail($sformatf("%0d late flags without a fill", late_seen));
    late_readout(10, 40);
    late_readout(11, 300);
    if (late_checks != 2) fail("late readout not checked");

    // a symbol with fewer carriers than the one before, and one with no data cell
    fewer_carriers(24);
    fewer_carriers(64);

    $display(
        "symbols %0d, beats %0d, aborts %0d, rate checks %0d, table accesses %0d (worst %0d cycles)",
        symbols_checked, beats_checked, aborts_checked, rate_checks, tbl_accesses, tbl_worst);
    $display("cells turned %0d, largest error %0d LSB", turn_checked, turn_err_max);
    $display("table writes cut by rst_n %0d, every entry read back after each", cuts_checked);
    if (symbols_checked < 40 || beats_checked < 5000 || aborts_checked < 2 || rate_checks < 6 ||
        turn_checked < 5000) begin
      fail("too little checked");
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
