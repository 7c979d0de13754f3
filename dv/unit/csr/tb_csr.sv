// Unit testbench of dln_csr against the register map of the specification
module tb_csr;

`ifdef DLN_TB_SMALL
  localparam int FFT_MAX_LOG2 = 13;
  localparam int CP_ENTRIES = 512;
  localparam int TR_ENTRIES = 256;
`else
  localparam int FFT_MAX_LOG2 = 15;
  localparam int CP_ENTRIES = 2048;
  localparam int TR_ENTRIES = 512;
`endif
  localparam int MAX_WAIT = 16;
  localparam int TABLE_DELAY_MAX = MAX_WAIT - 2;  // model delay plus request and ack cycles
  localparam int WATCHDOG_CYCLES = 400000;

  // REGISTER MAP OF THE SPECIFICATION
  // Addresses, reset values and writable fields as listed in the interface
  // specification's register map.
  typedef enum {
    RW,
    RO,
    W1C,
    RC
  } access_t;
  typedef struct {
    logic [15:0]     addr;
    access_t access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(logic [15:0] addr, access_t access, logic [31:0] reset,
                                  logic [31:0] mask);
    reg_t entry;
    entry.addr   = addr;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    regs.push_back(entry);
  endfunction

  function automatic void build_map();
    add_reg(16'h000, RO, 32'h444C_4E00 | FFT_MAX_LOG2, 32'h0);
    add_reg(16'h004, RW, 32'h0, 32'h0000_0001);
    add_reg(16'h008, W1C, 32'h0, 32'h0000_03FF);
    add_reg(16'h00C, RW, 32'h0, 32'h0000_03FF);
    add_reg(16'h010, RO, 32'h0, 32'h0);
    add_reg(16'h040, RW, 32'h0000_010B, 32'h0000_0F7F);  // INIT
    add_reg(16'h044, RW, 32'h0000_0020, 32'h07FF_07FF);  // GI01
    add_reg(16'h048, RW, 32'h0000_0020, 32'h07FF_07FF);
    add_reg(16'h04C, RW, 32'h0000_0020, 32'h07FF_07FF);
    add_reg(16'h050, RW, 32'h0000_0020, 32'h07FF_07FF);  // GI67
    add_reg(16'h054, RW, 32'h01E2_021E, 32'h07FF_07FF);  // PRE_LEN
    add_reg(16'h058, RW, 32'h0040_300A, 32'hFFFF_FF1F);  // PRE_THR
    add_reg(16'h05C, RW, 32'h0C50_2820, 32'h7DFF_7F3F);  // SIG
    add_reg(16'h060, RW, 32'h0, 32'hFFFF_FFFF);  // SIG_SCR
    add_reg(16'h064, RW, 32'h0, 32'hFFFF_FFFF);  // SIZE_MAP0
    add_reg(16'h068, RW, 32'h0, 32'hFFFF_FFFF);  // SIZE_MAP1
    add_reg(16'h06C, RW, 32'h0011_1111, 32'h00FF_FFFF);  // NP2
    add_reg(16'h070, RW, 32'h0000_0804, 32'hFFFF_FFFF);  // SYNC
    add_reg(16'h074, RW, 32'h0012_0040, 32'h00FF_FFFF);  // TRACK: one warm frame
    add_reg(16'h078, RW, 32'h3016_2200, 32'hFFFF_F33F);  // TRK: loops on at the recommended shifts
    add_reg(16'h07C, RW, 32'h0408_1801, 32'hFFFF_FF0F);  // MER_CTRL: 15 dB (2072) for 4 pairs, 2 averaged
    add_reg(16'h100, RW, 32'h0, 32'h013F_1F3F);  // PILOT
    add_reg(16'h104, RW, 32'h0, 32'h7FFF_7FFF);  // CARRIERS
    add_reg(16'h108, RW, 32'h0, 32'h0000_7FFF);  // SPOFF
    add_reg(16'h10C, RW, 32'h0, 32'h7FFF_7FFF);  // CELLS
    add_reg(16'h110, RW, 32'h0, 32'h03FF_0FFF);  // TABLES
    add_reg(16'h114, RW, 32'h0, 32'hFFFF_FFFF);  // PRBS
    add_reg(16'h118, RW, 32'h0, 32'hFFFF_FFFF);  // PN
    add_reg(16'h11C, RW, 32'h0, 32'h0000_1F1F);  // LFSR_LEN
    add_reg(16'h120, RW, 32'h0, 32'hFFFF_FFFF);  // BOOST01
    add_reg(16'h124, RW, 32'h0, 32'hFFFF_FFFF);  // BOOST23
    add_reg(16'h128, RW, 32'h0, 32'h0000_3F77);  // CHEST
    add_reg(16'h12C, RW, 32'h0, 32'h0000_001F);  // FDI
    add_reg(16'h130, RW, 32'h0, 32'h3FFF_3FFF);  // FDI_TAPS
    add_reg(16'h134, RW, 32'h0, 32'hFFFF_FFFF);  // PERM_E0
    add_reg(16'h138, RW, 32'h0, 32'h00FF_FFFF);  // PERM_E1
    add_reg(16'h13C, RW, 32'h0, 32'hFFFF_FFFF);  // PERM_O0
    add_reg(16'h140, RW, 32'h0, 32'h00FF_FFFF);  // PERM_O1
    add_reg(16'h200, RO, 32'hFFF0_0B00, 32'h0);  // STATE: IDLE, INIT's reset values, 4,095 symbols
    for (int a = 'h204; a <= 'h230; a += 4) add_reg(a[15:0], RO, 32'h0, 32'h0);
    for (int a = 'h240; a <= 'h268; a += 4) add_reg(a[15:0], RC, 32'h0, 32'h0);
  endfunction

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // a falling edge before the first clock puts every flop in reset
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  logic [15:0] paddr = '0;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready, pslverr, irq, sw_rst;
  logic [32*16-1:0] cfg_acq;
  logic [32*18-1:0] cfg_sym0, cfg_sym1;
  logic sync_adopt = 1'b0, sync_adopt_bank = 1'b0;
  logic sync_tag = 1'b0, sync_tag_bank = 1'b0, fft_tag = 1'b0, fft_tag_bank = 1'b0;
  logic fft_untag = 1'b0, pmap_drop_end = 1'b0, pmap_drop_bank = 1'b0, pmap_drop_held = 1'b0, fdi_end = 1'b0, fdi_end_bank = 1'b0;
  logic cfg_err_bank = 1'b0;
  logic [1:0] csr_bank_busy;
  logic sync_frame = 1'b0, sync_pre_miss = 1'b0, out_sym_end = 1'b0;
  logic tbl_pmap_req, tbl_pmap_we, tbl_sig_req, tbl_sig_we;
  logic [15:0] tbl_pmap_addr, tbl_sig_addr;
  logic [31:0] tbl_pmap_wdata, tbl_sig_wdata;
  logic tbl_pmap_ack, tbl_sig_ack;
  logic [31:0] tbl_pmap_rdata, tbl_sig_rdata;

  // unit events and status, driven by the test
  logic fe_ovf = 0, pre_busy_miss = 0, sig_done = 0, sig_strong = 0, sig_size_ok = 0;
  logic [31:0] sig_index = '0, pre_cap_frac = '0, gi_frac_word = '0, trk_freq_word = '0;
  logic [2:0] sig_s1 = '0;
  logic [3:0] sig_s2 = '0, sig_size_log2 = '0, gi_fft_log2 = '0;
  logic [6:0] sig_dist1 = '0, sig_int_offset = '0, trk_int_offset = '0;
  logic [8:0] sig_dist2 = '0;
  logic gi_frac_valid = 0, sync_lock = 0, sync_lock_lost = 0, trk_search_done = 0;
  logic trk_cp_no_pair = 0;
  logic [2:0] gi_guard_entry = '0, gi_known = '0, sync_state = '0;
  logic [14:0] gi_guard_len = '0;
  logic [11:0] gi_nsym = '0;
  logic [15:0] trk_phase_word = '0;
  logic [15:0] trk_mer = '0;
  logic trk_mer_valid = 0;
  logic [2:0] sync_lock_cause = '0;
  logic [23:0] trk_rate_word = '0;
  logic pmap_count_err = 0, pmap_cfg_err = 0, chest_cfg_err = 0, fdi_drop_sym = 0;
  logic fdi_count_err = 0, fdi_cfg_err = 0;
  logic [ 5:0] pmap_cfg_cause = '0;
  logic [15:0] fdi_drop_cells = '0;

  dln_csr #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .cfg_sym0       (cfg_sym0),
      .cfg_sym1       (cfg_sym1),
      .sync_adopt     (sync_adopt),
      .sync_adopt_bank(sync_adopt_bank),
      .sync_tag       (sync_tag),
      .sync_tag_bank  (sync_tag_bank),
      .fft_tag        (fft_tag),
      .fft_tag_bank   (fft_tag_bank),
      .fft_untag      (fft_untag),
      .pmap_drop_end  (pmap_drop_end),
      .pmap_drop_bank (pmap_drop_bank),
      .pmap_drop_held (pmap_drop_held),
      .fdi_end        (fdi_end),
      .fdi_end_bank   (fdi_end_bank),
      .cfg_err_bank   (cfg_err_bank),
      .csr_bank_busy  (csr_bank_busy),
      .tbl_pmap_req   (tbl_pmap_req),
      .tbl_pmap_we    (tbl_pmap_we),
      .tbl_pmap_addr  (tbl_pmap_addr),
      .tbl_pmap_wdata (tbl_pmap_wdata),
      .tbl_pmap_ack   (tbl_pmap_ack),
      .tbl_pmap_rdata (tbl_pmap_rdata),
      .tbl_sig_req    (tbl_sig_req),
      .tbl_sig_we     (tbl_sig_we),
      .tbl_sig_addr   (tbl_sig_addr),
      .tbl_sig_wdata  (tbl_sig_wdata),
      .tbl_sig_ack    (tbl_sig_ack),
      .tbl_sig_rdata  (tbl_sig_rdata),
      .fe_ovf         (fe_ovf),
      .sig_index      (sig_index),
      .pre_cap_frac   (pre_cap_frac),
      .pre_busy_miss  (pre_busy_miss),
      .sig_done       (sig_done),
      .sig_s1         (sig_s1),
      .sig_s2         (sig_s2),
      .sig_dist1      (sig_dist1),
      .sig_dist2      (sig_dist2),
      .sig_int_offset (sig_int_offset),
      .sig_size_log2  (sig_size_log2),
      .sig_strong     (sig_strong),
      .sig_size_ok    (sig_size_ok),
      .gi_frac_valid  (gi_frac_valid),
      .gi_frac_word   (gi_frac_word),
      .gi_fft_log2    (gi_fft_log2),
      .gi_guard_entry (gi_guard_entry),
      .gi_guard_len   (gi_guard_len),
      .gi_nsym        (gi_nsym),
      .gi_known       (gi_known),
      .sync_state     (sync_state),
      .sync_lock      (sync_lock),
      .sync_lock_lost (sync_lock_lost),
      .sync_frame     (sync_frame),
      .sync_pre_miss  (sync_pre_miss),
      .out_sym_end    (out_sym_end),
      .trk_freq_word  (trk_freq_word),
      .trk_phase_word (trk_phase_word),
      .trk_rate_word  (trk_rate_word),
      .trk_search_done(trk_search_done),
      .trk_cp_no_pair (trk_cp_no_pair),
      .trk_int_offset (trk_int_offset),
      .pmap_count_err (pmap_count_err),
      .pmap_cfg_err   (pmap_cfg_err),
      .pmap_cfg_cause (pmap_cfg_cause),
      .chest_cfg_err  (chest_cfg_err),
      .fdi_drop_sym   (fdi_drop_sym),
      .fdi_drop_cells (fdi_drop_cells),
      .fdi_count_err  (fdi_count_err),
      .fdi_cfg_err    (fdi_cfg_err),
      .trk_mer        (trk_mer),
      .trk_mer_valid  (trk_mer_valid),
      .sync_lock_cause(sync_lock_cause)
  );

  dln_apb_checker #(
      .MAX_WAIT(MAX_WAIT)
  ) u_apb_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .m_axis_tvalid(1'b0)
  );

  // CHECK BOOKKEEPING
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // TABLE-PORT MODEL
  // Each table answers after a random delay, so that an access stalls for
  // up to the bound of the specification.
  logic [31:0] pmap_mem[logic [15:0]];
  logic [31:0] sig_mem[logic [15:0]];
  int table_delay_max = 3;
  int pmap_requests = 0, sig_requests = 0;
  int pmap_wait = -1, sig_wait = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_pmap_ack   <= 1'b0;
      tbl_pmap_rdata <= '0;
      pmap_wait = -1;
    end else begin
      tbl_pmap_ack <= 1'b0;
      if (tbl_pmap_req && !tbl_pmap_ack) begin
        if (pmap_wait < 0) begin
          pmap_wait = $urandom_range(0, table_delay_max);
          pmap_requests++;
        end
        if (pmap_wait == 0) begin
          tbl_pmap_ack <= 1'b1;
          if (tbl_pmap_we) begin
            pmap_mem[tbl_pmap_addr] = tbl_pmap_wdata;
            tbl_pmap_rdata <= $urandom;
          end else begin
            tbl_pmap_rdata <= pmap_mem.exists(tbl_pmap_addr) ? pmap_mem[tbl_pmap_addr] :
                32'hDEAD_0000;
          end
        end
        pmap_wait--;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_sig_ack   <= 1'b0;
      tbl_sig_rdata <= '0;
      sig_wait = -1;
    end else begin
      tbl_sig_ack <= 1'b0;
      if (tbl_sig_req && !tbl_sig_ack) begin
        if (sig_wait < 0) begin
          sig_wait = $urandom_range(0, table_delay_max);
          sig_requests++;
        end
        if (sig_wait == 0) begin
          tbl_sig_ack <= 1'b1;
          if (tbl_sig_we) begin
            sig_mem[tbl_sig_addr] = tbl_sig_wdata;
            tbl_sig_rdata <= $urandom;
          end else begin
            tbl_sig_rdata <= sig_mem.exists(tbl_sig_addr) ? sig_mem[tbl_sig_addr] : 32'hDEAD_0000;
          end
        end
        sig_wait--;
      end
    end
  end

  // APB MASTER
  // Requests change at the falling edge. The response is sampled at the
  // rising edge that completes the access.
  int last_waits;

  task automatic apb_setup(input bit write, input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'h0;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
  endtask

  // finish an access whose setup phase is already on the bus
  task automatic apb_finish(output logic [31:0] rdata, output bit err);
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      last_waits++;
      if (last_waits > 64) begin
        check(0, $sformatf("APB access to %h never completed", paddr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    apb_setup(write, addr, data, strb);
    apb_finish(rdata, err);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output bit err);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    apb_write(addr, data, 4'hF, err);
    check(!err, $sformatf("write %h: unexpected pslverr", addr));
    check(last_waits == ((addr == 16'h004) ? 1 : 0) || addr >= 16'h2000, $sformatf(
          "write %h: %0d wait states", addr, last_waits));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    bit err;
    apb_read(addr, data, err);
    check(!err, $sformatf("%s: read %h gave pslverr", what, addr));
    check(data === expected, $sformatf("%s: read %h = %h, expected %h", what, addr, data, expected
          ));
  endtask

  // one-cycle pulse on a unit signal, placed in the access cycle of a
  // register transfer whose setup phase is on the bus
  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic pulse(ref logic sig);
    @(negedge clk);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  // RESET
  task automatic hw_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_reset_values();
    foreach (regs[i]) begin
      read_expect(regs[i].addr, regs[i].reset, "reset value");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] value, merged;
    logic [3:0] strb;
    bit err;
    foreach (regs[i]) begin
      if (regs[i].access != RW || regs[i].addr == 16'h004) continue;
      value = $urandom;
      write_ok(regs[i].addr, value);
      read_expect(regs[i].addr, value & regs[i].mask, "full write");
      strb   = 4'($urandom_range(0, 15));
      merged = $urandom;
      apb_write(regs[i].addr, merged, strb, err);
      check(!err, "strobed write gave pslverr");
      merged = ((value & ~strobe_mask(strb)) | (merged & strobe_mask(strb))) & regs[i].mask;
      read_expect(regs[i].addr, merged, $sformatf("pstrb %b", strb));
      write_ok(regs[i].addr, regs[i].reset);
      read_expect(regs[i].addr, regs[i].reset, "restore");
    end
    // read-only registers refuse writes and keep their value
    foreach (regs[i]) begin
      if (regs[i].access != RO) continue;
      apb_write(regs[i].addr, 32'hFFFF_FFFF, 4'hF, err);
      check(err, $sformatf("write to read-only %h without pslverr", regs[i].addr));
      check(last_waits == 0, "read-only write with wait states");
      read_expect(regs[i].addr, regs[i].reset, "read-only after write");
    end
  endtask

  task automatic test_errors();
    logic [15:0] bad[$];
    logic [31:0] data;
    bit err;
    int before_pmap, before_sig;
    bad = '{
        16'h0014,
        16'h003C,
        16'h00FC,
        16'h0144,
        16'h01FC,
        16'h0234,
        16'h023C,
        16'h026C,
        16'h1000,
        16'h1FFC,
        16'h4000 + 16'(4 * TR_ENTRIES),
        16'h4FFC,
        16'h5480,
        16'h57FC,
        16'h6000,
        16'hFFFC
    };
    if (CP_ENTRIES < 2048) bad.push_back(16'h2000 + 16'(4 * CP_ENTRIES));
    before_pmap = pmap_requests;
    before_sig  = sig_requests;
    foreach (bad[i]) begin
      apb_read(bad[i], data, err);
      check(err && data == 32'h0, $sformatf("read of %h: err %0d data %h", bad[i], err, data));
      check(last_waits == 0, $sformatf("error read of %h with wait states", bad[i]));
      apb_write(bad[i], 32'h1234_5678, 4'hF, err);
      check(err, $sformatf("write of %h without pslverr", bad[i]));
    end
    check(pmap_requests == before_pmap && sig_requests == before_sig,
          "a refused address reached a table port");
    // a refused write changes no register
    foreach (regs[i]) begin
      if (regs[i].access == RW) read_expect(regs[i].addr, regs[i].reset, "after refused writes");
    end
    // byte lanes 1 and 2 ignored on low fields, bits 1:0 of the address ignored
    apb_write(16'h0041, 32'h0000_0F7A, 4'hF, err);
    check(!err, "unaligned write refused");
    read_expect(16'h0040, 32'h0000_0F7A, "address bits 1:0 ignored");
    write_ok(16'h0040, 32'h0000_010B);
  endtask

  task automatic test_tables();
    logic [15:0] addr;
    logic [31:0] data, expected[logic [15:0]];
    bit err;
    int waits_max = 0;
    table_delay_max = TABLE_DELAY_MAX;
    for (int n = 0; n < 200; n++) begin
      case ($urandom_range(
          0, 3
      ))
        0: addr = 16'h2000 + 16'(4 * $urandom_range(0, CP_ENTRIES - 1));
        1: addr = 16'h4000 + 16'(4 * $urandom_range(0, TR_ENTRIES - 1));
        2: addr = 16'h5000 + 16'(4 * $urandom_range(0, 255));
        default: addr = 16'h5400 + 16'(4 * $urandom_range(0, 31));
      endcase
      if (!expected.exists(addr) || ($urandom_range(0, 1) == 1)) begin
        data = $urandom;
        apb_write(addr, data, 4'($urandom_range(0, 15)), err);
        check(!err, $sformatf("table write %h refused", addr));
        expected[addr] = data;
      end else begin
        apb_read(addr, data, err);
        check(!err && data == expected[addr], $sformatf(
              "table read %h = %h, expected %h", addr, data, expected[addr]));
      end
      if (last_waits > waits_max) waits_max = last_waits;
      check(last_waits >= 1 && last_waits <= MAX_WAIT, $sformatf(
            "table access with %0d waits", last_waits));
    end
    // whole entries are written whatever pstrb says
    foreach (expected[a]) begin
      if (a >= 16'h5000) check(sig_mem[a] == expected[a], $sformatf("sig table entry %h", a));
      else check(pmap_mem[a] == expected[a], $sformatf("pmap table entry %h", a));
    end
    check(waits_max >= MAX_WAIT - 1, $sformatf("longest table access only %0d waits", waits_max));
    table_delay_max = 3;
  endtask

  task automatic test_w1c_and_irq();
    bit err;
    write_ok(16'h008, 32'h3FF);
    read_expect(16'h008, 32'h0, "status clear");
    pulse(fe_ovf);
    pulse(pre_busy_miss);
    read_expect(16'h008, 32'h101, "IN_OVF and PRE_BUSY set");
    check(!irq, "irq with nothing enabled");
    write_ok(16'h00C, 32'h100);
    @(negedge clk);
    check(irq, "irq not raised for PRE_BUSY");
    // event in the cycle of the clearing write keeps the bit
    @(negedge clk);
    apb_setup(1'b1, 16'h008, 32'h101, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    pre_busy_miss = 1'b1;
    @(posedge clk);
    check(pready, "W1C write stalled");
    @(negedge clk);
    pre_busy_miss = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    read_expect(16'h008, 32'h100, "W1C against same-cycle event");
    check(irq, "irq dropped although PRE_BUSY stays set");
    // a strobe without lane 1 leaves PRE_BUSY
    apb_write(16'h008, 32'h100, 4'h1, err);
    read_expect(16'h008, 32'h100, "W1C with lane 1 off");
    write_ok(16'h008, 32'h100);
    read_expect(16'h008, 32'h0, "W1C clears");
    @(negedge clk);
    check(!irq, "irq left high");
    write_ok(16'h00C, 32'h0);
  endtask

  task automatic test_events_and_counters();
    write_ok(16'h008, 32'h3FF);
    for (int a = 'h240; a <= 'h268; a += 4) write_ok(a[15:0], 32'h0);
    // decode outcomes
    @(negedge clk);
    sig_done = 1;
    sig_strong = 1;
    sig_size_ok = 1;
    @(negedge clk);
    sig_size_ok = 0;
    @(negedge clk);
    sig_strong = 0;
    @(negedge clk);
    sig_done = 0;
    read_expect(16'h008, 32'h206, "DECODED, DECODE_ERR, WEAK");
    read_expect(16'h248, 32'd1, "CNT_WEAK");
    read_expect(16'h24C, 32'd1, "CNT_DECODE_ERR");
    write_ok(16'h008, 32'h3FF);
    // lock on the rising edge only
    @(negedge clk);
    sync_lock = 1;
    repeat (3) @(negedge clk);
    read_expect(16'h008, 32'h008, "LOCK");
    write_ok(16'h008, 32'h3FF);
    repeat (3) @(negedge clk);
    read_expect(16'h008, 32'h000, "LOCK set once per rise");
    sync_lock = 0;
    pulse(sync_lock_lost);
    read_expect(16'h008, 32'h010, "LOCK_LOST");
    read_expect(16'h25C, 32'd1, "CNT_LOCK_LOST");
    write_ok(16'h008, 32'h3FF);
    // one mismatched symbol is reported by both pmap and fdi and counted once
    @(negedge clk);
    pmap_count_err = 1;
    fdi_count_err  = 1;
    @(negedge clk);
    pmap_count_err = 0;
    @(negedge clk);
    fdi_count_err = 0;
    read_expect(16'h250, 32'd2, "CNT_MISMATCH");
    // drops count symbols and cells
    @(negedge clk);
    fdi_drop_sym   = 1;
    fdi_drop_cells = 16'd700;
    @(negedge clk);
    fdi_drop_cells = 16'd45;
    @(negedge clk);
    fdi_drop_sym   = 0;
    fdi_drop_cells = 16'd999;
    @(negedge clk);
    read_expect(16'h254, 32'd2, "CNT_DROP_SYM");
    read_expect(16'h258, 32'd745, "CNT_DROP_CELL");
    read_expect(16'h008, 32'h0C0, "MISMATCH and OUT_DROP");
    pulse(fe_ovf);
    read_expect(16'h240, 32'd1, "CNT_IN_OVF");
    pulse(pre_busy_miss);
    read_expect(16'h244, 32'd1, "CNT_PRE_BUSY");
    pulse(out_sym_end);
    pulse(out_sym_end);
    read_expect(16'h260, 32'd2, "CNT_SYM_OUT");
    pulse(sync_frame);
    read_expect(16'h264, 32'd1, "CNT_FRAMES");
    pulse(sync_pre_miss);
    pulse(sync_pre_miss);
    pulse(sync_pre_miss);
    read_expect(16'h268, 32'd3, "CNT_PRE_MISS");
    read_expect(16'h008, 32'h1C1, "no interrupt bit for the statistics counters");
    // clear against a same-cycle increment reads zero
    @(negedge clk);
    apb_setup(1'b1, 16'h240, 32'hFFFF_FFFF, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    fe_ovf  = 1'b1;
    @(posedge clk);
    @(negedge clk);
    fe_ovf  = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    read_expect(16'h240, 32'd0, "clear wins over increment");
    // saturation
    @(negedge clk);
    fdi_drop_sym   = 1;
    fdi_drop_cells = 16'hFFFF;
    repeat (65538) @(negedge clk);
    fdi_drop_sym = 0;
    read_expect(16'h258, 32'hFFFF_FFFF, "CNT_DROP_CELL saturates");
    pulse(fdi_drop_sym);
    read_expect(16'h258, 32'hFFFF_FFFF, "saturated counter holds");
    write_ok(16'h258, 32'h0);
    read_expect(16'h258, 32'h0, "counter clear");
    write_ok(16'h008, 32'h3FF);
  endtask

  task automatic test_cfg_err();
    @(negedge clk);
    pmap_cfg_err   = 1;
    pmap_cfg_cause = 6'b01_1001;
    @(negedge clk);
    pmap_cfg_err   = 0;
    pmap_cfg_cause = 6'b11_1111;
    chest_cfg_err  = 1;
    @(negedge clk);
    chest_cfg_err = 0;
    fdi_cfg_err   = 1;
    @(negedge clk);
    fdi_cfg_err = 0;
    read_expect(16'h010, 32'h3B, "CFG_ERR causes");
    read_expect(16'h008, 32'h020, "CFG_ERR interrupt");
    write_ok(16'h008, 32'h020);
    read_expect(16'h010, 32'h0, "CFG_ERR cleared with its status bit");
    read_expect(16'h008, 32'h0, "CFG_ERR status cleared");

    // a continual-pilot list that gives the search no pair, and no result
    trk_int_offset = 7'h12;
    pulse(trk_cp_no_pair);
    trk_int_offset = 7'h00;
    read_expect(16'h010, 32'h40, "CFG_ERR continual-pilot pairs");
    read_expect(16'h008, 32'h020, "CFG_ERR interrupt from the search");
    read_expect(16'h224, 32'h0, "TRK_OFFSET after a search with no pair");
    write_ok(16'h008, 32'h020);
    read_expect(16'h010, 32'h0, "CFG_ERR continual-pilot pairs cleared");
  endtask

  task automatic test_readback();
    logic [31:0] expected;
    logic [31:0] init;
    bit err;
    gi_nsym = 12'($urandom);
    gi_known = 3'b111;
    gi_guard_entry = 3'd6;
    gi_fft_log2 = 4'd13;
    sync_lock = 1;
    sync_state = 3'd6;
    gi_guard_len = 15'h5A5A;
    trk_freq_word = $urandom;
    trk_phase_word = 16'hBEEF;
    trk_rate_word = 24'h80_0001;
    @(negedge clk);
    // STATE shows IDLE with the controller's initial values while disabled,
    // gi's fields while enabled, and SEARCH for sync's IDLE while enabled
    write_ok(16'h004, 32'h0);
    apb_read(16'h040, init, err);
    expected = {12'hFFF, 2'b00, 3'b000, init[6:4], init[3:0], 3'b000, 1'b1, 1'b0, 3'd0};
    read_expect(16'h200, expected, "STATE while disabled");
    write_ok(16'h004, 32'h1);
    expected = {gi_nsym, 2'b00, 3'b111, 3'd6, 4'd13, 3'b000, 1'b1, 1'b0, 3'd6};
    read_expect(16'h200, expected, "STATE");
    // sync is IDLE only after a software reset, with the controller at its initial values
    sync_state = 3'd0;
    sync_lock = 0;
    gi_known = 3'b000;
    gi_nsym = 12'hFFF;
    gi_guard_entry = init[6:4];
    gi_fft_log2 = init[3:0];
    @(negedge clk);
    expected = {12'hFFF, 2'b00, 3'b000, init[6:4], init[3:0], 3'b000, 1'b0, 1'b0, 3'd1};
    read_expect(16'h200, expected, "STATE for sync IDLE while enabled");
    sync_state = 3'd6;
    sync_lock = 1;
    write_ok(16'h004, 32'h0);
    read_expect(16'h204, 32'h5A5A, "GUARD_LEN");
    read_expect(16'h208, trk_freq_word, "FREQ_WORD");
    read_expect(16'h20C, 32'hBEEF, "PHASE_WORD");
    read_expect(16'h210, 32'hFF80_0001, "RATE_WORD sign extension");
    sync_lock = 0;
    write_ok(16'h008, 32'h3FF);
    @(negedge clk);
    sig_s1 = 3'd5;
    sig_s2 = 4'd9;
    sig_dist1 = 7'd100;
    sig_dist2 = 9'd300;
    sig_int_offset = 7'h71;
    sig_size_log2 = 4'd12;
    sig_strong = 1;
    sig_size_ok = 1;
    sig_index = 32'h1234_5678;
    pre_cap_frac = 32'hCAFE_0001;
    sig_done = 1;
    @(negedge clk);
    sig_done = 0;
    sig_index = 32'h0;
    pre_cap_frac = 32'h0;
    sig_s1 = 0;
    sig_strong = 0;
    read_expect(16'h218, {7'd0, 9'd300, 1'b0, 7'd100, 4'd9, 1'b0, 3'd5}, "SIG_RESULT");
    read_expect(16'h21C, {10'd0, 1'b1, 1'b1, 4'd12, 9'd0, 7'h71}, "SIG_OFFSET");
    read_expect(16'h228, 32'h1234_5678, "PRE_INDEX");
    read_expect(16'h214, 32'hCAFE_0001, "PRE_FRAC");
    gi_frac_word = 32'h8765_4321;
    pulse(gi_frac_valid);
    gi_frac_word = 32'h0;
    read_expect(16'h220, 32'h8765_4321, "GI_FRAC");
    trk_int_offset = 7'h45;
    pulse(trk_search_done);
    trk_int_offset = 7'h00;
    read_expect(16'h224, 32'h45, "TRK_OFFSET");
    write_ok(16'h008, 32'h3FF);

    // MER and loss-of-lock cause
    trk_mer = 16'hA5C3;
    trk_mer_valid = 1;
    sync_lock_cause = 3'd4;
    @(negedge clk);
    read_expect(16'h22C, 32'h0001_A5C3, "MER with valid");
    read_expect(16'h230, 32'h4, "LOCK_CAUSE");
    trk_mer_valid = 0;
    sync_lock_cause = 3'd1;
    @(negedge clk);
    read_expect(16'h22C, 32'h0000_A5C3, "MER without valid");
    read_expect(16'h230, 32'h1, "LOCK_CAUSE timing miss");
    sync_lock_cause = 3'd5;
    @(negedge clk);
    read_expect(16'h230, 32'h5, "LOCK_CAUSE continual-pilot list");
    trk_mer = 16'h0;
    sync_lock_cause = 3'd0;
  endtask

  // shadow banks: live copy, adoption into the bank that sync names
  function automatic logic [31:0] bank_word(input logic [32*18-1:0] bank, input int w);
    return bank[32*w+:32];
  endfunction

  task automatic adopt_pulse(input logic bank);
    @(negedge clk);
    sync_adopt = 1'b1;
    sync_adopt_bank = bank;
    @(negedge clk);
    sync_adopt = 1'b0;
  endtask

  // one event of the symbol bookkeeping in one cycle
  task automatic use_event(ref logic strobe, ref logic bank_sel, input logic bank);
    @(negedge clk);
    strobe = 1'b1;
    bank_sel = bank;
    @(negedge clk);
    strobe = 1'b0;
  endtask

  // A bank is in use from the tag of a symbol to its end, counted per bank.
  task automatic test_banks_in_use();
    check(csr_bank_busy == 2'b00, "bank in use with no symbol tagged");
    use_event(sync_tag, sync_tag_bank, 1'b0);
    check(csr_bank_busy == 2'b01, "a tag at fill did not mark bank 0");
    use_event(fft_tag, fft_tag_bank, 1'b1);
    check(csr_bank_busy == 2'b11, "a released held symbol did not mark bank 1");
    use_event(sync_tag, sync_tag_bank, 1'b0);
    use_event(fdi_end, fdi_end_bank, 1'b0);
    check(csr_bank_busy == 2'b11, "bank 0 free with one of two symbols left");
    use_event(pmap_drop_end, pmap_drop_bank, 1'b0);
    check(csr_bank_busy == 2'b10, "bank 0 in use after both symbols ended");
    // a held symbol that pmap drops was never tagged
    pmap_drop_held = 1'b1;
    use_event(pmap_drop_end, pmap_drop_bank, 1'b1);
    pmap_drop_held = 1'b0;
    check(csr_bank_busy == 2'b10, "a dropped held symbol ended a tagged one");
    // a configuration error ends the symbol of the bank it names
    cfg_err_bank = 1'b1;
    pulse(pmap_cfg_err);
    check(csr_bank_busy == 2'b00, "bank 1 in use after its symbol was refused");
    // a tag and two ends of different banks in one cycle
    use_event(sync_tag, sync_tag_bank, 1'b1);
    use_event(sync_tag, sync_tag_bank, 1'b0);
    @(negedge clk);
    sync_tag = 1'b1;
    sync_tag_bank = 1'b1;
    fdi_end = 1'b1;
    fdi_end_bank = 1'b1;
    pmap_drop_end = 1'b1;
    pmap_drop_bank = 1'b0;
    @(negedge clk);
    sync_tag = 1'b0;
    fdi_end = 1'b0;
    pmap_drop_end = 1'b0;
    check(csr_bank_busy == 2'b10, "events of one cycle miscounted");
    use_event(fdi_end, fdi_end_bank, 1'b1);
    check(csr_bank_busy == 2'b00, "bank 1 in use after its last symbol ended");
    // a tagged symbol that fft makes unread ends its bank's use, once
    use_event(sync_tag, sync_tag_bank, 1'b1);
    use_event(sync_tag, sync_tag_bank, 1'b1);
    use_event(fft_untag, fft_tag_bank, 1'b1);
    check(csr_bank_busy == 2'b10, "bank 1 free with one of two symbols left after an untag");
    use_event(fft_untag, fft_tag_bank, 1'b1);
    check(csr_bank_busy == 2'b00, "bank 1 in use after its symbols were made unread");
    // a software reset forgets every symbol in flight
    use_event(sync_tag, sync_tag_bank, 1'b0);
    write_ok(16'h004, 32'h3);
    check(csr_bank_busy == 2'b00, "bank in use after a software reset");
    write_ok(16'h008, 32'h3FF);
  endtask

  task automatic test_banks();
    logic [31:0] live[17], old0[17], old1[17];
    // adoptions come from sync, which runs only while enabled
    write_ok(16'h004, 32'h1);
    for (int w = 0; w < 17; w++) begin
      live[w] = $urandom & regs_mask(16'h100 + 16'(4 * w));
      write_ok(16'h100 + 16'(4 * w), live[w]);
    end
    for (int w = 0; w < 17; w++)
      check(bank_word(cfg_sym0, w) == 0 && bank_word(cfg_sym1, w) == 0,
            "bank filled before any adoption");
    adopt_pulse(1'b1);
    for (int w = 0; w < 17; w++) begin
      check(bank_word(cfg_sym1, w) == live[w], $sformatf("adoption into bank 1, word %0d", w));
      check(bank_word(cfg_sym0, w) == 0, $sformatf("adoption into bank 1 touched bank 0 word %0d", w));
      old1[w] = live[w];
    end
    check(bank_word(cfg_sym1, 17) == 0, "spare word of bank 1");
    // a write in the cycle of the adoption reaches the next adoption only
    @(negedge clk);
    apb_setup(1'b1, 16'h10C, 32'h1234_5678, 4'hF);
    @(negedge clk);
    penable    = 1'b1;
    sync_adopt = 1'b1;
    sync_adopt_bank = 1'b0;
    @(posedge clk);
    check(pready, "register write stalled");
    @(negedge clk);
    sync_adopt = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    for (int w = 0; w < 17; w++) begin
      check(bank_word(cfg_sym0, w) == live[w], $sformatf("adoption into bank 0, word %0d", w));
      check(bank_word(cfg_sym1, w) == old1[w], $sformatf(
            "adoption into bank 0 touched bank 1 word %0d", w));
      old0[w] = live[w];
    end
    live[3] = 32'h1234_5678 & 32'h7FFF_7FFF;
    read_expect(16'h10C, live[3], "live copy after same-cycle write");
    // the same bank twice: adoptions need not alternate
    adopt_pulse(1'b0);
    check(bank_word(cfg_sym0, 3) == live[3], "next adoption carries the same-cycle write");
    check(bank_word(cfg_sym1, 3) == old1[3], "adoption into bank 0 touched bank 1");
    // a software reset leaves the banks alone
    write_ok(16'h004, 32'h3);
    check(bank_word(cfg_sym0, 3) == live[3] && bank_word(cfg_sym1, 3) == old1[3],
          "software reset changed a bank");
    write_ok(16'h110, 32'h0000_0ABC);
    adopt_pulse(1'b1);
    check(bank_word(cfg_sym1, 4) == 32'h0000_0ABC, "adoption into bank 1 after software reset");
    check(bank_word(cfg_sym0, 4) == old0[4], "adoption after software reset touched bank 0");
    test_banks_in_use();
    // acquisition words reach cfg_acq
    for (int w = 0; w < 16; w++) begin
      check(cfg_acq[32*w+:32] == regs_reset(16'h040 + 16'(4 * w)), $sformatf("cfg_acq word %0d", w
            ));
    end
  endtask

  function automatic logic [31:0] regs_mask(input logic [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return regs[i].mask;
    return 32'h0;
  endfunction

  function automatic logic [31:0] regs_reset(input logic [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return regs[i].reset;
    return 32'h0;
  endfunction

  // CTRL WRITES
  // Every CTRL write completes with one wait state. sw_rst comes from csr's
  // flops and acts in that wait cycle, so the stub units below clear at its
  // end, and an access that starts after pready reads the state after the reset.
  logic [2:0] state_seen[$];  // sw_rst, pready and penable at each edge of a traced write
  bit trace_ctrl = 0;
  bit units_follow = 0;

  always @(posedge clk) begin
    if (trace_ctrl) state_seen.push_back({sw_rst, pready, penable});
    if (units_follow && sw_rst) begin
      sync_state     <= 3'd0;
      sync_lock      <= 1'b0;
      gi_known       <= 3'b000;
      gi_nsym        <= 12'hFFF;
      gi_fft_log2    <= 4'd11;
      gi_guard_entry <= 3'd0;
    end
  end

  // the stub units in TRACK at 8K, guard entry 2, 20 symbols a frame
  task automatic units_tracking();
    @(negedge clk);
    sync_state     = 3'd6;
    sync_lock      = 1'b1;
    gi_known       = 3'b111;
    gi_nsym        = 12'd20;
    gi_fft_log2    = 4'd13;
    gi_guard_entry = 3'd2;
    repeat (2) @(negedge clk);
  endtask

  // STATE ACROSS THE END OF TRACKING
  // The stub units move as sync and the controller do. At a loss of lock sync shows GUARD a cycle
  // before the controller drops its guard and count; at a strong decode of another size in TRACK the
  // controller takes the size a cycle before sync leaves TRACK. Every STATE read must give the whole
  // word of TRACK or that of GUARD after the controller's reset rules (INIT's guard entry, 4,095
  // symbols, the size kept or the new one). The reads fall on every cycle around the change across
  // the offsets.
  task automatic state_across_loss(input bit size_first, input int offset);
    logic [31:0] init, data, tracking_word, guard_word;
    logic [ 3:0] new_log2;
    bit err, seen_guard;
    string what;
    what = size_first ? "size change in TRACK" : "loss of lock";
    apb_read(16'h040, init, err);
    units_tracking();
    new_log2 = size_first ? 4'd12 : 4'd13;
    tracking_word = {12'd20, 2'b00, 3'b111, 3'd2, 4'd13, 3'b000, 1'b1, 1'b0, 3'd6};
    guard_word = {12'hFFF, 2'b00, 3'b001, init[6:4], new_log2, 3'b000, 1'b0, 1'b0, 3'd2};
    read_expect(16'h200, tracking_word, $sformatf("%s, offset %0d: STATE in TRACK", what, offset));
    seen_guard = 0;
    fork
      begin
        repeat (offset) @(negedge clk);
        @(negedge clk);
        if (size_first) begin
          gi_fft_log2    = new_log2;
          gi_known       = 3'b001;
          gi_guard_entry = init[6:4];
          gi_nsym        = 12'hFFF;
          @(negedge clk);
          sync_state     = 3'd2;
          sync_lock      = 1'b0;
          sync_lock_lost = 1'b1;
          @(negedge clk);
          sync_lock_lost = 1'b0;
        end else begin
          sync_state     = 3'd2;
          sync_lock      = 1'b0;
          sync_lock_lost = 1'b1;
          @(negedge clk);
          sync_lock_lost = 1'b0;
          @(negedge clk);
          gi_known       = 3'b001;
          gi_guard_entry = init[6:4];
          gi_nsym        = 12'hFFF;
        end
      end
      repeat (4) begin
        apb_read(16'h200, data, err);
        check(!err && (data === tracking_word || data === guard_word) && !(seen_guard && data === tracking_word),
              $sformatf("%s, offset %0d: STATE read %h, expected %h, then %h", what, offset, data, tracking_word,
                        guard_word));
        if (data === guard_word) seen_guard = 1;
      end
    join
    read_expect(16'h200, guard_word, $sformatf("%s, offset %0d: STATE in GUARD", what, offset));
  endtask

  task automatic test_state_across_loss();
    write_ok(16'h004, 32'h1);
    for (int offset = 0; offset < 4; offset++) begin
      state_across_loss(1'b0, offset);
      state_across_loss(1'b1, offset);
    end
    write_ok(16'h004, 32'h0);
    write_ok(16'h008, 32'h3FF);
    write_ok(16'h25C, 32'h0);
    sync_state     = 3'd0;
    sync_lock      = 1'b0;
    gi_known       = 3'b000;
    gi_nsym        = '0;
    gi_fft_log2    = '0;
    gi_guard_entry = '0;
  endtask

  // a CTRL write whose next transfer reads STATE in the cycle after its pready;
  // sw_rst expected at the setup, wait and completing edges
  task automatic ctrl_write_then_state(input logic [31:0] value, input logic [3:0] strb, input logic [2:0] reset_at,
                                       input logic [31:0] state_expected, input string what);
    logic [31:0] data;
    bit err;
    state_seen.delete();
    @(negedge clk);
    trace_ctrl = 1;
    apb_setup(1'b1, 16'h004, value, strb);
    apb_finish(data, err);
    trace_ctrl = 0;
    check(!err, $sformatf("%s: CTRL write refused", what));
    check(last_waits == 1, $sformatf("%s: CTRL write with %0d wait states", what, last_waits));
    check(state_seen.size() == 3, $sformatf("%s: %0d edges traced", what, state_seen.size()));
    if (state_seen.size() == 3) begin
      check(state_seen[0][1:0] == 2'b00 && state_seen[1][1:0] == 2'b01 && state_seen[2][1:0] == 2'b11,
            $sformatf("%s: pready and penable %b %b %b", what, state_seen[0][1:0], state_seen[1][1:0],
                      state_seen[2][1:0]));
      check({state_seen[0][2], state_seen[1][2], state_seen[2][2]} == reset_at, $sformatf(
            "%s: sw_rst %b at the setup, wait and completing edges, expected %b", what,
            {state_seen[0][2], state_seen[1][2], state_seen[2][2]}, reset_at));
    end
    apb_setup(1'b0, 16'h200, 32'h0, 4'h0);
    apb_finish(data, err);
    check(!err && last_waits == 0, $sformatf("%s: STATE read after the write refused or stalled", what));
    check(data === state_expected, $sformatf("%s: STATE read in the cycle after pready = %h, expected %h", what,
                                             data, state_expected));
  endtask

  // software reset: sw_rst for the wait cycle alone, registers kept; clearing
  // ENABLE: sw_rst from the wait cycle on; setting it: sw_rst low from the
  // wait cycle on
  task automatic test_soft_reset();
    int high_cycles;
    logic [31:0] data;
    bit err;
    write_ok(16'h004, 32'h1);
    @(negedge clk);
    check(!sw_rst, "sw_rst high while enabled");
    write_ok(16'h05C, 32'h0012_3456);
    pulse(fe_ovf);
    units_follow = 1;

    // STATE after the reset: SEARCH, nothing known, INIT's size and guard, 4,095 symbols
    units_tracking();
    check(sw_rst == 1'b0, "sw_rst high before the software reset");
    ctrl_write_then_state(32'h3, 4'h1, 3'b010, 32'hFFF0_0B01, "SOFT_RESET");
    high_cycles = 0;
    repeat (8) begin
      @(posedge clk);
      if (sw_rst) high_cycles++;
    end
    check(high_cycles == 0, $sformatf("sw_rst high %0d cycles after the software reset", high_cycles));
    read_expect(16'h004, 32'h1, "CTRL after software reset");
    // IN_OVF from the pulse and LOCK from the stub's rise into TRACK
    read_expect(16'h008, 32'h9, "status kept across software reset");
    read_expect(16'h240, 32'h1, "counter kept across software reset");
    read_expect(16'h05C, 32'h0012_3456 & 32'h7DFF_7F3F, "register kept across software reset");

    // a SOFT_RESET write without byte 0 does nothing
    units_tracking();
    ctrl_write_then_state(32'h3, 4'hE, 3'b000, 32'h0143_AD16, "SOFT_RESET without its byte");

    // ENABLE cleared: STATE IDLE from the access after pready, sw_rst held
    units_tracking();
    ctrl_write_then_state(32'h0, 4'hF, 3'b011, 32'hFFF0_0B00, "ENABLE cleared");
    repeat (4) @(negedge clk);
    check(sw_rst, "sw_rst low while disabled");
    read_expect(16'h004, 32'h0, "CTRL after ENABLE cleared");

    // ENABLE set: the data path leaves reset in the wait cycle
    ctrl_write_then_state(32'h1, 4'h1, 3'b100, 32'hFFF0_0B01, "ENABLE set");
    check(!sw_rst, "sw_rst high after ENABLE set");

    // ENABLE cleared together with SOFT_RESET
    ctrl_write_then_state(32'h2, 4'h1, 3'b011, 32'hFFF0_0B00, "ENABLE cleared with SOFT_RESET");
    units_follow = 0;
    @(negedge clk);
    check(sw_rst, "sw_rst low while disabled");
    write_ok(16'h008, 32'h3FF);
    write_ok(16'h240, 32'h0);
    write_ok(16'h05C, 32'h0C50_2820);
    sync_state = 3'd0;
    gi_known = 3'b000;
    gi_nsym = '0;
    gi_fft_log2 = '0;
    gi_guard_entry = '0;
  endtask

  // hardware reset in mid-traffic: during a stalled table access, then an
  // access in the first cycle after release
  task automatic test_hw_reset();
    logic [31:0] data;
    bit err;
    bit quiet;
    write_ok(16'h00C, 32'h3FF);
    write_ok(16'h070, 32'hABCD_0000);
    pulse(fe_ovf);
    check(irq, "irq before reset");
    table_delay_max = TABLE_DELAY_MAX;
    @(negedge clk);
    apb_setup(1'b0, 16'h2010, 32'h0, 4'h0);
    @(negedge clk);
    penable = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    quiet = 1;
    repeat (4) begin
      @(posedge clk);
      #1;
      if (pready || pslverr || irq || tbl_pmap_req) quiet = 0;
    end
    check(quiet, "outputs active during reset");
    // the units behind the status inputs are in reset as well
    gi_nsym = '0;
    gi_known = '0;
    gi_guard_entry = '0;
    gi_fft_log2 = '0;
    gi_guard_len = '0;
    sync_state = '0;
    trk_freq_word = '0;
    trk_phase_word = '0;
    trk_rate_word = '0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    table_delay_max = 3;
    // release, then a setup phase in the next cycle, the first one the
    // specification allows
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    apb_setup(1'b0, 16'h070, 32'h0, 4'h0);
    apb_finish(data, err);
    check(!err && data == 32'h0000_0804, $sformatf("first access after reset: %h", data));
    check(last_waits == 0, "first access after reset stalled");
    test_reset_values();
    // table access right after a second reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    apb_setup(1'b1, 16'h5404, 32'h5555_AAAA, 4'hF);
    apb_finish(data, err);
    check(!err && sig_mem[16'h5404] == 32'h5555_AAAA, "table write in the first cycle after reset");
  endtask

  // RANDOM TRAFFIC AGAINST A CYCLE MODEL
  // Unit events arrive at random while random transfers run. The model of the
  // status, enable, configuration-error and counter registers follows the
  // specification cycle by cycle, and a read may return the value at either
  // edge of its transfer.
  bit random_phase = 0;
  logic [9:0] model_status, model_enable;
  logic [5:0] model_cfg_err;
  logic [31:0] model_count[11];
  logic model_lock_q;
  logic [31:0] value_at_setup;
  bit setup_seen;

  function automatic bit modelled(input logic [15:0] word);
    return word == 16'h008 || word == 16'h00C || word == 16'h010 ||
        (word >= 16'h240 && word <= 16'h268);
  endfunction

  function automatic logic [31:0] model_value(input logic [15:0] word);
    if (word == 16'h008) return {22'h0, model_status};
    if (word == 16'h00C) return {22'h0, model_enable};
    if (word == 16'h010) return {26'h0, model_cfg_err};
    if (word >= 16'h240 && word <= 16'h268) return model_count[4'((word-16'h240)>>2)];
    return 32'h0;
  endfunction

  function automatic logic [31:0] saturate(input logic [31:0] count, input int increment);
    longint sum;
    sum = longint'(count) + increment;
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  always @(posedge clk) begin
    logic [15:0] word;
    logic [9:0] events, clear;
    logic [5:0] causes;
    bit commit;
    if (random_phase) begin
      word   = {paddr[15:2], 2'b00};
      commit = psel && penable && pready && pwrite && !pslverr;
      if (psel && !penable) begin
        value_at_setup = model_value(word);
        setup_seen = 1;
      end
      if (psel && penable && pready && !pwrite && !pslverr && setup_seen && modelled(word)) begin
        check(prdata == value_at_setup || prdata == model_value(word), $sformatf(
              "random read %h = %h, model %h or %h", word, prdata, value_at_setup, model_value(word)
              ));
      end
      events = {
        sig_done && !sig_strong,
        pre_busy_miss,
        fdi_drop_sym,
        pmap_count_err || fdi_count_err,
        pmap_cfg_err || chest_cfg_err || fdi_cfg_err,
        sync_lock_lost,
        sync_lock && !model_lock_q,
        sig_done && sig_strong && !sig_size_ok,
        sig_done && sig_strong && sig_size_ok,
        fe_ovf
      };
      causes = (pmap_cfg_err ? pmap_cfg_cause : 6'h0) | (chest_cfg_err ? 6'h02 : 6'h0) |
          (fdi_cfg_err ? 6'h20 : 6'h0);
      clear = (commit && word == 16'h008) ? (pwdata[9:0] & strobe_mask(pstrb) [9:0]) : 10'h0;
      model_status = (model_status & ~clear) | events;
      model_cfg_err = (model_cfg_err & ~{6{clear[5]}}) | causes;
      if (commit && word == 16'h00C) begin
        model_enable = (model_enable & ~strobe_mask(pstrb) [9:0]) |
            (pwdata[9:0] & strobe_mask(pstrb) [9:0]);
      end
      model_count[0] = saturate(model_count[0], fe_ovf);
      model_count[1] = saturate(model_count[1], pre_busy_miss);
      model_count[2] = saturate(model_count[2], sig_done && !sig_strong);
      model_count[3] = saturate(model_count[3], sig_done && sig_strong && !sig_size_ok);
      model_count[4] = saturate(model_count[4], int'(fdi_count_err));
      model_count[5] = saturate(model_count[5], fdi_drop_sym);
      model_count[6] = saturate(model_count[6], fdi_drop_sym ? int'(fdi_drop_cells) : 0);
      model_count[7] = saturate(model_count[7], sync_lock_lost);
      model_count[8] = saturate(model_count[8], out_sym_end);
      model_count[9] = saturate(model_count[9], sync_frame);
      model_count[10] = saturate(model_count[10], sync_pre_miss);
      if (commit && word >= 16'h240 && word <= 16'h268) model_count[4'((word-16'h240)>>2)] = 32'h0;
      model_lock_q = sync_lock;
    end
  end

  // irq follows the registers after every edge
  always @(negedge clk) begin
    if (random_phase && rst_n) begin
      check(irq == |(model_status & model_enable), $sformatf(
            "irq %0d, model status %h enable %h", irq, model_status, model_enable));
    end
  end

  // random unit events, each rare enough to leave bits cleared for a while
  always @(negedge clk) begin
    if (random_phase) begin
      fe_ovf        = ($urandom_range(0, 19) == 0);
      pre_busy_miss = ($urandom_range(0, 29) == 0);
      sig_done      = ($urandom_range(0, 24) == 0);
      sig_strong    = $urandom_range(0, 1);
      sig_size_ok   = $urandom_range(0, 1);
      if ($urandom_range(0, 49) == 0) sync_lock = !sync_lock;
      sync_lock_lost = ($urandom_range(0, 39) == 0);
      pmap_count_err = ($urandom_range(0, 29) == 0);
      fdi_count_err  = ($urandom_range(0, 29) == 0);
      fdi_drop_sym   = ($urandom_range(0, 29) == 0);
      fdi_drop_cells = 16'($urandom);
      pmap_cfg_err   = ($urandom_range(0, 59) == 0);
      pmap_cfg_cause = 6'($urandom);
      chest_cfg_err  = ($urandom_range(0, 59) == 0);
      fdi_cfg_err    = ($urandom_range(0, 59) == 0);
    end
  end

  task automatic test_random_traffic();
    logic [15:0] word;
    logic [31:0] data;
    bit err, write;
    int kind;
    // start the model from the registers as they are
    for (int i = 0; i < 8; i++) write_ok(16'h240 + 16'(4 * i), 32'h0);
    write_ok(16'h008, 32'h3FF);
    write_ok(16'h00C, 32'h0);
    @(negedge clk);
    model_status  = 10'h0;
    model_enable  = 10'h0;
    model_cfg_err = 6'h0;
    foreach (model_count[i]) model_count[i] = 32'h0;
    model_lock_q  = sync_lock;
    setup_seen    = 0;
    table_delay_max = TABLE_DELAY_MAX;
    random_phase  = 1;
    for (int n = 0; n < 3000; n++) begin
      kind  = $urandom_range(0, 10);
      write = $urandom_range(0, 1);
      case (kind)
        0, 1: word = 16'h008;
        2: word = 16'h00C;
        3: word = 16'h010;
        4, 5, 6: word = 16'h240 + 16'(4 * $urandom_range(0, 7));
        7: word = 16'h2000 + 16'(4 * $urandom_range(0, CP_ENTRIES - 1));
        8: word = 16'h5000 + 16'(4 * $urandom_range(0, 255));
        9: word = 16'h0200 + 16'(4 * $urandom_range(0, 10));
        default: word = 16'h004;
      endcase
      // a write to IRQ_STATUS mostly clears few bits
      data = (word == 16'h008) ?
          (32'h1 << $urandom_range(0, 9)) | ($urandom & 32'h3FF & {32{n[0]}}) : $urandom;
      // a CTRL write leaves the stub units disabled, as the rest of the traffic expects
      if (word == 16'h004) data = data & ~32'h1;
      if ($urandom_range(0, 3) == 0) begin
        // back to back: the next setup phase follows the completion at once
        apb_setup(write, word, data, 4'($urandom_range(0, 15)));
        apb_finish(data, err);
      end else begin
        apb_access(write, word, data, 4'($urandom_range(0, 15)), data, err);
      end
      if (write && word == 16'h004) check(last_waits == 1, $sformatf("random CTRL write with %0d wait states", last_waits));
      if (!write && word < 16'h2000) check(last_waits == 0, $sformatf("random read of %h with %0d wait states", word, last_waits));
      if (write && (word == 16'h010 || word >= 16'h200 && word < 16'h240)) begin
        check(err, $sformatf("random write to read-only %h accepted", word));
      end else begin
        check(!err, $sformatf("random access to %h refused", word));
      end
    end
    random_phase = 0;
    @(negedge clk);
    fe_ovf = 0;
    pre_busy_miss = 0;
    sig_done = 0;
    sync_lock = 0;
    sync_lock_lost = 0;
    pmap_count_err = 0;
    fdi_count_err = 0;
    fdi_drop_sym = 0;
    pmap_cfg_err = 0;
    chest_cfg_err = 0;
    fdi_cfg_err = 0;
    table_delay_max = 3;
    write_ok(16'h00C, 32'h0);
    write_ok(16'h008, 32'h3FF);
  endtask

  // MAIN
  initial begin
    build_map();
    hw_reset();
    test_reset_values();
    test_read_write();
    test_errors();
    test_tables();
    test_w1c_and_irq();
    test_events_and_counters();
    test_cfg_err();
    test_readback();
    test_banks();
    test_state_across_loss();
    test_soft_reset();
    test_random_traffic();
    test_hw_reset();
    repeat (5) @(negedge clk);
    if (u_apb_checker.fail_count != 0 || u_apb_checker.seq_fail_count != 0) begin
      errors++;
    end
    $display("tb_csr: FFT_MAX_LOG2 %0d, %0d checks, %0d errors", FFT_MAX_LOG2, checks, errors);
    if (errors != 0) $fatal(1, "tb_csr failed");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_csr: watchdog expired");
  end

endmodule
