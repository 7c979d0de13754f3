// APB4 register file, table apertures, shadow banks, counters and interrupt
module dln_csr #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire [15:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,

    // CONTROL AND CONFIGURATION
    output wire             sw_rst,
    output wire [32*16-1:0] cfg_acq,
    output wire [32*18-1:0] cfg_sym0,
    output wire [32*18-1:0] cfg_sym1,
    input  wire             sync_adopt,
    input  wire             sync_adopt_bank,

    // SYMBOLS PER BANK
    input  wire       sync_tag,
    input  wire       sync_tag_bank,
    input  wire       fft_tag,
    input  wire       fft_tag_bank,
    input  wire       fft_untag,
    input  wire       pmap_drop_end,
    input  wire       pmap_drop_bank,
    input  wire       pmap_drop_held,
    input  wire       fdi_end,
    input  wire       fdi_end_bank,
    input  wire       cfg_err_bank,
    output wire [1:0] csr_bank_busy,

    // TABLE PORTS
    output wire        tbl_pmap_req,
    output wire        tbl_pmap_we,
    output wire [15:0] tbl_pmap_addr,
    output wire [31:0] tbl_pmap_wdata,
    input  wire        tbl_pmap_ack,
    input  wire [31:0] tbl_pmap_rdata,
    output wire        tbl_sig_req,
    output wire        tbl_sig_we,
    output wire [15:0] tbl_sig_addr,
    output wire [31:0] tbl_sig_wdata,
    input  wire        tbl_sig_ack,
    input  wire [31:0] tbl_sig_rdata,

    // UNIT STATUS AND EVENTS
    input wire        fe_ovf,
    input wire [31:0] sig_index,
    input wire [31:0] pre_cap_frac,
    input wire        pre_busy_miss,
    input wire        sig_done,
    input wire [ 2:0] sig_s1,
    input wire [ 3:0] sig_s2,
    input wire [ 6:0] sig_dist1,
    input wire [ 8:0] sig_dist2,
    input wire [ 6:0] sig_int_offset,
    input wire [ 3:0] sig_size_log2,
    input wire        sig_strong,
    input wire        sig_size_ok,
    input wire        gi_frac_valid,
    input wire [31:0] gi_frac_word,
    input wire [ 3:0] gi_fft_log2,
    input wire [ 2:0] gi_guard_entry,
    input wire [14:0] gi_guard_len,
    input wire [11:0] gi_nsym,
    input wire [ 2:0] gi_known,
    input wire [ 2:0] sync_state,
    input wire        sync_lock,
    input wire        sync_lock_lost,
    input wire        sync_frame,
    input wire        sync_pre_miss,
    input wire        out_sym_end,
    input wire [31:0] trk_freq_word,
    input wire [15:0] trk_phase_word,
    input wire [23:0] trk_rate_word,
    input wire        trk_search_done,
    input wire        trk_cp_no_pair,
    input wire [ 6:0] trk_int_offset,
    input wire        pmap_count_err,
    input wire        pmap_cfg_err,
    input wire [ 5:0] pmap_cfg_cause,
    input wire        chest_cfg_err,
    input wire        fdi_drop_sym,
    input wire [15:0] fdi_drop_cells,
    input wire        fdi_count_err,
    input wire        fdi_cfg_err,

    // MER, LOSS OF LOCK AND STATISTICS
    input wire [15:0] trk_mer,
    input wire        trk_mer_valid,
    input wire [ 2:0] sync_lock_cause
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  // REGISTER COUNTS
  localparam integer ACQ_REGS = DLN_ACQ_WORDS;
  localparam integer SYM_REGS = DLN_SYM_WORDS - 1;
  localparam integer CNT_REGS = 11;
  localparam integer CFGERR_W = 7;
  localparam [15:0] STATUS_LAST = DLN_REG_PRE_INDEX;
  localparam [15:0] CNT_LAST = DLN_REG_CNT_PRE_MISS;
  localparam [DLN_IRQ_W-1:0] IRQ_MASK = {DLN_IRQ_W{1'b1}};
  localparam [31:0] STATE_RESET = 32'hFFF0_0B00;  // IDLE, INIT's reset values, 4,095 symbols

  // counter order, by address
  localparam integer CNT_IN_OVF = 0;
  localparam integer CNT_PRE_BUSY = 1;
  localparam integer CNT_WEAK = 2;
  localparam integer CNT_DECODE_ERR = 3;
  localparam integer CNT_MISMATCH = 4;
  localparam integer CNT_DROP_SYM = 5;
  localparam integer CNT_DROP_CELL = 6;
  localparam integer CNT_LOCK_LOST = 7;
  localparam integer CNT_SYM_OUT = 8;
  localparam integer CNT_FRAMES = 9;
  localparam integer CNT_PRE_MISS = 10;

  // table apertures
  localparam integer TBL_CP_END = {16'h0, DLN_TBL_CP_BASE} + 4 * DLN_CP_MAX;
  localparam integer TBL_TR_END = {16'h0, DLN_TBL_TR_BASE} + 4 * DLN_TR_MAX;
  localparam integer TBL_SIG_END = {16'h0, DLN_TBL_SIG_BASE} + 4 * DLN_TBL_SIG_WORDS;
  localparam integer TBL_PMAP_END = {16'h0, DLN_TBL_PMAP_BASE} + 4 * DLN_TBL_PMAP_WORDS;
  localparam integer ACQ_END = {16'h0, DLN_ACQ_BASE} + 4 * ACQ_REGS;
  localparam integer SYM_END = {16'h0, DLN_SYM_BASE} + 4 * SYM_REGS;

  // FIELD MASKS AND RESET VALUES
  function [31:0] acq_mask;
    input integer word;
    begin
      case (word)
        DLN_A_INIT: acq_mask = 32'h0000_0F7F;
        DLN_A_GI01, DLN_A_GI23, DLN_A_GI45, DLN_A_GI67: acq_mask = 32'h07FF_07FF;
        DLN_A_PRE_LEN: acq_mask = 32'h07FF_07FF;
        DLN_A_PRE_THR: acq_mask = 32'hFFFF_FF1F;
        DLN_A_SIG: acq_mask = 32'h7DFF_7F3F;
        DLN_A_NP2: acq_mask = 32'h00FF_FFFF;
        DLN_A_TRACK: acq_mask = 32'h00FF_FFFF;
        DLN_A_TRK: acq_mask = 32'hFFFF_F33F;
        DLN_A_MER_CTRL: acq_mask = 32'hFFFF_FF0F;
        default: acq_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  function [31:0] acq_reset;
    input integer word;
    begin
      case (word)
        DLN_A_INIT: acq_reset = 32'h0000_010B;
        DLN_A_GI01, DLN_A_GI23, DLN_A_GI45, DLN_A_GI67: acq_reset = 32'h0000_0020;
        DLN_A_PRE_LEN: acq_reset = 32'h01E2_021E;
        DLN_A_PRE_THR: acq_reset = 32'h0040_300A;
        DLN_A_SIG: acq_reset = 32'h0C50_2820;
        DLN_A_NP2: acq_reset = 32'h0011_1111;
        DLN_A_SYNC: acq_reset = 32'h0000_0804;
        DLN_A_TRACK: acq_reset = DLN_TRACK_RESET;
        DLN_A_TRK: acq_reset = DLN_TRK_RESET;
        DLN_A_MER_CTRL: acq_reset = DLN_MER_CTRL_RESET;
        default: acq_reset = 32'h0000_0000;
      endcase
    end
  endfunction

  function [31:0] sym_mask;
    input integer word;
    begin
      case (word)
        DLN_S_PILOT: sym_mask = 32'h013F_1F3F;
        DLN_S_CARRIERS: sym_mask = 32'h7FFF_7FFF;
        DLN_S_SPOFF: sym_mask = 32'h0000_7FFF;
        DLN_S_CELLS: sym_mask = 32'h7FFF_7FFF;
        DLN_S_TABLES: sym_mask = 32'h03FF_0FFF;
        DLN_S_LFSR_LEN: sym_mask = 32'h0000_1F1F;
        DLN_S_CHEST: sym_mask = 32'h0000_3F77;
        DLN_S_FDI: sym_mask = 32'h0000_001F;
        DLN_S_FDI_TAPS: sym_mask = 32'h3FFF_3FFF;
        DLN_S_PERM_E1, DLN_S_PERM_O1: sym_mask = 32'h00FF_FFFF;
        default: sym_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  // APB DECODE
  wire apb_setup = psel & ~penable;
  wire apb_access = psel & penable;
  wire [15:0] apb_word = {paddr[15:2], 2'b00};
  wire [31:0] apb_word_ext = {16'h0, apb_word};
  wire [3:0] apb_acq_index = paddr[5:2] - DLN_ACQ_BASE[5:2];
  wire [4:0] apb_sym_index = paddr[6:2] - DLN_SYM_BASE[6:2];
  wire [3:0] apb_cnt_index = paddr[5:2] - DLN_REG_CNT_IN_OVF[5:2];

  wire dec_ctrl = (apb_word <= DLN_REG_CFG_ERR);
  wire dec_acq = (apb_word >= DLN_ACQ_BASE) && (apb_word_ext < ACQ_END);
  wire dec_sym = (apb_word >= DLN_SYM_BASE) && (apb_word_ext < SYM_END);
  wire dec_status = (apb_word >= DLN_REG_STATE) && (apb_word <= STATUS_LAST);
  wire dec_cnt = (apb_word >= DLN_REG_CNT_IN_OVF) && (apb_word <= CNT_LAST);
  wire dec_mer = (apb_word == DLN_REG_MER) || (apb_word == DLN_REG_LOCK_CAUSE);
  wire dec_ro = (apb_word == DLN_REG_ID) || (apb_word == DLN_REG_CFG_ERR) || dec_status || dec_mer;
  wire dec_reg = dec_ctrl | dec_acq | dec_sym | dec_status | dec_cnt | dec_mer;
  wire        dec_pmap = ((apb_word >= DLN_TBL_CP_BASE) && (apb_word_ext < TBL_CP_END)) ||
                         ((apb_word >= DLN_TBL_TR_BASE) && (apb_word_ext < TBL_TR_END));
  wire        dec_sig = ((apb_word >= DLN_TBL_SIG_BASE) && (apb_word_ext < TBL_SIG_END)) ||
                        ((apb_word >= DLN_TBL_PMAP_BASE) && (apb_word_ext < TBL_PMAP_END));
  wire dec_err = ~(dec_reg | dec_pmap | dec_sig) | (dec_ro & pwrite);
  wire dec_now = dec_reg | dec_err;

  // APB RESPONSE
  reg csr_pready_q;
  reg csr_pslverr_q;
  reg [31:0] csr_prdata_q;
  reg csr_reg_access_q;  // current transfer completes without table
  reg csr_pmap_req_q;
  reg csr_sig_req_q;
  reg csr_tbl_we_q;
  reg [15:0] csr_tbl_addr_q;
  reg [31:0] csr_tbl_wdata_q;
  reg [31:0] csr_read_value;

  // An access whose setup phase fell inside reset starts in its access phase
  // and so completes with one wait state.
  reg  csr_started_q;
  wire apb_start = (apb_setup | (apb_access & ~csr_started_q)) & ~csr_pmap_req_q & ~csr_sig_req_q;

  // A CTRL write is taken when it starts and completes with one wait state, in
  // which its reset acts.
  wire ctrl_start = apb_start & pwrite & (apb_word == DLN_REG_CTRL);
  reg  csr_ctrl_wait_q;

  wire tbl_done = (csr_pmap_req_q & tbl_pmap_ack) | (csr_sig_req_q & tbl_sig_ack);
  wire [31:0] tbl_rdata = csr_pmap_req_q ? tbl_pmap_rdata : tbl_sig_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_pready_q     <= 1'b0;
      csr_pslverr_q    <= 1'b0;
      csr_prdata_q     <= 32'h0;
      csr_reg_access_q <= 1'b0;
      csr_started_q    <= 1'b0;
    end else begin
      csr_pready_q  <= 1'b0;
      csr_pslverr_q <= 1'b0;
      if (csr_pready_q) begin
        csr_started_q <= 1'b0;
      end
      if (apb_start) begin
        csr_started_q    <= 1'b1;
        csr_reg_access_q <= dec_now;
        if (dec_now) begin
          csr_pready_q  <= ~ctrl_start;
          csr_pslverr_q <= dec_err;
          csr_prdata_q  <= (pwrite || dec_err) ? 32'h0 : csr_read_value;
        end
      end else if (csr_ctrl_wait_q) begin
        csr_pready_q <= 1'b1;
      end else if (tbl_done) begin
        csr_pready_q <= 1'b1;
        csr_prdata_q <= csr_tbl_we_q ? 32'h0 : tbl_rdata;
      end
    end
  end

  // TABLE REQUEST
  // Reset at a clock edge: these reach the table RAMs' enables, which must not
  // move between the fall of rst_n and the next edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      csr_pmap_req_q <= 1'b0;
      csr_sig_req_q  <= 1'b0;
      csr_tbl_we_q   <= 1'b0;
    end else if (apb_start && !dec_now) begin
      csr_pmap_req_q <= dec_pmap;
      csr_sig_req_q  <= dec_sig;
      csr_tbl_we_q   <= pwrite;
    end else if (!csr_ctrl_wait_q && tbl_done) begin
      csr_pmap_req_q <= 1'b0;
      csr_sig_req_q  <= 1'b0;
    end
  end

  // The table address and data have no reset and change only where a request
  // is taken.
  always @(posedge clk) begin
    if (apb_start && !dec_now) begin
      csr_tbl_addr_q  <= apb_word;
      csr_tbl_wdata_q <= pwdata;
    end
  end

  assign pready         = csr_pready_q;
  assign pslverr        = csr_pslverr_q;
  assign prdata         = csr_prdata_q;

  assign tbl_pmap_req   = csr_pmap_req_q;
  assign tbl_pmap_we    = csr_tbl_we_q;
  assign tbl_pmap_addr  = csr_tbl_addr_q;
  assign tbl_pmap_wdata = csr_tbl_wdata_q;
  assign tbl_sig_req    = csr_sig_req_q;
  assign tbl_sig_we     = csr_tbl_we_q;
  assign tbl_sig_addr   = csr_tbl_addr_q;
  assign tbl_sig_wdata  = csr_tbl_wdata_q;

  // REGISTER WRITE STROBES
  wire        wr_commit = apb_access & csr_pready_q & csr_reg_access_q & pwrite & ~csr_pslverr_q;
  wire [31:0] wr_bytes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire        wr_irq_status = wr_commit & (apb_word == DLN_REG_IRQ_STATUS);
  wire        wr_irq_enable = wr_commit & (apb_word == DLN_REG_IRQ_ENABLE);
  wire        wr_acq = wr_commit & dec_acq;
  wire        wr_sym = wr_commit & dec_sym;
  wire        wr_cnt = wr_commit & dec_cnt;

  // CONTROL
  // The software reset and ENABLE leave csr from flops only, so that no APB
  // input reaches another unit in the cycle it arrives.
  reg         csr_enable_q;
  reg         csr_soft_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ctrl_wait_q  <= 1'b0;
      csr_enable_q     <= 1'b0;
      csr_soft_reset_q <= 1'b0;
    end else begin
      csr_ctrl_wait_q  <= ctrl_start;
      csr_soft_reset_q <= ctrl_start & pstrb[0] & pwdata[DLN_CTRL_SOFT_RESET];
      if (ctrl_start && pstrb[0]) begin
        csr_enable_q <= pwdata[DLN_CTRL_ENABLE];
      end
    end
  end

  assign sw_rst = ~csr_enable_q | csr_soft_reset_q;

  // ACQUISITION REGISTERS
  reg [32*ACQ_REGS-1:0] csr_acq_q;

  genvar word;
  generate
    for (word = 0; word < ACQ_REGS; word = word + 1) begin : g_acq
      wire [31:0] acq_write_mask = wr_bytes & acq_mask(word);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_acq_q[32*word+:32] <= acq_reset(word);
        end else if (wr_acq && (apb_acq_index == word)) begin
          csr_acq_q[32*word+:32] <= (csr_acq_q[32*word+:32] & ~acq_write_mask) |
              (pwdata & acq_write_mask);
        end
      end
    end
  endgenerate

  assign cfg_acq = csr_acq_q;

  // SYMBOL REGISTERS AND SHADOW BANKS
  reg [32*SYM_REGS-1:0] csr_live_q;
  reg [32*SYM_REGS-1:0] csr_bank0_q;
  reg [32*SYM_REGS-1:0] csr_bank1_q;

  wire adopt_bank0 = sync_adopt & ~sw_rst & ~sync_adopt_bank;
  wire adopt_bank1 = sync_adopt & ~sw_rst & sync_adopt_bank;

  // SYMBOLS IN USE PER BANK
  // A symbol is counted from its tag to its end: written whole, dropped or
  // refused at fdi, its last warm carrier at fdi, dropped or taken back at
  // pmap, made unread by fft, or refused by pmap for its configuration.
  // A held symbol that pmap drops was never tagged.
  localparam integer USE_W = 4;
  reg [USE_W-1:0] csr_use_q[0:1];
  integer use_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_use_q[0] <= {USE_W{1'b0}};
      csr_use_q[1] <= {USE_W{1'b0}};
    end else if (sw_rst) begin
      csr_use_q[0] <= {USE_W{1'b0}};
      csr_use_q[1] <= {USE_W{1'b0}};
    end else begin
      for (use_bank = 0; use_bank < 2; use_bank = use_bank + 1) begin
        csr_use_q[use_bank] <= csr_use_q[use_bank]
            + {{(USE_W - 1) {1'b0}}, sync_tag && (sync_tag_bank == use_bank[0])}
            + {{(USE_W - 1) {1'b0}}, fft_tag && (fft_tag_bank == use_bank[0])}
            - {{(USE_W - 1) {1'b0}}, fft_untag && (fft_tag_bank == use_bank[0])}
            - {{(USE_W - 1) {1'b0}}, pmap_drop_end && !pmap_drop_held && (pmap_drop_bank == use_bank[0])}
            - {{(USE_W - 1) {1'b0}}, fdi_end && (fdi_end_bank == use_bank[0])}
            - {{(USE_W - 1) {1'b0}}, pmap_cfg_err && (cfg_err_bank == use_bank[0])};
      end
    end
  end

  assign csr_bank_busy = {csr_use_q[1] != {USE_W{1'b0}}, csr_use_q[0] != {USE_W{1'b0}}};

  generate
    for (word = 0; word < SYM_REGS; word = word + 1) begin : g_sym
      wire [31:0] sym_write_mask = wr_bytes & sym_mask(word);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_live_q[32*word+:32] <= 32'h0;
        end else if (wr_sym && (apb_sym_index == word)) begin
          csr_live_q[32*word+:32] <= (csr_live_q[32*word+:32] & ~sym_write_mask) |
              (pwdata & sym_write_mask);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          csr_bank0_q[32*word+:32] <= 32'h0;
          csr_bank1_q[32*word+:32] <= 32'h0;
        end else begin
          if (adopt_bank0) begin
            csr_bank0_q[32*word+:32] <= csr_live_q[32*word+:32];
          end
          if (adopt_bank1) begin
            csr_bank1_q[32*word+:32] <= csr_live_q[32*word+:32];
          end
        end
      end
    end
  endgenerate

  assign cfg_sym0 = {32'h0, csr_bank0_q};
  assign cfg_sym1 = {32'h0, csr_bank1_q};

  // EVENTS
  reg csr_lock_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_lock_q <= 1'b0;
    end else begin
      csr_lock_q <= sync_lock;
    end
  end

  wire                 decode_strong = sig_done & sig_strong;
  wire [DLN_IRQ_W-1:0] irq_events;
  wire [ CFGERR_W-1:0] cfg_causes;

  assign cfg_causes = ({CFGERR_W{pmap_cfg_err}} & {1'b0, pmap_cfg_cause}) |
      ({CFGERR_W{chest_cfg_err}} & (7'd1 << DLN_CFGERR_GRID)) |
      ({CFGERR_W{fdi_cfg_err}} & (7'd1 << DLN_CFGERR_FDI)) |
      ({CFGERR_W{trk_cp_no_pair}} & (7'd1 << DLN_CFGERR_CP_PAIR));

  assign irq_events[DLN_IRQ_IN_OVF] = fe_ovf;
  assign irq_events[DLN_IRQ_DECODED] = decode_strong & sig_size_ok;
  assign irq_events[DLN_IRQ_DECODE_ERR] = decode_strong & ~sig_size_ok;
  assign irq_events[DLN_IRQ_LOCK] = sync_lock & ~csr_lock_q;
  assign irq_events[DLN_IRQ_LOCK_LOST] = sync_lock_lost;
  assign irq_events[DLN_IRQ_CFG_ERR] = pmap_cfg_err | chest_cfg_err | fdi_cfg_err | trk_cp_no_pair;
  assign irq_events[DLN_IRQ_MISMATCH] = pmap_count_err | fdi_count_err;
  assign irq_events[DLN_IRQ_OUT_DROP] = fdi_drop_sym;
  assign irq_events[DLN_IRQ_PRE_BUSY] = pre_busy_miss;
  assign irq_events[DLN_IRQ_WEAK] = sig_done & ~sig_strong;

  // INTERRUPT STATUS, ENABLE AND CONFIGURATION ERRORS
  // An event in the cycle of a write-one-to-clear keeps its bit set.
  reg [DLN_IRQ_W-1:0] csr_irq_status_q;
  reg [DLN_IRQ_W-1:0] csr_irq_enable_q;
  reg [CFGERR_W-1:0] csr_cfg_err_q;
  wire [DLN_IRQ_W-1:0] irq_clear = {DLN_IRQ_W{wr_irq_status}} & pwdata[DLN_IRQ_W-1:0] &
      wr_bytes[DLN_IRQ_W-1:0];
  wire [DLN_IRQ_W-1:0] irq_enable_mask = wr_bytes[DLN_IRQ_W-1:0] & IRQ_MASK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq_status_q <= {DLN_IRQ_W{1'b0}};
      csr_irq_enable_q <= {DLN_IRQ_W{1'b0}};
      csr_cfg_err_q    <= {CFGERR_W{1'b0}};
    end else begin
      csr_irq_status_q <= (csr_irq_status_q & ~irq_clear) | irq_events;
      if (wr_irq_enable) begin
        csr_irq_enable_q <= (csr_irq_enable_q & ~irq_enable_mask) |
            (pwdata[DLN_IRQ_W-1:0] & irq_enable_mask);
      end
      csr_cfg_err_q <= (csr_cfg_err_q & ~{CFGERR_W{irq_clear[DLN_IRQ_CFG_ERR]}}) | cfg_causes;
    end
  end

  assign irq = |(csr_irq_status_q & csr_irq_enable_q);

  // COUNTERS
  wire [CNT_REGS-1:0] cnt_clear;
  wire [        31:0] cnt_value [0:CNT_REGS-1];

  // event counters; each event is counted once (pmap and fdi both see a
  // mismatched symbol, and fdi, which drops it, counts it)
  wire [CNT_REGS-1:0] cnt_event;
  assign cnt_event[CNT_IN_OVF]     = fe_ovf;
  assign cnt_event[CNT_PRE_BUSY]   = pre_busy_miss;
  assign cnt_event[CNT_WEAK]       = irq_events[DLN_IRQ_WEAK];
  assign cnt_event[CNT_DECODE_ERR] = irq_events[DLN_IRQ_DECODE_ERR];
  assign cnt_event[CNT_MISMATCH]   = fdi_count_err;
  assign cnt_event[CNT_DROP_SYM]   = fdi_drop_sym;
  assign cnt_event[CNT_DROP_CELL]  = fdi_drop_sym;
  assign cnt_event[CNT_LOCK_LOST]  = sync_lock_lost;
  assign cnt_event[CNT_SYM_OUT]    = out_sym_end;
  assign cnt_event[CNT_FRAMES]     = sync_frame;
  assign cnt_event[CNT_PRE_MISS]   = sync_pre_miss;

  genvar counter;
  generate
    for (counter = 0; counter < CNT_REGS; counter = counter + 1) begin : g_cnt
      assign cnt_clear[counter] = wr_cnt & (apb_cnt_index == counter);

      // the cell counter adds a symbol's count, the others one per event
      if (counter == CNT_DROP_CELL) begin : g_cells
        dln_csr_counter #(
            .INC_W(16)
        ) u_counter (
            .clk      (clk),
            .rst_n    (rst_n),
            .clear    (cnt_clear[counter]),
            .increment(cnt_event[counter] ? fdi_drop_cells : 16'h0),
            .count    (cnt_value[counter])
        );
      end else begin : g_events
        dln_csr_counter #(
            .INC_W(1)
        ) u_counter (
            .clk      (clk),
            .rst_n    (rst_n),
            .clear    (cnt_clear[counter]),
            .increment(cnt_event[counter]),
            .count    (cnt_value[counter])
        );
      end
    end
  endgenerate

  // MER AND LOSS-OF-LOCK CAUSE
  reg [31:0] stat_read_value;

  always @(*) begin
    case (apb_word)
      DLN_REG_MER: stat_read_value = {15'h0, trk_mer_valid, trk_mer};
      default:     stat_read_value = {29'h0, sync_lock_cause};
    endcase
  end

  // READBACK CAPTURE
  reg [31:0] csr_pre_frac_q;
  reg [31:0] csr_pre_index_q;
  reg [31:0] csr_sig_result_q;
  reg [31:0] csr_sig_offset_q;
  reg [31:0] csr_gi_frac_q;
  reg [ 6:0] csr_trk_offset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_pre_frac_q   <= 32'h0;
      csr_pre_index_q  <= 32'h0;
      csr_sig_result_q <= 32'h0;
      csr_sig_offset_q <= 32'h0;
      csr_gi_frac_q    <= 32'h0;
      csr_trk_offset_q <= 7'h0;
    end else begin
      if (sig_done) begin
        csr_pre_frac_q   <= pre_cap_frac;
        csr_pre_index_q  <= sig_index;
        csr_sig_result_q <= {7'h0, sig_dist2, 1'b0, sig_dist1, sig_s2, 1'b0, sig_s1};
        csr_sig_offset_q <= {10'h0, sig_size_ok, sig_strong, sig_size_log2, 9'h0, sig_int_offset};
      end
      if (gi_frac_valid) begin
        csr_gi_frac_q <= gi_frac_word;
      end
      if (trk_search_done) begin
        csr_trk_offset_q <= trk_int_offset;
      end
    end
  end

  // READ MUX
  // zero words pad the indexed reads to whole powers of two
  wire [32*16-1:0] acq_read = csr_acq_q;
  wire [32*32-1:0] sym_read = {{(32 * (32 - SYM_REGS)) {1'b0}}, csr_live_q};
  wire [32*16-1:0] cnt_read;

  genvar cnt_word;
  generate
    for (cnt_word = 0; cnt_word < 16; cnt_word = cnt_word + 1) begin : g_cnt_read
      if (cnt_word < CNT_REGS) begin : g_used
        assign cnt_read[32*cnt_word+:32] = cnt_value[cnt_word];
      end else begin : g_pad
        assign cnt_read[32*cnt_word+:32] = 32'h0;
      end
    end
  endgenerate
  // STATE SNAPSHOT
  // sync's state is registered from gi's known bits, so gi's fields are
  // delayed by the same cycle to be read with it. A software reset loads the
  // controller's initial values at once, because an access in the next cycle
  // must see its result.
  reg  [11:0] state_nsym_q;
  reg  [ 2:0] state_known_q;
  reg  [ 2:0] state_guard_q;
  reg  [ 3:0] state_log2_q;
  wire [ 6:0] state_init = csr_acq_q[32*DLN_A_INIT+:7];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_nsym_q  <= 12'hFFF;
      state_known_q <= 3'b000;
      state_guard_q <= 3'd0;
      state_log2_q  <= 4'd11;
    end else if (sw_rst) begin
      state_nsym_q  <= 12'hFFF;
      state_known_q <= 3'b000;
      state_guard_q <= state_init[DLN_A_INIT_GI_LSB+:3];
      state_log2_q  <= state_init[DLN_A_INIT_LOG2_LSB+:4];
    end else begin
      state_nsym_q  <= gi_nsym;
      state_known_q <= gi_known;
      state_guard_q <= gi_guard_entry;
      state_log2_q  <= gi_fft_log2;
    end
  end

  // sync passes through IDLE for one cycle after a software reset; while
  // enabled that cycle already reads as SEARCH
  wire [ 2:0] state_shown = !csr_enable_q ? DLN_ST_IDLE :
                            (sync_state == DLN_ST_IDLE) ? DLN_ST_SEARCH : sync_state;
  wire [31:0] state_live = {
    state_nsym_q,
    2'b00,
    state_known_q,
    state_guard_q,
    state_log2_q,
    3'b000,
    sync_lock,
    1'b0,
    state_shown
  };

  // At a loss of lock sync shows GUARD two cycles before the controller's
  // cleared values reach the snapshot. STATE keeps its last word until the
  // state and the KNOWN bits agree again, so that no read mixes two states.
  reg [2:0] state_known_implied;
  reg [31:0] state_held_q;

  always @(*) begin
    case (state_shown)
      DLN_ST_SEARCH: state_known_implied = 3'b000;
      DLN_ST_GUARD:  state_known_implied = 3'b001;
      DLN_ST_FRAME:  state_known_implied = 3'b011;
      default:       state_known_implied = 3'b111;
    endcase
  end

  wire        state_agree = (state_shown == DLN_ST_IDLE) || (state_known_q == state_known_implied);
  wire [31:0] state_word = state_agree ? state_live : state_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_held_q <= STATE_RESET;
    end else begin
      state_held_q <= state_word;
    end
  end

  always @(*) begin
    csr_read_value = 32'h0;
    if (dec_acq) begin
      csr_read_value = acq_read[32*apb_acq_index+:32];
    end else if (dec_sym) begin
      csr_read_value = sym_read[32*apb_sym_index+:32];
    end else if (dec_cnt) begin
      csr_read_value = cnt_read[32*apb_cnt_index+:32];
    end else if (dec_mer) begin
      csr_read_value = stat_read_value;
    end else begin
      case (apb_word)
        DLN_REG_ID:         csr_read_value = DLN_ID_VALUE | FFT_MAX_LOG2;
        DLN_REG_CTRL:       csr_read_value = {31'h0, csr_enable_q};
        DLN_REG_IRQ_STATUS: csr_read_value = {{(32 - DLN_IRQ_W) {1'b0}}, csr_irq_status_q};
        DLN_REG_IRQ_ENABLE: csr_read_value = {{(32 - DLN_IRQ_W) {1'b0}}, csr_irq_enable_q};
        DLN_REG_CFG_ERR:    csr_read_value = {{(32 - CFGERR_W) {1'b0}}, csr_cfg_err_q};
        DLN_REG_STATE:      csr_read_value = state_word;
        DLN_REG_GUARD_LEN:  csr_read_value = {17'h0, gi_guard_len};
        DLN_REG_FREQ_WORD:  csr_read_value = trk_freq_word;
        DLN_REG_PHASE_WORD: csr_read_value = {16'h0, trk_phase_word};
        DLN_REG_RATE_WORD:  csr_read_value = {{8{trk_rate_word[23]}}, trk_rate_word};
        DLN_REG_PRE_FRAC:   csr_read_value = csr_pre_frac_q;
        DLN_REG_SIG_RESULT: csr_read_value = csr_sig_result_q;
        DLN_REG_SIG_OFFSET: csr_read_value = csr_sig_offset_q;
        DLN_REG_GI_FRAC:    csr_read_value = csr_gi_frac_q;
        DLN_REG_TRK_OFFSET: csr_read_value = {25'h0, csr_trk_offset_q};
        DLN_REG_PRE_INDEX:  csr_read_value = csr_pre_index_q;
        default:            csr_read_value = 32'h0;
      endcase
    end
  end

  // pprot carries no meaning for this slave
  wire unused_ok = &{1'b0, pprot, paddr[1:0], 1'b0};

endmodule
