// Register, table, interrupt and reset test of dln_top at its ports.
module tb_regs;

`ifndef TB_FFT_MAX_LOG2
`define TB_FFT_MAX_LOG2 15
`endif

  // BUILD
  localparam int BuildLog2 = `TB_FFT_MAX_LOG2;
  localparam bit Large = (BuildLog2 == 15);
  localparam logic [31:0] IdValue = Large ? 32'h444C4E0F : 32'h444C4E0D;
  localparam int CpLength = Large ? 2048 : 512;
  localparam int TrLength = Large ? 512 : 256;
  localparam int SigLength = 256;
  localparam int MapLength = 32;
  localparam longint WatchdogCycles = 3_000_000;

  // ADDRESSES
  localparam logic [15:0] AddrId = 16'h000;
  localparam logic [15:0] AddrCtrl = 16'h004;
  localparam logic [15:0] AddrIrqStatus = 16'h008;
  localparam logic [15:0] AddrIrqEnable = 16'h00C;
  localparam logic [15:0] AddrInit = 16'h040;
  localparam logic [15:0] AddrSigScr = 16'h060;
  localparam logic [15:0] AddrSizeMap0 = 16'h064;
  localparam logic [15:0] AddrSizeMap1 = 16'h068;
  localparam logic [15:0] AddrPilot = 16'h100;
  localparam logic [15:0] AddrCarriers = 16'h104;
  localparam logic [15:0] AddrSpoff = 16'h108;
  localparam logic [15:0] AddrCells = 16'h10C;
  localparam logic [15:0] AddrTables = 16'h110;
  localparam logic [15:0] AddrPrbs = 16'h114;
  localparam logic [15:0] AddrPn = 16'h118;
  localparam logic [15:0] AddrLfsrLen = 16'h11C;
  localparam logic [15:0] AddrBoost01 = 16'h120;
  localparam logic [15:0] AddrBoost23 = 16'h124;
  localparam logic [15:0] AddrChest = 16'h128;
  localparam logic [15:0] AddrFdi = 16'h12C;
  localparam logic [15:0] AddrFdiTaps = 16'h130;
  localparam logic [15:0] AddrPermE0 = 16'h134;
  localparam logic [15:0] AddrPermE1 = 16'h138;
  localparam logic [15:0] AddrPermO0 = 16'h13C;
  localparam logic [15:0] AddrPermO1 = 16'h140;
  localparam logic [15:0] AddrState = 16'h200;
  localparam logic [15:0] AddrGuardLen = 16'h204;
  localparam logic [15:0] AddrPreFrac = 16'h214;
  localparam logic [15:0] AddrSigResult = 16'h218;
  localparam logic [15:0] AddrSigOffset = 16'h21C;
  localparam logic [15:0] AddrPreIndex = 16'h228;
  localparam logic [15:0] AddrCntInOvf = 16'h240;
  localparam logic [15:0] AddrCp = 16'h2000;
  localparam logic [15:0] AddrTr = 16'h4000;
  localparam logic [15:0] AddrSig = 16'h5000;
  localparam logic [15:0] AddrMap = 16'h5400;

  localparam logic [31:0] IrqInOvf = 32'h1;
  localparam logic [31:0] IrqAll = 32'h3FF;

  // REGISTER KINDS
  typedef enum int {
    KindNone,
    KindRw,
    KindRo,
    KindCtrl,
    KindW1c,
    KindCount
  } kind_e;

  // TABLES
  typedef enum int {
    TableCp,
    TableTr,
    TableSig,
    TableMap
  } table_e;

  // CLOCK AND PORTS
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;  // the power-on test asserts it with an edge
  logic        in_valid = 1'b0;
  logic [11:0] in_i = '0;
  logic [11:0] in_q = '0;
  logic        m_axis_tvalid;
  logic        m_axis_tready = 1'b1;
  logic [31:0] m_axis_tdata;
  logic [13:0] m_axis_tuser;
  logic        m_axis_tlast;
  logic [15:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  always #5 clk = ~clk;

  dln_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_i         (in_i),
      .in_q         (in_q),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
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
      .irq          (irq)
  );

  // CYCLE COUNT AND SAMPLED OUTPUTS
  // The testbench drives on the falling edge and reads what the rising edge sampled.
  longint      cyc = 0;
  logic        smp_pready;
  logic        smp_pslverr;
  logic [31:0] smp_prdata;
  logic        smp_irq;

  always @(posedge clk) begin
    cyc         <= cyc + 1;
    smp_pready  <= pready;
    smp_pslverr <= pslverr;
    smp_prdata  <= prdata;
    smp_irq     <= irq;
  end

  // BOOKKEEPING
  int unsigned check_count = 0;
  int unsigned error_count = 0;
  bit          section_done[string];

  function automatic void check(input bit ok, input string what);
    check_count++;
    if (!ok) begin
      error_count++;
      if (error_count <= 300) $display("ERROR [%0t cycle %0d build %0d] %s", $time, cyc, BuildLog2, what);
    end
  endfunction

  function automatic void done(input string name);
    section_done[name] = 1'b1;
    $display("SECTION %s done at cycle %0d, %0d checks, %0d errors", name, cyc, check_count,
             error_count);
  endfunction

  initial begin
    #1;
    while (cyc < WatchdogCycles) @(negedge clk);
    $display("ERROR watchdog: %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog expired");
  end

  // REGISTER MODEL
  kind_e       reg_kind   [256];
  logic [31:0] reg_reset  [256];
  logic [31:0] reg_wmask  [256];
  logic [31:0] reg_cmask  [256];
  string       reg_name   [256];
  logic [31:0] reg_model  [256];
  bit          reg_known  [256];
  int          reg_words  [$];

  function automatic int word_of(input logic [15:0] addr);
    return int'(addr[9:2]);
  endfunction

  function automatic void add_reg(input string name, input logic [15:0] addr, input kind_e kind,
                                  input logic [31:0] reset, input logic [31:0] wmask,
                                  input logic [31:0] cmask);
    int word = int'(addr[9:2]);
    reg_kind[word]  = kind;
    reg_reset[word] = reset;
    reg_wmask[word] = wmask;
    reg_cmask[word] = cmask;
    reg_name[word]  = name;
    reg_words.push_back(word);
  endfunction

  function automatic void build_map();
    for (int w = 0; w < 256; w++) begin
      reg_kind[w]  = KindNone;
      reg_reset[w] = '0;
      reg_wmask[w] = '0;
      reg_cmask[w] = '0;
      reg_name[w]  = "unmapped";
    end
    add_reg("ID", 16'h000, KindRo, IdValue, 32'h0, 32'hFFFFFFFF);
    add_reg("CTRL", 16'h004, KindCtrl, 32'h0, 32'h1, 32'hFFFFFFFF);
    add_reg("IRQ_STATUS", 16'h008, KindW1c, 32'h0, 32'h3FF, 32'hFFFFFFFF);
    add_reg("IRQ_ENABLE", 16'h00C, KindRw, 32'h0, 32'h3FF, 32'hFFFFFFFF);
    add_reg("CFG_ERR", 16'h010, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("INIT", 16'h040, KindRw, 32'h10B, 32'h00000F7F, 32'hFFFFFFFF);
    add_reg("GI01", 16'h044, KindRw, 32'h20, 32'h07FF07FF, 32'hFFFFFFFF);
    add_reg("GI23", 16'h048, KindRw, 32'h20, 32'h07FF07FF, 32'hFFFFFFFF);
    add_reg("GI45", 16'h04C, KindRw, 32'h20, 32'h07FF07FF, 32'hFFFFFFFF);
    add_reg("GI67", 16'h050, KindRw, 32'h20, 32'h07FF07FF, 32'hFFFFFFFF);
    add_reg("PRE_LEN", 16'h054, KindRw, 32'h01E2021E, 32'h07FF07FF, 32'hFFFFFFFF);
    add_reg("PRE_THR", 16'h058, KindRw, 32'h0040300A, 32'hFFFFFF1F, 32'hFFFFFFFF);
    add_reg("SIG", 16'h05C, KindRw, 32'h0C502820, 32'h7DFF7F3F, 32'hFFFFFFFF);
    add_reg("SIG_SCR", 16'h060, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("SIZE_MAP0", 16'h064, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("SIZE_MAP1", 16'h068, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("NP2", 16'h06C, KindRw, 32'h00111111, 32'h00FFFFFF, 32'hFFFFFFFF);
    add_reg("SYNC", 16'h070, KindRw, 32'h00000804, 32'hFFFFFFFF, 32'hFFFFFFFF);
    // the receiving mode: one warm frame, the loops on at the recommended shifts, the MER loss of
    // lock at 15 dB (2072) for 4 pairs with 2 pairs averaged
    add_reg("TRACK", 16'h074, KindRw, 32'h00120040, 32'h00FFFFFF, 32'hFFFFFFFF);
    add_reg("TRK", 16'h078, KindRw, 32'h30162200, 32'hFFFFF33F, 32'hFFFFFFFF);
    add_reg("MER_CTRL", 16'h07C, KindRw, 32'h04081801, 32'hFFFFFF0F, 32'hFFFFFFFF);
    add_reg("PILOT", 16'h100, KindRw, 32'h0, 32'h013F1F3F, 32'hFFFFFFFF);
    add_reg("CARRIERS", 16'h104, KindRw, 32'h0, 32'h7FFF7FFF, 32'hFFFFFFFF);
    add_reg("SPOFF", 16'h108, KindRw, 32'h0, 32'h00007FFF, 32'hFFFFFFFF);
    add_reg("CELLS", 16'h10C, KindRw, 32'h0, 32'h7FFF7FFF, 32'hFFFFFFFF);
    add_reg("TABLES", 16'h110, KindRw, 32'h0, 32'h03FF0FFF, 32'hFFFFFFFF);
    add_reg("PRBS", 16'h114, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("PN", 16'h118, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("LFSR_LEN", 16'h11C, KindRw, 32'h0, 32'h00001F1F, 32'hFFFFFFFF);
    add_reg("BOOST01", 16'h120, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("BOOST23", 16'h124, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("CHEST", 16'h128, KindRw, 32'h0, 32'h00003F77, 32'hFFFFFFFF);
    add_reg("FDI", 16'h12C, KindRw, 32'h0, 32'h0000001F, 32'hFFFFFFFF);
    add_reg("FDI_TAPS", 16'h130, KindRw, 32'h0, 32'h3FFF3FFF, 32'hFFFFFFFF);
    // Entries 14 and 15 of a permutation pair have no use; their bits are not checked.
    add_reg("PERM_E0", 16'h134, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("PERM_E1", 16'h138, KindRw, 32'h0, 32'hFFFFFFFF, 32'h00FFFFFF);
    add_reg("PERM_O0", 16'h13C, KindRw, 32'h0, 32'hFFFFFFFF, 32'hFFFFFFFF);
    add_reg("PERM_O1", 16'h140, KindRw, 32'h0, 32'hFFFFFFFF, 32'h00FFFFFF);
    // The controller's initial values: 4,095 symbols, size and guard entry of INIT's reset, and
    // the guard of GI01 entry 0 at 2K.
    add_reg("STATE", 16'h200, KindRo, 32'hFFF00B00, 32'h0, 32'hFFFFFFFF);
    add_reg("GUARD_LEN", 16'h204, KindRo, 32'h10, 32'h0, 32'hFFFFFFFF);
    add_reg("FREQ_WORD", 16'h208, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("PHASE_WORD", 16'h20C, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("RATE_WORD", 16'h210, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("PRE_FRAC", 16'h214, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("SIG_RESULT", 16'h218, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("SIG_OFFSET", 16'h21C, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("GI_FRAC", 16'h220, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("TRK_OFFSET", 16'h224, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("PRE_INDEX", 16'h228, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("MER", 16'h22C, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("LOCK_CAUSE", 16'h230, KindRo, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_IN_OVF", 16'h240, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_PRE_BUSY", 16'h244, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_WEAK", 16'h248, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_DECODE_ERR", 16'h24C, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_MISMATCH", 16'h250, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_DROP_SYM", 16'h254, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_DROP_CELL", 16'h258, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_LOCK_LOST", 16'h25C, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_SYM_OUT", 16'h260, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_FRAMES", 16'h264, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
    add_reg("CNT_PRE_MISS", 16'h268, KindCount, 32'h0, 32'h0, 32'hFFFFFFFF);
  endfunction

  function automatic void model_reset();
    for (int w = 0; w < 256; w++) begin
      reg_model[w] = reg_reset[w];
      reg_known[w] = (reg_kind[w] != KindNone);
    end
    reg_cmask[word_of(AddrState)] = 32'hFFFFFFFF;
  endfunction

  // Registers that hardware may change while the data path runs are not compared.
  function automatic void model_enable(input bit enable);
    for (int w = 0; w < 256; w++) begin
      if (reg_kind[w] == KindRo && w != 0 && w != word_of(AddrGuardLen)) reg_known[w] = !enable;
      if (reg_kind[w] == KindCount && w != word_of(AddrCntInOvf)) reg_known[w] = !enable;
    end
    reg_known[word_of(AddrIrqStatus)] = !enable;
    reg_known[word_of(AddrCntInOvf)]  = !enable;
    // Outside reset, STATE is checked in STATE, LOCK and KNOWN only.
    reg_known[word_of(AddrState)]     = 1'b1;
    reg_model[word_of(AddrState)]     = enable ? 32'h1 : 32'h0;
    reg_cmask[word_of(AddrState)]     = 32'h0003_8017;
  endfunction

  // After the reset-value check STATE is compared in STATE, LOCK and KNOWN only, and GUARD_LEN
  // not at all, because both show the controller's initial parameters once it runs.
  function automatic void model_settle();
    reg_cmask[word_of(AddrState)] = 32'h0003_8017;
    reg_known[word_of(AddrGuardLen)] = 1'b0;
  endfunction

  // After an INIT write nothing says when the idle controller takes the new initial size and
  // guard, so STATE is then compared without them and GUARD_LEN not at all.
  function automatic void model_init_written();
    reg_cmask[word_of(AddrState)] = reg_cmask[word_of(AddrState)] & 32'hFFFF_80FF;
    reg_known[word_of(AddrGuardLen)] = 1'b0;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // TABLE MODEL
  logic [31:0] tab_model[4][2048];
  bit          tab_known[4][2048];

  function automatic int table_length(input table_e t);
    case (t)
      TableCp:  return CpLength;
      TableTr:  return TrLength;
      TableSig: return SigLength;
      default:  return MapLength;
    endcase
  endfunction

  function automatic logic [15:0] table_base(input table_e t);
    case (t)
      TableCp:  return AddrCp;
      TableTr:  return AddrTr;
      TableSig: return AddrSig;
      default:  return AddrMap;
    endcase
  endfunction

  function automatic logic [31:0] table_mask(input table_e t);
    case (t)
      TableCp:  return 32'h0000FFFF;
      TableTr:  return 32'h00007FFF;
      TableSig: return 32'h00FFFFFF;
      default:  return 32'hFFFFFFFF;
    endcase
  endfunction

  function automatic string table_name(input table_e t);
    case (t)
      TableCp:  return "CP";
      TableTr:  return "TR";
      TableSig: return "SIG";
      default:  return "MAP";
    endcase
  endfunction

  // APB DRIVER
  int max_table_wait = 0;
  int max_register_wait = 0;
  int last_waits = 0;
  bit in_reset_window = 1'b0;  // the next access starts in the first cycle after a release

  // Called on a falling edge; returns on the falling edge after the completing rising edge.
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                            output int waits, output bit aborted);
    aborted = 1'b0;
    waits   = 0;
    rdata   = 'x;
    err     = 1'bx;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'($urandom);
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    if (!rst_n) begin
      aborted = 1'b1;
      return;
    end
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        return;
      end
      if (smp_pready === 1'b1) break;
      waits++;
      if (waits > 64) begin
        check(1'b0, $sformatf("APB access to 0x%04h hangs", addr));
        break;
      end
    end
    rdata = smp_prdata;
    err = smp_pslverr;
    last_waits = waits;
    if (addr >= 16'h2000) begin
      if (waits > max_table_wait) max_table_wait = waits;
    end else if (waits > max_register_wait) max_register_wait = waits;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic err);
    logic [31:0] unused_rdata;
    int          waits;
    bit          aborted;
    apb_access(1'b1, addr, data, strb, unused_rdata, err, waits, aborted);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    int waits;
    bit aborted;
    apb_access(1'b0, addr, '0, 4'h0, data, err, waits, aborted);
  endtask

  // REGISTER ACCESS WITH MODEL
  // Returns 1 when the write was a software reset.
  function automatic bit model_write(input logic [15:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb);
    int          word = int'(addr[9:2]);
    logic [31:0] bytes = byte_mask(strb);
    bit          is_soft = 1'b0;
    if (addr >= 16'h0400) return 1'b0;
    case (reg_kind[word])
      KindRw: reg_model[word] = ((reg_model[word] & ~bytes) | (data & bytes)) & reg_wmask[word];
      KindCtrl:
      if (strb[0]) begin
        reg_model[word] = {31'h0, data[0]};
        is_soft = data[1];
      end
      KindW1c: reg_model[word] = reg_model[word] & ~(data & bytes);
      KindCount: reg_model[word] = '0;
      default: ;
    endcase
    return is_soft;
  endfunction

  function automatic bit expect_write_error(input logic [15:0] addr);
    int word = int'(addr[9:2]);
    if (addr >= 16'h0400) return 1'b1;
    return (reg_kind[word] == KindNone) || (reg_kind[word] == KindRo);
  endfunction

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic err;
    bit   exp_err = expect_write_error(addr);
    apb_write(addr, data, strb, err);
    check(err === exp_err, $sformatf("write 0x%08h strb %b to %s (0x%04h): pslverr %b, expected %b",
                                     data, strb, reg_name[word_of(addr)], addr, err, exp_err));
    // a CTRL write takes one wait state, every other register access none
    if (addr < 16'h0400 && !in_reset_window)
      check(last_waits == ((addr == AddrCtrl) ? 1 : 0), $sformatf("write to %s (0x%04h): %0d wait states",
                                                                  reg_name[word_of(addr)], addr, last_waits));
    if (!exp_err) void'(model_write(addr, data, strb));
  endtask

  task automatic reg_check(input logic [15:0] addr, input string tag = "");
    logic [31:0] data;
    logic        err;
    int          word = int'(addr[9:2]);
    bit          exp_err = (reg_kind[word] == KindNone);
    apb_read(addr, data, err);
    check(err === exp_err, $sformatf("%s read %s (0x%04h): pslverr %b, expected %b", tag,
                                     reg_name[word], addr, err, exp_err));
    if (!exp_err && reg_known[word]) begin
      check((data & reg_cmask[word]) === (reg_model[word] & reg_cmask[word]), $sformatf(
            "%s read %s (0x%04h): 0x%08h, expected 0x%08h (checked bits 0x%08h)", tag,
            reg_name[word], addr, data, reg_model[word], reg_cmask[word]));
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb_read(addr, data, err);
    check(err === 1'b0, $sformatf("read %s (0x%04h): pslverr %b", reg_name[word_of(addr)], addr, err));
  endtask

  task automatic check_all_registers(input string tag);
    foreach (reg_words[i]) reg_check(16'(reg_words[i] << 2), tag);
  endtask

  // TABLE ACCESS WITH MODEL
  task automatic table_write(input table_e t, input int index, input logic [31:0] data);
    logic        err;
    logic [15:0] addr = table_base(t) + 16'(index * 4) + 16'($urandom_range(0, 3));
    apb_write(addr, data, 4'($urandom), err);
    check(err === 1'b0, $sformatf("write %s[%0d] (0x%04h): pslverr %b", table_name(t), index, addr,
                                  err));
    tab_model[t][index] = data & table_mask(t);
    tab_known[t][index] = 1'b1;
  endtask

  task automatic table_check(input table_e t, input int index, input string tag = "");
    logic        err;
    logic [31:0] data;
    logic [15:0] addr = table_base(t) + 16'(index * 4);
    apb_read(addr, data, err);
    check(err === 1'b0, $sformatf("%s read %s[%0d] (0x%04h): pslverr %b", tag, table_name(t),
                                  index, addr, err));
    if (tab_known[t][index]) begin
      check(data === tab_model[t][index], $sformatf("%s read %s[%0d] (0x%04h): 0x%08h, expected 0x%08h",
                                                    tag, table_name(t), index, addr, data,
                                                    tab_model[t][index]));
    end
  endtask

  task automatic check_all_tables(input string tag);
    for (int t = 0; t < 4; t++) begin
      for (int i = 0; i < table_length(table_e'(t)); i++) begin
        if (tab_known[t][i]) table_check(table_e'(t), i, tag);
      end
    end
  endtask

  // SAMPLE DRIVER
  // Mode 0 leaves in_valid to the test; mode 1 sends one sample per 7 cycles; mode 2 sends four
  // consecutive samples every 32 cycles. Both stay inside the rate rule.
  // Mode 3 sends the queued samples at one per 7 cycles, then zeros.
  int          sample_mode = 0;
  bit          sample_random = 1'b0;
  int          sample_phase = 0;
  logic [23:0] sample_queue[$];

  always @(negedge clk) begin
    if (sample_mode != 0) begin
      sample_phase = sample_phase + 1;
      if ((sample_mode != 2 && sample_phase % 7 == 0) || (sample_mode == 2 && sample_phase % 32 < 4))
      begin
        in_valid <= 1'b1;
        if (sample_mode == 3) begin
          {in_q, in_i} <= (sample_queue.size() != 0) ? sample_queue.pop_front() : 24'h0;
        end else begin
          in_i <= sample_random ? 12'($urandom) : 12'h0;
          in_q <= sample_random ? 12'($urandom) : 12'h0;
        end
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  task automatic samples_stop();
    sample_mode = 0;
    @(negedge clk);
    in_valid <= 1'b0;
    @(negedge clk);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic goto_cycle(input longint target);
    check(cyc <= target, $sformatf("testbench schedule: cycle %0d already past %0d", cyc, target));
    while (cyc < target) @(negedge clk);
  endtask

  task automatic burst(input int length);
    repeat (length) begin
      in_valid <= 1'b1;
      in_i     <= '0;
      in_q     <= '0;
      @(negedge clk);
    end
    in_valid <= 1'b0;
  endtask

  // IRQ PIN
  // irq may follow IRQ_STATUS and IRQ_ENABLE one cycle late.
  task automatic irq_check(input logic expected, input string tag);
    idle(2);
    check(smp_irq === expected, $sformatf("%s: irq %b, expected %b", tag, smp_irq, expected));
  endtask

  int irq_quiet_cycles = 0;
  bit irq_quiet_failed = 1'b0;
  always @(negedge clk) begin
    if (rst_n !== 1'b1 || reg_model[word_of(AddrIrqEnable)] != 0) irq_quiet_cycles = 0;
    else irq_quiet_cycles++;
    if (irq_quiet_cycles > 3 && smp_irq !== 1'b0 && !irq_quiet_failed) begin
      irq_quiet_failed = 1'b1;
      check(1'b0, "irq high while IRQ_ENABLE is 0");
    end
  end

  // RESET OUTPUT CHECKS
  // Checked on both clock edges while rst_n is low. The first rising edge of the run is left
  // out, because a simulation that starts from random state applies the reset on that edge.
  bit first_edge_seen = 1'b0;
  always @(clk) begin
    if (rst_n === 1'b0 && first_edge_seen) begin
      check(m_axis_tvalid === 1'b0 && pready === 1'b0 && pslverr === 1'b0 && irq === 1'b0,
            $sformatf("during reset: m_axis_tvalid %b pready %b pslverr %b irq %b", m_axis_tvalid,
                      pready, pslverr, irq));
    end
    if (clk === 1'b1) first_edge_seen = 1'b1;
  end

  // No TRACK state is reached here, so the cell output stays silent.
  always @(negedge clk) begin
    if (rst_n === 1'b1 && m_axis_tvalid !== 1'b0) check(1'b0, "m_axis_tvalid high or unknown");
  end

  // LEGAL CONFIGURATION
  task automatic load_legal_config();
    reg_write(AddrPilot, 32'h0003_0403);
    reg_write(AddrCarriers, 32'h06A9_00AA);
    reg_write(AddrSpoff, 32'h0);
    reg_write(AddrCells, 32'h05E8_05E8);
    reg_write(AddrTables, 32'h0);
    reg_write(AddrPrbs, 32'h0001_0005);
    reg_write(AddrPn, 32'h0001_0011);
    reg_write(AddrLfsrLen, 32'h0000_080B);
    reg_write(AddrBoost01, 32'h8000_8000);
    reg_write(AddrBoost23, 32'h8000_8000);
    reg_write(AddrChest, 32'h0);
    reg_write(AddrFdi, 32'h0000_000B);
    reg_write(AddrFdiTaps, 32'h0009_0009);
    reg_write(AddrPermE0, 32'h7654_3210);
    reg_write(AddrPermE1, 32'h0000_0098);
    reg_write(AddrPermO0, 32'h7654_3210);
    reg_write(AddrPermO1, 32'h0000_0098);
  endtask

  task automatic set_enable(input bit enable);
    reg_write(AddrCtrl, {31'h0, enable});
    model_enable(enable);
    idle(8);
  endtask

  task automatic soft_reset();
    logic err;
    apb_write(AddrCtrl, {30'h0, 1'b1, reg_model[word_of(AddrCtrl)][0]}, 4'h1, err);
    check(err === 1'b0, "software reset write: pslverr");
    check(last_waits == 1, $sformatf("software reset write: %0d wait states, expected 1", last_waits));
  endtask

  // A CTRL write, then a STATE read whose setup phase is in the cycle after the write's pready: the
  // read sees the data path after the reset, in STATE (state_expected), LOCK and KNOWN.
  task automatic ctrl_then_state(input logic [31:0] value, input logic [2:0] state_expected, input string what);
    logic [31:0] data;
    logic        err;
    int          waits;
    bit          aborted;
    apb_access(1'b1, AddrCtrl, value, 4'h1, data, err, waits, aborted);
    check(!aborted && err === 1'b0 && waits == 1, $sformatf("%s: CTRL write pslverr %b, %0d wait states, expected 1",
                                                            what, err, waits));
    void'(model_write(AddrCtrl, value, 4'h1));
    apb_access(1'b0, AddrState, '0, 4'h0, data, err, waits, aborted);
    check(!aborted && err === 1'b0 && waits == 0, $sformatf("%s: STATE read pslverr %b, %0d wait states", what,
                                                            err, waits));
    check(data[2:0] == state_expected && data[4] == 1'b0 && data[17:15] == 3'b000, $sformatf(
          "%s: STATE 0x%08h in the access after pready, expected state %0d, LOCK 0 and KNOWN 0", what, data,
          state_expected));
  endtask

  // Addresses that are no register and no table entry of this build.
  function automatic logic [15:0] random_unmapped();
    int pick = $urandom_range(0, 9);
    case (pick)
      0: return 16'(16'h014 + 4 * $urandom_range(0, 10));
      1: return 16'(16'h080 + 4 * $urandom_range(0, 31));
      2: return 16'(16'h144 + 4 * $urandom_range(0, 46));
      3: return 16'(16'h234 + 4 * $urandom_range(0, 2));
      4: return 16'(16'h26C + 4 * $urandom_range(0, 1700));
      5: return 16'(16'h5480 + 4 * $urandom_range(0, 735));
      6: return 16'(16'h6000 + 4 * $urandom_range(0, 10239));
      7: return 16'(AddrTr + 4 * TrLength + 4 * $urandom_range(0, 1023 - TrLength));
      8: return Large ? 16'hFFFC : 16'(AddrCp + 4 * CpLength + 4 * $urandom_range(0, 2047 - CpLength));
      default: return 16'(16'h400 + 4 * $urandom_range(0, 767));
    endcase
  endfunction

  // ======================================================================================
  // TEST SECTIONS
  // ======================================================================================

  // POWER-ON RESET AND FIRST ACCESS
  task automatic test_power_on();
    logic [31:0] data;
    logic        err;
    int          waits;
    bit          aborted;
    #1 rst_n = 1'b0;
    idle(12);
    // Release on a falling edge; the setup phase is in the next cycle, the first after the
    // release, so the access completes with exactly one wait state.
    rst_n = 1'b1;
    @(negedge clk);
    apb_access(1'b0, AddrId, '0, 4'h0, data, err, waits, aborted);
    check(!aborted && err === 1'b0 && data === IdValue && waits == 1, $sformatf(
          "first access after power-on reset: ID 0x%08h pslverr %b, %0d wait states, expected 0x%08h, 1",
          data, err, waits, IdValue));
    done("power_on");
  endtask

  // RESET VALUES
  task automatic test_reset_values();
    model_reset();
    check_all_registers("reset value");
    model_settle();
    done("reset_values");
  endtask

  // UNMAPPED ADDRESSES AND READ-ONLY REGISTERS
  task automatic test_errors();
    logic [31:0] data;
    logic        err;
    logic [15:0] addr;
    for (int n = 0; n < 60; n++) begin
      addr = random_unmapped();
      apb_read(addr, data, err);
      check(err === 1'b1 && data === 32'h0, $sformatf(
            "read unmapped 0x%04h: pslverr %b data 0x%08h, expected pslverr 1 data 0", addr, err,
            data));
      apb_write(addr, 32'($urandom), 4'hF, err);
      check(err === 1'b1, $sformatf("write unmapped 0x%04h: pslverr %b, expected 1", addr, err));
    end
    foreach (reg_words[i]) begin
      if (reg_kind[reg_words[i]] == KindRo) begin
        reg_write(16'(reg_words[i] << 2), 32'($urandom), 4'($urandom));
        reg_write(16'(reg_words[i] << 2), 32'hFFFFFFFF, 4'hF);
      end
    end
    check_all_registers("after failed writes");
    done("errors");
  endtask

  // READ/WRITE WITH BYTE STROBES
  task automatic test_read_write();
    int          word;
    logic [15:0] addr;
    // Every writable bit, then zero, then random data with random strobes.
    foreach (reg_words[i]) begin
      word = reg_words[i];
      if (reg_kind[word] != KindRw) continue;
      addr = 16'(word << 2);
      reg_write(addr, 32'hFFFFFFFF);
      reg_check(addr, "all ones");
      reg_write(addr, 32'h0);
      reg_check(addr, "all zeros");
    end
    for (int n = 0; n < 400; n++) begin
      word = reg_words[$urandom_range(0, reg_words.size() - 1)];
      if (reg_kind[word] != KindRw) continue;
      addr = 16'(word << 2) | 16'($urandom_range(0, 3));
      reg_write(addr, 32'($urandom), 4'($urandom));
      if ($urandom_range(0, 3) == 0) reg_check(16'(word << 2), "random strobes");
    end
    check_all_registers("after random writes");
    // Strobes on CTRL: ENABLE only moves with pstrb[0].
    reg_write(AddrCtrl, 32'h1, 4'hE);
    reg_check(AddrCtrl, "CTRL strobe");
    done("read_write");
  endtask

  // TABLE APERTURES
  task automatic test_tables();
    logic [31:0] data;
    logic        err;
    logic [15:0] addr;
    for (int t = 0; t < 4; t++) begin
      for (int i = 0; i < table_length(table_e'(t)); i++) table_write(table_e'(t), i, 32'($urandom));
    end
    check_all_tables("table fill");
    // Index at or above the list length, on both read and write.
    for (int n = 0; n < 40; n++) begin
      case ($urandom_range(0, 2))
        0: addr = 16'(AddrTr + 4 * TrLength + 4 * $urandom_range(0, 1023 - TrLength));
        1: addr = 16'(AddrMap + 4 * MapLength + 4 * $urandom_range(0, 255 - MapLength));
        default:
        addr = Large ? 16'(AddrTr + 4 * TrLength) :
            16'(AddrCp + 4 * CpLength + 4 * $urandom_range(0, 2047 - CpLength));
      endcase
      apb_write(addr, 32'($urandom), 4'hF, err);
      check(err === 1'b1, $sformatf("table write past the list at 0x%04h: pslverr %b", addr, err));
      apb_read(addr, data, err);
      check(err === 1'b1 && data === 32'h0, $sformatf(
            "table read past the list at 0x%04h: pslverr %b data 0x%08h", addr, err, data));
    end
    check_all_tables("after writes past the lists");
    check_all_registers("after table traffic");
    $display("INFO largest table wait %0d, register wait %0d", max_table_wait, max_register_wait);
    done("tables");
  endtask

  // ENABLE, STATE AND IGNORED SAMPLES
  task automatic test_enable();
    logic [31:0] count_before;
    load_legal_config();
    set_enable(1'b1);
    reg_check(AddrState, "enabled");
    reg_check(AddrCtrl, "enabled");
    set_enable(1'b0);
    reg_check(AddrState, "disabled");
    // A long burst while disabled: ignored, not counted and not flagged.
    burst(64);
    idle(40);
    reg_check(AddrCntInOvf, "burst while disabled");
    reg_check(AddrIrqStatus, "burst while disabled");
    // Software reset while disabled keeps IDLE.
    soft_reset();
    reg_check(AddrCtrl, "soft reset while disabled");
    reg_check(AddrState, "soft reset while disabled");
    burst(64);
    idle(40);
    reg_read(AddrCntInOvf, count_before);
    check(count_before == 0, $sformatf("CNT_IN_OVF %0d after bursts while disabled", count_before));
    done("enable");
  endtask

  // OVERFLOW, W1C, IRQ AND COUNTER CLEAR
  task automatic test_overflow_irq();
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] count2;
    set_enable(1'b1);
    reg_write(AddrIrqEnable, 32'h0);
    reg_write(AddrIrqStatus, IrqAll);
    reg_write(AddrCntInOvf, 32'h0);
    idle(100);
    // Four consecutive samples are absorbed.
    burst(4);
    idle(100);
    reg_read(AddrIrqStatus, status);
    reg_read(AddrCntInOvf, count);
    check(status == 0 && count == 0, $sformatf(
          "burst of 4: IRQ_STATUS 0x%03h CNT_IN_OVF %0d, expected 0 and 0", status, count));
    // A long burst overflows.
    burst(40);
    idle(100);
    reg_read(AddrIrqStatus, status);
    reg_read(AddrCntInOvf, count);
    check(status == IrqInOvf, $sformatf("burst of 40: IRQ_STATUS 0x%03h, expected 0x001", status));
    check(count >= 1 && count <= 36, $sformatf(
          "burst of 40: CNT_IN_OVF %0d, expected 1 to 36 (at least 4 absorbed)", count));
    reg_read(AddrCntInOvf, count2);
    check(count2 == count, $sformatf("CNT_IN_OVF changed by a read: %0d then %0d", count, count2));
    irq_check(1'b0, "IN_OVF set, IRQ_ENABLE 0");
    // irq follows status and enable.
    reg_write(AddrIrqEnable, 32'h3FE);
    irq_check(1'b0, "IN_OVF set, IRQ_ENABLE 0x3FE");
    reg_write(AddrIrqEnable, 32'h001);
    irq_check(1'b1, "IN_OVF set, IRQ_ENABLE 0x001");
    reg_write(AddrIrqEnable, 32'h3FF);
    irq_check(1'b1, "IN_OVF set, IRQ_ENABLE 0x3FF");
    // W1C honours pstrb and only the bits written with 1.
    apb_write_w1c(32'h1, 4'hE);
    apb_write_w1c(32'h3FE, 4'hF);
    reg_read(AddrIrqStatus, status);
    check(status == IrqInOvf, $sformatf("W1C without the bit or its byte: IRQ_STATUS 0x%03h", status));
    irq_check(1'b1, "after W1C of other bits");
    apb_write_w1c(32'h1, 4'h1);
    reg_read(AddrIrqStatus, status);
    check(status == 0, $sformatf("W1C of IN_OVF: IRQ_STATUS 0x%03h, expected 0", status));
    irq_check(1'b0, "after W1C of IN_OVF");
    // Counter clear by write.
    reg_write(AddrCntInOvf, 32'h0, 4'hF);
    reg_check(AddrCntInOvf, "counter cleared");
    reg_write(AddrIrqEnable, 32'h0);
    done("overflow_irq");
  endtask

  task automatic apb_write_w1c(input logic [31:0] data, input logic [3:0] strb);
    logic err;
    apb_write(AddrIrqStatus, data, strb, err);
    check(err === 1'b0, "IRQ_STATUS write: pslverr");
  endtask

  // W1C AND COUNTER CLEAR AGAINST A SAME-CYCLE DROP
  // A trial starts at an aligned cycle with a software reset, clears the status and the counter,
  // sends a burst and completes one clearing write at a swept edge. Drops set IN_OVF and count
  // CNT_IN_OVF on the same edge, so for the last drop at edge E the counter clear survives
  // through E-1 and the status bit through E.
  localparam int SweepLast = 20;
  localparam int SweepAlign = 840;
  int sweep_burst = 8;

  task automatic sweep_trial(input int kind, input int offset, output logic [31:0] status,
                             output logic [31:0] count);
    longint base;
    longint start;
    logic   err;
    base = ((cyc / SweepAlign) + 1) * SweepAlign;
    goto_cycle(base);
    soft_reset();
    apb_write(AddrIrqStatus, IrqAll, 4'hF, err);
    apb_write(AddrCntInOvf, 32'h0, 4'hF, err);
    start = base + 200;
    fork
      begin
        goto_cycle(start);
        burst(sweep_burst);
      end
      begin
        // Setup on falling edge c completes on rising edge c+2; the last sample is taken on
        // rising edge start+SweepBurst.
        if (kind != 2) begin
          goto_cycle(start + sweep_burst + offset - 2);
          if (kind == 0) apb_write(AddrIrqStatus, IrqInOvf, 4'hF, err);
          else apb_write(AddrCntInOvf, 32'h0, 4'hF, err);
          check(err === 1'b0, "sweep clear: pslverr");
        end
      end
    join
    goto_cycle(start + sweep_burst + SweepLast + 40);
    reg_read(AddrIrqStatus, status);
    reg_read(AddrCntInOvf, count);
  endtask

  task automatic test_same_cycle();
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] total;
    logic [31:0] total2;
    int          status_after[int];
    int          count_after[int];
    int          last_status;
    int          last_count;
    bit          monotone;
    int          sweep_first;
    set_enable(1'b1);
    // Shortest burst that overflows; the rate rule only promises that 4 are absorbed.
    for (sweep_burst = 5; sweep_burst <= 64; sweep_burst++) begin
      sweep_trial(2, 0, status, total);
      if (total != 0) break;
    end
    sweep_trial(2, 0, status, total2);
    $display("INFO sweep burst %0d samples, %0d dropped", sweep_burst, total);
    check(total == total2 && total >= 1 && total <= sweep_burst - 4, $sformatf(
          "sweep reference bursts of %0d: drops %0d and %0d, expected equal and 1 to %0d",
          sweep_burst, total, total2, sweep_burst - 4));
    check(status == IrqInOvf, $sformatf("sweep reference: IRQ_STATUS 0x%03h, expected 0x001",
                                        status));
    sweep_first = -sweep_burst - 1;
    for (int k = sweep_first; k <= SweepLast; k++) begin
      sweep_trial(0, k, status, count);
      status_after[k] = int'(status[0]);
      check(status[9:1] == 0, $sformatf("sweep %0d: IRQ_STATUS 0x%03h has bits other than IN_OVF",
                                        k, status));
      sweep_trial(1, k, status, count);
      count_after[k] = int'(count);
    end
    // Shape of both curves.
    check(count_after[sweep_first] == int'(total), $sformatf(
          "counter cleared before the burst: %0d, expected %0d", count_after[sweep_first], total));
    check(count_after[SweepLast] == 0, $sformatf("counter cleared after the burst: %0d",
                                                 count_after[SweepLast]));
    check(status_after[sweep_first] == 1 && status_after[SweepLast] == 0, $sformatf(
          "status cleared before / after the burst: %0d / %0d, expected 1 / 0",
          status_after[sweep_first], status_after[SweepLast]));
    monotone = 1'b1;
    last_status = sweep_first - 1;
    last_count = sweep_first - 1;
    for (int k = sweep_first; k <= SweepLast; k++) begin
      if (k > sweep_first) begin
        if (count_after[k] != count_after[k-1] && count_after[k] != count_after[k-1] - 1)
          monotone = 1'b0;
        if (status_after[k] > status_after[k-1]) monotone = 1'b0;
      end
      if (status_after[k] == 1) last_status = k;
      if (count_after[k] >= 1) last_count = k;
    end
    check(monotone, "sweep curves are not monotone steps");
    for (int k = sweep_first; k <= SweepLast; k++) begin
      $display("INFO sweep offset %0d: IN_OVF %0d CNT_IN_OVF %0d", k, status_after[k],
               count_after[k]);
    end
    check(last_status == last_count + 1, $sformatf(
          "same-cycle rules: last clear that leaves IN_OVF set at offset %0d, last counter clear that leaves a count at offset %0d; expected the status one edge later (event wins W1C, clear wins counter)",
          last_status, last_count));
    done("same_cycle");
  endtask

  // SOFTWARE RESET IN MID-TRAFFIC
  task automatic test_soft_reset();
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] data;
    int          word;
    set_enable(1'b1);
    reg_write(AddrIrqStatus, IrqAll);
    reg_write(AddrCntInOvf, 32'h0);
    idle(50);
    burst(30);
    idle(60);
    reg_read(AddrIrqStatus, status);
    reg_read(AddrCntInOvf, count);
    check(status == IrqInOvf && count != 0, $sformatf(
          "overflow before software reset: IRQ_STATUS 0x%03h CNT_IN_OVF %0d", status, count));
    reg_write(AddrIrqEnable, IrqInOvf);
    irq_check(1'b1, "before software reset");
    for (int trial = 0; trial < 6; trial++) begin
      sample_random = 1'b0;
      sample_mode   = 1;
      for (int n = 0; n < 20 + $urandom_range(0, 30); n++) begin
        word = reg_words[$urandom_range(0, reg_words.size() - 1)];
        if (reg_kind[word] == KindRw && word != word_of(AddrIrqEnable)) begin
          reg_write(16'(word << 2), 32'($urandom), 4'($urandom));
        end else begin
          reg_check(16'(word << 2), "traffic");
        end
      end
      // Software reset, then an access in the very next cycle.
      soft_reset();
      word = reg_words[$urandom_range(0, reg_words.size() - 1)];
      if (trial % 2 == 0) begin
        reg_check(16'(word << 2), "first access after software reset");
      end else begin
        while (reg_kind[word] != KindRw || word == word_of(AddrIrqEnable))
          word = reg_words[$urandom_range(0, reg_words.size() - 1)];
        reg_write(16'(word << 2), 32'($urandom));
        reg_check(16'(word << 2), "write in the first access after software reset");
      end
      reg_check(AddrCtrl, "after software reset");
      idle(4);
      reg_check(AddrState, "after software reset");
      reg_check(AddrCntInOvf, "after software reset");
      reg_read(AddrIrqStatus, data);
      check(data[0] === 1'b1, $sformatf("IN_OVF lost by software reset: IRQ_STATUS 0x%03h", data));
      check(smp_irq === 1'b1, "irq lost by software reset");
      reg_read(AddrCntInOvf, data);
      check(data == count, $sformatf("CNT_IN_OVF %0d after software reset, expected %0d", data,
                                     count));
      for (int n = 0; n < 16; n++) begin
        int t = $urandom_range(0, 3);
        table_check(table_e'(t), $urandom_range(0, table_length(table_e'(t)) - 1),
                    "after software reset");
      end
    end
    sample_mode = 0;
    idle(4);
    in_valid <= 1'b0;
    check_all_registers("after software resets");
    // Clearing ENABLE in mid-traffic stops the data path.
    sample_mode = 1;
    idle(30);
    reg_write(AddrCtrl, 32'h0);
    model_enable(1'b0);
    reg_check(AddrCtrl, "ENABLE cleared");
    idle(4);
    reg_check(AddrState, "ENABLE cleared");
    samples_stop();
    burst(64);
    idle(40);
    reg_read(AddrCntInOvf, data);
    check(data == count, $sformatf("CNT_IN_OVF %0d after a burst while disabled, expected %0d", data,
                                   count));
    reg_write(AddrIrqStatus, IrqAll);
    reg_write(AddrIrqEnable, 32'h0);
    reg_read(AddrIrqStatus, data);
    check(data == 0, $sformatf("IRQ_STATUS 0x%03h after clear while disabled", data));
    done("soft_reset");
  endtask

  // HARDWARE RESET IN MID-TRAFFIC
  bit hard_reset_pending = 1'b0;

  task automatic apb_traffic_until_reset();
    logic [31:0] data;
    logic        err;
    int          waits;
    bit          aborted;
    logic [15:0] addr;
    while (rst_n === 1'b1 && hard_reset_pending) begin
      case ($urandom_range(0, 3))
        0: begin
          apb_access(1'b0, AddrId, '0, 4'h0, data, err, waits, aborted);
          if (!aborted) check(data === IdValue && err === 1'b0, "ID read in traffic");
        end
        1: apb_access(1'b1, AddrSigScr, 32'($urandom), 4'hF, data, err, waits, aborted);
        2: begin
          addr = AddrSig + 16'(4 * $urandom_range(0, SigLength - 1));
          apb_access(1'b0, addr, '0, 4'h0, data, err, waits, aborted);
        end
        default: idle($urandom_range(0, 3));
      endcase
    end
  endtask

  task automatic test_hard_reset(input int trials);
    logic [31:0] data;
    logic        err;
    int          choice;
    for (int trial = 0; trial < trials; trial++) begin
      load_legal_config();
      set_enable(1'b1);
      reg_write(AddrIrqStatus, IrqAll);
      burst(30);
      idle(60);
      reg_write(AddrIrqEnable, IrqInOvf);
      irq_check(1'b1, "before hardware reset");
      sample_random = 1'b1;
      sample_mode   = 1;
      hard_reset_pending = 1'b1;
      fork
        apb_traffic_until_reset();
        begin
          idle($urandom_range(20, 200));
          // Anywhere in the cycle except on the rising edge.
          #($urandom_range(0, 1) ? $urandom_range(1, 4) : $urandom_range(6, 9));
          rst_n = 1'b0;
        end
      join
      hard_reset_pending = 1'b0;
      sample_mode = 0;
      // Requester side held in the access phase for half the trials.
      if (trial % 2 == 1) begin
        psel    = 1'b1;
        penable = 1'b1;
      end
      repeat ($urandom_range(3, 12)) begin
        in_valid <= 1'b1;
        @(negedge clk);
      end
      psel    = 1'b0;
      penable = 1'b0;
      in_valid <= 1'b0;
      idle(2);
      model_reset();
      // Release on a falling edge, setup phase of the first access in the next cycle.
      rst_n = 1'b1;
      @(negedge clk);
      choice = trial % 3;
      if (choice == 0) begin
        apb_read(AddrId, data, err);
        check(err === 1'b0 && data === IdValue, $sformatf(
              "first access after hardware reset: ID 0x%08h pslverr %b", data, err));
      end else if (choice == 1) begin
        in_reset_window = 1'b1;
        reg_write(AddrInit, 32'($urandom));
        in_reset_window = 1'b0;
        model_init_written();
        reg_check(AddrInit, "write in the first access after hardware reset");
      end else begin
        reg_check(AddrCtrl, "first access after hardware reset");
      end
      check_all_registers("after hardware reset");
      model_settle();
      irq_check(1'b0, "after hardware reset");
      for (int n = 0; n < 32; n++) begin
        int t = $urandom_range(0, 3);
        table_check(table_e'(t), $urandom_range(0, table_length(table_e'(t)) - 1),
                    "kept across hardware reset");
      end
    end
    done("hard_reset");
  endtask

  // ACCESS IN THE CYCLES AFTER A HARDWARE RESET
  // The setup phase is placed in cycle 1, 2 or 3 after rst_n rises, cycle k lying between rising
  // edges k and k+1 after the release. Cycle 1 takes exactly one wait state, cycle 2 at most one
  // and cycle 3 none. rst_n rises anywhere in the clock period except on a rising edge.
  task automatic test_reset_window(input int trials);
    logic [31:0] data;
    logic [31:0] value;
    logic        err;
    int          waits;
    bit          aborted;
    int          setup_cycle;
    int          kind;
    int          release_delay;
    string       what;
    for (int trial = 0; trial < trials; trial++) begin
      setup_cycle = 1 + trial % 3;
      kind = (trial / 3) % 3;
      if ($urandom_range(0, 1) == 1) begin
        set_enable(1'b1);
        sample_random = 1'b1;
        sample_mode   = 1;
        idle($urandom_range(20, 120));
      end
      release_delay = $urandom_range(0, 1) ? $urandom_range(1, 4) : $urandom_range(6, 9);
      #($urandom_range(1, 9)) rst_n = 1'b0;
      sample_mode = 0;
      in_valid <= 1'b0;
      idle($urandom_range(2, 8));
      model_reset();
      #(release_delay) rst_n = 1'b1;
      repeat (setup_cycle) @(posedge clk);
      @(negedge clk);
      case (kind)
        0: begin
          what = "ID read";
          apb_access(1'b0, AddrId, '0, 4'h0, data, err, waits, aborted);
          check(err === 1'b0 && data === IdValue, $sformatf(
                "ID read with its setup phase in cycle %0d after reset: 0x%08h pslverr %b",
                setup_cycle, data, err));
        end
        1: begin
          what = "INIT write";
          value = 32'($urandom);
          apb_access(1'b1, AddrInit, value, 4'hF, data, err, waits, aborted);
          check(err === 1'b0, $sformatf(
                "INIT write with its setup phase in cycle %0d after reset: pslverr %b", setup_cycle,
                err));
          void'(model_write(AddrInit, value, 4'hF));
          model_init_written();
          reg_check(AddrInit, "INIT written in the reset window");
        end
        default: begin
          what = "STATE read";
          apb_access(1'b0, AddrState, '0, 4'h0, data, err, waits, aborted);
          check(err === 1'b0 && data === reg_reset[word_of(AddrState)], $sformatf(
                "STATE read with its setup phase in cycle %0d after reset: 0x%08h pslverr %b",
                setup_cycle, data, err));
        end
      endcase
      $display("INFO %s, setup phase in cycle %0d after reset (release %0d after a falling edge): %0d waits",
               what, setup_cycle, release_delay, waits);
      check(!aborted, "access in the reset window aborted");
      if (setup_cycle == 1) begin
        check(waits == 1, $sformatf("%s, setup phase in cycle 1 after reset: %0d wait states, expected 1",
                                    what, waits));
      end else if (setup_cycle == 2) begin
        check(waits <= 1, $sformatf("%s, setup phase in cycle 2 after reset: %0d wait states, expected 0 or 1",
                                    what, waits));
      end else begin
        check(waits == 0, $sformatf("%s, setup phase in cycle 3 after reset: %0d wait states, expected 0",
                                    what, waits));
      end
      check_all_registers("after the reset-window access");
      model_settle();
    end
    done("reset_window");
  endtask

  // TABLE WRITE CUT BY A HARDWARE RESET
  // Table contents are kept across rst_n, so an rst_n that falls in the cycle of a table write may
  // drop the write enable but must leave the address and data at the table as they were after the
  // last clock edge. A macro that still takes the write then writes the entry firmware addressed.
  typedef struct packed {
    logic        we;
    logic [15:0] addr;
    logic [31:0] data;
  } table_port_t;

  function automatic table_port_t table_port(input table_e t);
    table_port_t port;
    case (t)
      TableCp: begin
        port.we   = u_dut.u_pmap.cp_ram_we;
        port.addr = 16'(u_dut.u_pmap.cp_ram_addr);
        port.data = 32'(u_dut.u_pmap.cp_ram_wdata);
      end
      TableTr: begin
        port.we   = u_dut.u_pmap.tr_ram_we;
        port.addr = 16'(u_dut.u_pmap.tr_ram_addr);
        port.data = 32'(u_dut.u_pmap.tr_ram_wdata);
      end
      TableSig: begin
        port.we   = u_dut.u_sig.ram_we;
        port.addr = 16'(u_dut.u_sig.ram_addr);
        port.data = u_dut.u_sig.tbl_wdata;
      end
      default: begin
        port.we   = u_dut.u_sig.tbl_grant && u_dut.u_sig.tbl_is_map && u_dut.u_sig.tbl_we;
        port.addr = u_dut.u_sig.tbl_addr;
        port.data = u_dut.u_sig.tbl_wdata;
      end
    endcase
    return port;
  endfunction

  task automatic test_table_reset(input int trials);
    table_port_t port_edge, port_reset;
    table_e      t;
    int          index;
    logic [31:0] data;
    logic        err;
    bit          seen;
    set_enable(1'b0);
    for (int trial = 0; trial < trials; trial++) begin
      t = table_e'(trial % 4);
      for (int n = 0; n < 4; n++) table_write(t, $urandom_range(0, table_length(t) - 1), 32'($urandom));
      index = $urandom_range(1, table_length(t) - 1);
      data  = 32'($urandom) | 32'h1;
      seen  = 1'b0;
      @(negedge clk);
      fork
        apb_write(table_base(t) + 16'(index * 4), data, 4'hF, err);
        begin
          for (int c = 0; c < 16 && !seen; c++) begin
            @(posedge clk);
            #1;
            seen = (table_port(t).we === 1'b1);
          end
          port_edge = table_port(t);
          #2 rst_n = 1'b0;
          #1 port_reset = table_port(t);
        end
      join
      check(seen, $sformatf("%s[%0d] write: no write enable at the table", table_name(t), index));
      check(port_reset.addr === port_edge.addr && port_reset.data === port_edge.data, $sformatf(
            "%s[%0d] write cut by rst_n: the table saw address 0x%04h data 0x%08h, then 0x%04h 0x%08h",
            table_name(t), index, port_edge.addr, port_edge.data, port_reset.addr, port_reset.data));
      tab_known[t][index] = 1'b0;
      psel    = 1'b0;
      penable = 1'b0;
      idle(3);
      model_reset();
      rst_n = 1'b1;
      idle(3);
      check_all_registers("after a table write cut by rst_n");
      model_settle();
      check_all_tables("after a table write cut by rst_n");
    end
    done("table_reset");
  endtask

  // PREAMBLE
  // Built as the specification's Preamble section gives it, with the default PRE_LEN (Lc 542,
  // Lb 482), no scrambler, and a carrier map and signatures drawn here.
  localparam int PreCells = 384;
  localparam int PreLc = 542;
  localparam int PreRms = 300;
  // +preamble_lead_in=N and +preamble_quiet (no noise at all) reproduce a failing preamble in other
  // forms; the checks stay the same.
  int           PreLeadIn = 6144;
  bit           PreQuiet = 1'b0;
  int           pre_bins[$];
  logic [ 63:0] pre_sig1[8];
  logic [255:0] pre_sig2[16];

  task automatic build_preamble(input int s1, input int s2);
    logic [ 31:0] map_word [32];
    logic [ 63:0] sig1     [8];
    logic [255:0] sig2     [16];
    int           active_bins     [$];
    int           pick;
    int           tmp;
    bit           bits     [PreCells];
    real          pre_cell [1024];
    real          cos_table[1024];
    real          sin_table[1024];
    real          part_re  [1024];
    real          part_im  [1024];
    real          power;
    real          scale;
    real          value_re;
    real          value_im;
    int           n;
    int           sample_re;
    int           sample_im;
    logic [ 31:0] word;

    // Carrier map: 384 of the bins 192 to 831.
    for (int b = 192; b < 832; b++) active_bins.push_back(b);
    for (int k = active_bins.size() - 1; k > 0; k--) begin
      pick = $urandom_range(0, k);
      tmp = active_bins[k];
      active_bins[k] = active_bins[pick];
      active_bins[pick] = tmp;
    end
    active_bins = active_bins[0:PreCells-1];
    active_bins.sort();
    for (int w = 0; w < 32; w++) map_word[w] = '0;
    foreach (active_bins[k]) map_word[active_bins[k]/32][active_bins[k]%32] = 1'b1;
    for (int w = 0; w < 32; w++) table_write(TableMap, w, map_word[w]);

    // Signatures, bit-interleaved into the table.
    for (int i = 0; i < 8; i++) sig1[i] = {$urandom, $urandom};
    for (int j = 0; j < 16; j++) begin
      for (int w = 0; w < 8; w++) sig2[j][32*w+:32] = $urandom;
    end
    for (int k = 0; k < 256; k++) begin
      word = '0;
      for (int i = 0; i < 8; i++) word[i] = (k < 64) ? sig1[i][k] : 1'b0;
      for (int j = 0; j < 16; j++) word[8+j] = sig2[j][k];
      table_write(TableSig, k, word);
    end

    // Differentially encoded cells; the scrambler is off (SIG_SCR = 0).
    for (int k = 0; k < PreCells; k++) begin
      if (k < 64) bits[k] = sig1[s1][k];
      else if (k < 320) bits[k] = sig2[s2][k-64];
      else bits[k] = sig1[s1][k-320];
    end
    for (int b = 0; b < 1024; b++) pre_cell[b] = 0.0;
    for (int k = 0; k < PreCells; k++) begin
      pre_cell[active_bins[k]] = (k == 0 ? 1.0 : pre_cell[active_bins[k-1]]) * (bits[k] ? -1.0 : 1.0);
    end

    // Part A, the inverse DFT with bin b at (b - 512)/1024 cycles per sample.
    for (int m = 0; m < 1024; m++) begin
      cos_table[m] = $cos(2.0 * 3.14159265358979323846 * m / 1024.0);
      sin_table[m] = $sin(2.0 * 3.14159265358979323846 * m / 1024.0);
    end
    power = 0.0;
    for (int m = 0; m < 1024; m++) begin
      part_re[m] = 0.0;
      part_im[m] = 0.0;
      for (int k = 0; k < PreCells; k++) begin
        n = ((active_bins[k] - 512) * m) & 1023;
        part_re[m] += pre_cell[active_bins[k]] * cos_table[n];
        part_im[m] += pre_cell[active_bins[k]] * sin_table[n];
      end
      power += part_re[m] * part_re[m] + part_im[m] * part_im[m];
    end
    scale = PreRms / $sqrt(power / 1024.0);

    // Parts C, A and B.
    sample_queue.delete();
    for (int t = 0; t < 2048; t++) begin
      if (t < PreLc) begin
        n = t;
      end else if (t < PreLc + 1024) begin
        n = t - PreLc;
      end else begin
        n = t - 1024;
      end
      value_re = part_re[n];
      value_im = part_im[n];
      if (t < PreLc || t >= PreLc + 1024) begin
        value_re = part_re[n] * cos_table[n] - part_im[n] * sin_table[n];
        value_im = part_re[n] * sin_table[n] + part_im[n] * cos_table[n];
      end
      sample_re = int'(value_re * scale);
      sample_im = int'(value_im * scale);
      if (sample_re > 2047) sample_re = 2047;
      if (sample_re < -2048) sample_re = -2048;
      if (sample_im > 2047) sample_im = 2047;
      if (sample_im < -2048) sample_im = -2048;
      sample_queue.push_back({12'(sample_im), 12'(sample_re)});
    end
    pre_bins = active_bins;
    for (int i = 0; i < 8; i++) pre_sig1[i] = sig1[i];
    for (int j = 0; j < 16; j++) pre_sig2[j] = sig2[j];
  endtask

  // With +preamble_dump=FILE the preamble's parameters and the samples around it are written for
  // an independent decode (dv/py/preamble_decode.py).
  task automatic dump_preamble(input int s1, input int s2);
    string              path;
    int                 fd;
    int                 first;
    logic signed [11:0] sample_re;
    logic signed [11:0] sample_im;
    if (!$value$plusargs("preamble_dump=%s", path)) return;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "# Generated by dv/regs/tb_regs.sv (+preamble_dump), read by dv/py/preamble_decode.py");
    $fdisplay(fd, "build %0d", BuildLog2);
    $fdisplay(fd, "lc %0d", PreLc);
    $fdisplay(fd, "start %0d", PreLeadIn);
    $fdisplay(fd, "s1 %0d", s1);
    $fdisplay(fd, "s2 %0d", s2);
    foreach (pre_bins[k]) $fdisplay(fd, "bin %0d", pre_bins[k]);
    for (int i = 0; i < 8; i++) $fdisplay(fd, "sig1 %0d %016h", i, pre_sig1[i]);
    for (int j = 0; j < 16; j++) $fdisplay(fd, "sig2 %0d %064h", j, pre_sig2[j]);
    // The samples around the preamble, from sample index "first" after ENABLE.
    first = (PreLeadIn > 256) ? PreLeadIn - 256 : 0;
    $fdisplay(fd, "first %0d", first);
    for (int k = first; k < PreLeadIn + 2048 + 256 && k < sample_queue.size(); k++) begin
      sample_re = sample_queue[k][11:0];
      sample_im = sample_queue[k][23:12];
      $fdisplay(fd, "sample %0d %0d", sample_re, sample_im);
    end
    $fclose(fd);
  endtask

  function automatic int noise_value();
    int sum = 0;
    if (PreQuiet) return 0;
    for (int k = 0; k < 12; k++) sum += $urandom_range(0, 20);
    return sum - 120;
  endfunction

  function automatic logic [23:0] noise_sample();
    return {12'(noise_value()), 12'(noise_value())};
  endfunction

  function automatic logic [23:0] add_noise(input logic [23:0] sample);
    logic signed [11:0] re = sample[11:0];
    logic signed [11:0] im = sample[23:12];
    int                 sum_re = int'(re) + noise_value();
    int                 sum_im = int'(im) + noise_value();
    if (sum_re > 2047) sum_re = 2047;
    if (sum_re < -2048) sum_re = -2048;
    if (sum_im > 2047) sum_im = 2047;
    if (sum_im < -2048) sum_im = -2048;
    return {12'(sum_im), 12'(sum_re)};
  endfunction

  // Each event with a counter sets its status bit and counts, so after both were cleared a set
  // bit and a nonzero count go together.
  task automatic counters_match_status(input logic [31:0] status, input string tag);
    logic [31:0] count;
    int          bits[4] = '{9, 2, 8, 4};  // WEAK, DECODE_ERR, PRE_BUSY, LOCK_LOST
    logic [15:0] addrs[4] = '{16'h248, 16'h24C, 16'h244, 16'h25C};
    for (int n = 0; n < 4; n++) begin
      reg_read(addrs[n], count);
      check(status[bits[n]] === (count != 0), $sformatf(
            "%s: IRQ_STATUS bit %0d is %b but %s is %0d", tag, bits[n], status[bits[n]],
            reg_name[word_of(addrs[n])], count));
    end
  endtask

  // irq against each status bit that is set, then its W1C.
  task automatic irq_per_bit(input string tag);
    logic [31:0] status;
    logic [31:0] after;
    reg_read(AddrIrqStatus, status);
    for (int b = 0; b < 10; b++) begin
      if (!status[b]) continue;
      reg_write(AddrIrqEnable, 32'h1 << b);
      irq_check(1'b1, $sformatf("%s: IRQ_STATUS bit %0d set and enabled", tag, b));
      reg_write(AddrIrqEnable, IrqAll & ~(32'h1 << b) & ~status);
      irq_check(1'b0, $sformatf("%s: IRQ_STATUS 0x%03h with only clear bits enabled", tag, status));
      reg_write(AddrIrqEnable, 32'h1 << b);
      apb_write_w1c(32'h1 << b, 4'hF);
      reg_read(AddrIrqStatus, after);
      check(after[b] === 1'b0, $sformatf("%s: W1C of bit %0d: IRQ_STATUS 0x%03h", tag, b, after));
      irq_check(1'b0, $sformatf("%s: after W1C of bit %0d", tag, b));
    end
    reg_write(AddrIrqEnable, 32'h0);
  endtask

  // TABLE ACCESS WHILE THE CORE RUNS
  // First with random samples inside the rate rule, then while a preamble is detected and
  // decoded, which reads the signature and preamble-map tables.
  task automatic busy_traffic(input int accesses, input bit write_sig_tables);
    int t;
    int index;
    for (int n = 0; n < accesses; n++) begin
      t = $urandom_range(0, 3);
      index = $urandom_range(0, table_length(table_e'(t)) - 1);
      if ($urandom_range(0, 1) == 0 && (write_sig_tables || t == TableCp || t == TableTr))
        table_write(table_e'(t), index, 32'($urandom));
      else table_check(table_e'(t), index, "busy");
      if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 20));
    end
  endtask

  task automatic test_busy_tables();
    logic [31:0] data;
    int          s1;
    int          s2;
    longint      stop;
    load_legal_config();
    reg_write(AddrTables, Large ? 32'h0200_0800 : 32'h0100_0200);
    set_enable(1'b1);
    sample_random = 1'b1;
    sample_mode   = 2;
    busy_traffic(1500, 1'b1);
    reg_read(AddrCntInOvf, data);
    check(data == 0, $sformatf("CNT_IN_OVF %0d after traffic inside the rate rule", data));
    samples_stop();
    set_enable(1'b0);

    // Preamble, twice: after the first decode a software reset, after the second ENABLE cleared, each
    // followed by an access in the cycle after the CTRL write's pready
    for (int pass = 0; pass < 2; pass++) begin
      s1 = $urandom_range(0, 7);
      s2 = $urandom_range(0, 15);
      build_preamble(s1, s2);
      reg_write(AddrSigScr, 32'h0);
      reg_write(AddrSizeMap0, 32'hBBBB_BBBB);
      reg_write(AddrSizeMap1, 32'hBBBB_BBBB);
      // Low noise around the preamble, about 20 dB below it. Setting ENABLE starts the data path as
      // a software reset does, and detection is armed about 3,072 samples later, so the preamble
      // waits twice that long.
      for (int k = 0; k < PreLeadIn; k++) sample_queue.push_front(noise_sample());
      for (int k = 0; k < 6000; k++) sample_queue.push_back(noise_sample());
      foreach (sample_queue[k]) begin
        if (k >= PreLeadIn && k < PreLeadIn + 2048) sample_queue[k] = add_noise(sample_queue[k]);
      end
      if (pass == 0) dump_preamble(s1, s2);
      set_enable(1'b1);
      reg_write(AddrIrqStatus, IrqAll);
      for (int c = 1; c < 8; c++) reg_write(16'(AddrCntInOvf + 4 * c), 32'h0);
      sample_mode = 3;
      stop = cyc + 7 * (PreLeadIn + 2048) + 40000;
      while (cyc < stop) busy_traffic(50, 1'b0);
      samples_stop();
      reg_read(AddrIrqStatus, data);
      $display("INFO preamble S1 %0d S2 %0d: IRQ_STATUS 0x%03h", s1, s2, data);
      check(data[1] === 1'b1 && data[2] === 1'b0 && data[9] === 1'b0, $sformatf(
            "preamble S1 %0d S2 %0d: IRQ_STATUS 0x%03h, expected DECODED and neither DECODE_ERR nor WEAK",
            s1, s2, data));
      counters_match_status(data, "after the preamble");
      reg_read(AddrPreFrac, data);
      $display("INFO PRE_FRAC 0x%08h (%0.3f preamble carriers)", data, $itor($signed(data)) / 4194304.0);
      reg_read(AddrPreIndex, data);
      $display("INFO PRE_INDEX %0d, preamble sent as samples %0d to %0d after ENABLE", data,
               PreLeadIn, PreLeadIn + 2047);
      reg_read(AddrSigResult, data);
      check(data[2:0] == 3'(s1) && data[7:4] == 4'(s2) && data[14:8] == 0 && data[24:16] == 0,
            $sformatf("SIG_RESULT 0x%08h, expected S1 %0d S2 %0d and distances 0", data, s1, s2));
      reg_read(AddrSigOffset, data);
      check(data[6:0] == 0 && data[19:16] == 4'd11 && data[20] && data[21], $sformatf(
            "SIG_OFFSET 0x%08h, expected offset 0, FFT log2 11, strong, size valid", data));
      reg_read(AddrState, data);
      check(data[2:0] == 3'd2 && data[15] && data[11:8] == 4'd11, $sformatf(
            "STATE 0x%08h after the decode, expected GUARD with size 11 known", data));
      irq_per_bit("after the preamble");
      if (pass == 0) begin
        ctrl_then_state(32'h3, 3'd1, "SOFT_RESET in GUARD");
      end else begin
        ctrl_then_state(32'h0, 3'd0, "ENABLE cleared in GUARD");
        model_enable(1'b0);
      end
      set_enable(1'b0);
    end
    check_all_tables("after busy traffic");
    $display("INFO largest table wait %0d, register wait %0d", max_table_wait, max_register_wait);
    done("busy_tables");
  endtask

  // ======================================================================================
  // MAIN
  // ======================================================================================
  string sections[$] = '{
      "power_on",
      "reset_values",
      "errors",
      "read_write",
      "tables",
      "enable",
      "overflow_irq",
      "same_cycle",
      "soft_reset",
      "hard_reset",
      "reset_window",
      "table_reset",
      "busy_tables",
      "final"
  };

  initial begin
    int unsigned assert_fail;
    void'($value$plusargs("preamble_lead_in=%d", PreLeadIn));
    PreQuiet = $test$plusargs("preamble_quiet");
    // A falling edge on rst_n before the first clock edge, whatever the initial state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    build_map();
    model_reset();
    for (int t = 0; t < 4; t++) for (int i = 0; i < 2048; i++) tab_known[t][i] = 1'b0;
    $display("INFO build FFT_MAX_LOG2 %0d", BuildLog2);
    @(negedge clk);
    test_power_on();
    test_reset_values();
    test_errors();
    test_read_write();
    test_tables();
    test_enable();
    test_overflow_irq();
    test_same_cycle();
    test_soft_reset();
    test_hard_reset(4);
    test_reset_window(18);
    test_table_reset(8);
    test_busy_tables();
    test_hard_reset(1);
    check_all_tables("final");
    done("final");

    foreach (sections[i]) begin
      check(section_done.exists(sections[i]), $sformatf("section %s did not run", sections[i]));
    end
    assert_fail = u_dut.u_apb_checker.fail_count + u_dut.u_apb_checker.seq_fail_count;
    check(assert_fail == 0, $sformatf("%0d APB checker failures", assert_fail));
    check(check_count > 10000, $sformatf("only %0d checks ran", check_count));
    $display("INFO %0d checks, %0d errors, largest table wait %0d, register wait %0d",
             check_count, error_count, max_table_wait, max_register_wait);
    if (error_count != 0) $fatal(1, "%0d checks failed", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// APB checker on the control port of every dln_top instance.
bind dln_top dln_apb_checker u_apb_checker (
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
    .m_axis_tvalid(m_axis_tvalid)
);
