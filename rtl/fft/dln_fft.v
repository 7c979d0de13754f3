// Memory-based FFT with two symbol buffers, delay-line and readout ports
module dln_fft #(
    parameter integer FFT_MAX_LOG2 = 15,
    parameter integer MIN_LOG2     = 10
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sw_rst,
    input  wire        sync_tracking,
    input  wire        sync_fill_valid,
    input  wire [14:0] sync_fill_addr,
    input  wire [23:0] sync_fill_data,
    input  wire        sync_fill_done,
    input  wire [47:0] sync_fill_desc,
    input  wire [ 1:0] sync_open,
    input  wire [ 1:0] sync_discard,
    input  wire        sync_miss_hold,
    input  wire        sync_miss_discard,
    input  wire [ 6:0] sync_slot_cancel,
    input  wire        pmap_own,  // pilot marking has taken the work buffer's symbol
    input  wire        gi_dl_en,
    input  wire        gi_dl_we,
    input  wire [15:0] gi_dl_addr,
    input  wire [23:0] gi_dl_wdata,
    output wire [23:0] fft_dl_rdata,
    output wire        fft_dl_ready,
    input  wire        sig_fft_req,
    output wire        fft_pre_active,
    output reg         fft_pre_done,
    output reg  [ 4:0] fft_pre_exp,
    output reg  [ 3:0] fft_cap_en,
    output reg  [ 3:0] fft_cap_we,
    output reg  [31:0] fft_cap_addr,
    output reg  [95:0] fft_cap_wdata,
    input  wire [95:0] cap_rdata,
    output wire        fft_work_valid,
    output wire [47:0] fft_work_desc,
    output reg         fft_work_abort,
    input  wire        fft_rd_en,
    input  wire [14:0] fft_rd_addr,
    output wire [23:0] fft_rd_data,
    input  wire        work_done,
    output reg         fft_drop,
    output reg         fft_tag,
    output reg         fft_tag_bank,
    output reg         fft_untag,
    output reg         fft_take,
    output reg  [ 6:0] fft_slot_free
);

  `include "dln_defs.vh"

  // WIDTHS
  localparam integer BANK_AW = FFT_MAX_LOG2 - 3;
  localparam integer BANK_DEPTH = 1 << BANK_AW;
  localparam integer WORD_W = 2 * DLN_CPLX_W;
  localparam integer POS_W = FFT_MAX_LOG2;
  localparam integer WADDR_W = FFT_MAX_LOG2 - 1;
  localparam integer METRIC_W = DLN_SAMPLE_W + 1;

  // BUFFER OWNERSHIP
  localparam [1:0] MODE_DL = 2'd0;  // both buffers are gi's delay line
  localparam [1:0] MODE_TRACK = 2'd1;  // fill and work buffers
  localparam [1:0] MODE_DRAIN = 2'd2;  // last work buffer finishing

  // WORK BUFFER STATES
  localparam [1:0] WORK_EMPTY = 2'd0;
  localparam [1:0] WORK_PENDING = 2'd1;
  localparam [1:0] WORK_TRANSFORM = 2'd2;
  localparam [1:0] WORK_VALID = 2'd3;

  // FUNCTIONS
  function [1:0] digit_sum;
    input [WADDR_W-1:0] addr;
    reg [1:0] sum;
    integer d;
    begin
      sum = 2'd0;
      for (d = 0; d < WADDR_W; d = d + 2) begin
        if (d + 1 < WADDR_W) begin
          sum = sum + addr[d+:2];
        end else begin
          sum = sum + {1'b0, addr[d]};
        end
      end
      digit_sum = sum;
    end
  endfunction

  // storage position of unshifted bin b in an n-point transform
  function [POS_W-1:0] bin_position;
    input [15:0] bin;
    input [3:0] log2;
    reg [3:0] even;
    reg [15:0] low;
    reg [15:0] rev;
    reg [15:0] top;
    integer d;
    begin
      even = {log2[3:1], 1'b0};
      low  = bin & ~(16'hffff << even);
      for (d = 0; d < 8; d = d + 1) begin
        rev[2*d+:2] = low[2*(7-d)+:2];
      end
      rev = rev >> (5'd16 - {1'b0, even});
      top = (bin >> (log2 - 4'd1)) & 16'd1;
      rev = log2[0] ? ((rev << 1) | top) : rev;
      bin_position = rev[POS_W-1:0];
    end
  endfunction

  function [METRIC_W-1:0] metric;
    input [DLN_CPLX_W-1:0] sample;
    reg [DLN_SAMPLE_W-1:0] mag_i;
    reg [DLN_SAMPLE_W-1:0] mag_q;
    begin
      mag_i = sample[DLN_SAMPLE_W-1] ? (~sample[DLN_SAMPLE_W-1:0] + 1'b1)
                                     : sample[DLN_SAMPLE_W-1:0];
      mag_q = sample[DLN_CPLX_W-1] ? (~sample[DLN_CPLX_W-1:DLN_SAMPLE_W] + 1'b1)
                                   : sample[DLN_CPLX_W-1:DLN_SAMPLE_W];
      // larger plus half the smaller never falls below the magnitude
      metric = (mag_i > mag_q) ? {1'b0, mag_i} + {2'b0, mag_q[DLN_SAMPLE_W-1:1]}
                               : {1'b0, mag_q} + {2'b0, mag_i[DLN_SAMPLE_W-1:1]};
    end
  endfunction

  // OWNERSHIP STATE
  reg [1:0] fft_mode_q;
  reg [1:0] fft_work_state_q;
  reg fft_fill_sel_q;  // fill buffer, the other one is the work buffer
  reg [DLN_DESC_W-1:0] fft_work_desc_q;
  reg [3:0] fft_work_log2_q;
  reg [METRIC_W-1:0] fft_work_metric_q;
  reg [METRIC_W-1:0] fft_fill_metric_q;
  reg fft_pre_served_q;

  wire work_buf = ~fft_fill_sel_q;

  // HELD SYMBOL
  // A held symbol is transformed but not offered until sync gives the verdict
  // on its frame. A discarded one is offered with the discard bit, so that
  // pmap releases the buffer without a cell.
  wire work_held = fft_work_desc_q[DLN_DESC_HOLD];
  wire work_bank = fft_work_desc_q[DLN_DESC_BANK];
  wire work_empty = fft_work_state_q == WORK_EMPTY;

  // The descriptor outlives a software reset, so the verdict also needs a
  // symbol in the buffer. Otherwise a stale hold bit would tag a bank use
  // that no symbol ends.
  wire held_verdict = work_held && !work_empty && !sync_open[work_bank] && !sync_miss_hold;
  wire held_discard = sync_discard[work_bank] || sync_miss_discard;

  // TAKE-BACK
  // A symbol behind a preamble off its expected start that sync takes back is
  // made unread while its readout has not started, and its readout is
  // aborted once it has. Held symbols were never tagged.
  localparam integer SLOT_SPAN = 1 << DLN_DESC_SLOT_W;
  wire [DLN_DESC_SLOT_W-1:0] work_slot = fft_work_desc_q[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W];
  wire [SLOT_SPAN-1:0] slot_cancel = {{(SLOT_SPAN - DLN_SLOTS) {1'b0}}, sync_slot_cancel};
  wire work_readable = !fft_work_desc_q[DLN_DESC_DISCARD] || fft_work_desc_q[DLN_DESC_WARM];
  wire take_hit = slot_cancel[work_slot];

  // FILL INPUT
  // addresses past the buffer are dropped
  wire fill_in_range = {1'b0, sync_fill_addr} < (16'd1 << POS_W);
  wire dl_in_range = {1'b0, gi_dl_addr} < (17'd1 << (POS_W + 1));
  reg fill_valid_q;
  reg fill_buf_q;
  reg [POS_W-1:0] fill_pos_q;
  reg [DLN_CPLX_W-1:0] fill_data_q;
  reg fill_done_q;
  reg [DLN_DESC_W-1:0] fill_desc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_done_q  <= 1'b0;
    end else if (sw_rst) begin
      fill_valid_q <= 1'b0;
      fill_done_q  <= 1'b0;
    end else begin
      fill_valid_q <= sync_fill_valid && fill_in_range && (fft_mode_q == MODE_TRACK);
      fill_done_q  <= sync_fill_done && (fft_mode_q == MODE_TRACK);
    end
  end

  always @(posedge clk) begin
    if (sync_fill_valid) begin
      fill_buf_q  <= fft_fill_sel_q;
      fill_pos_q  <= sync_fill_addr[POS_W-1:0];
      fill_data_q <= sync_fill_data;
    end
    if (sync_fill_done) begin
      fill_desc_q <= sync_fill_desc;
    end
  end

  wire [METRIC_W-1:0] fill_metric = fill_valid_q ? metric(fill_data_q) : {METRIC_W{1'b0}};

  // SIZE OF THE FILLED SYMBOL
  wire [3:0] fill_log2_raw = fill_desc_q[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W];
  wire [4:0] fill_log2_wide = {1'b0, fill_log2_raw};
  wire [3:0] fill_log2 = (fill_log2_wide < MIN_LOG2[4:0]) ? MIN_LOG2[3:0] :
                         (fill_log2_wide > FFT_MAX_LOG2[4:0]) ? FFT_MAX_LOG2[3:0] : fill_log2_raw;

  // ENGINE
  wire eng_busy;
  wire eng_pre_mode;
  wire eng_done;
  wire [4:0] eng_exp;
  wire [3:0] eng_bank_en;
  wire eng_bank_we;
  wire [4*BANK_AW-1:0] eng_bank_addr;
  wire [4*WORD_W-1:0] eng_bank_wdata;
  reg [4*WORD_W-1:0] eng_bank_rdata;

  wire swap = fill_done_q;
  wire sym_pending = fft_work_state_q == WORK_PENDING;
  // A preamble takes the idle engine first. The pending symbol then starts in
  // the cycle after, while the served preamble's request is still masked.
  wire eng_pre_start = sig_fft_req && !fft_pre_served_q && !eng_busy;
  wire eng_sym_start = sym_pending && !eng_busy && !eng_pre_start && !swap;
  wire eng_abort = swap && (fft_work_state_q == WORK_TRANSFORM);
  wire eng_sym_active = eng_busy && !eng_pre_mode;
  wire take_now = take_hit && !swap && (fft_work_state_q != WORK_EMPTY) && work_readable;
  wire take_abort = take_now && (fft_work_state_q == WORK_VALID) && !work_held;

  dln_fft_engine #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_rst        (sw_rst),
      .eng_abort     (eng_abort),
      .eng_sym_start (eng_sym_start),
      .eng_sym_log2  (fft_work_log2_q),
      .eng_sym_metric(fft_work_metric_q),
      .eng_pre_start (eng_pre_start),
      .eng_busy      (eng_busy),
      .eng_pre_mode  (eng_pre_mode),
      .eng_done      (eng_done),
      .eng_exp       (eng_exp),
      .eng_bank_en   (eng_bank_en),
      .eng_bank_we   (eng_bank_we),
      .eng_bank_addr (eng_bank_addr),
      .eng_bank_wdata(eng_bank_wdata),
      .eng_bank_rdata(eng_bank_rdata)
  );

  // OWNERSHIP AND WORK BUFFER CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_mode_q        <= MODE_DL;
      fft_work_state_q  <= WORK_EMPTY;
      fft_fill_sel_q    <= 1'b0;
      fft_work_desc_q   <= {DLN_DESC_W{1'b0}};
      fft_work_log2_q   <= 4'd0;
      fft_work_metric_q <= {METRIC_W{1'b0}};
      fft_fill_metric_q <= {METRIC_W{1'b0}};
      fft_pre_served_q  <= 1'b0;
      fft_pre_done      <= 1'b0;
      fft_pre_exp       <= 5'd0;
      fft_work_abort    <= 1'b0;
      fft_drop          <= 1'b0;
      fft_tag           <= 1'b0;
      fft_tag_bank      <= 1'b0;
      fft_untag         <= 1'b0;
      fft_take          <= 1'b0;
    end else if (sw_rst) begin
      fft_mode_q        <= MODE_DL;
      fft_work_state_q  <= WORK_EMPTY;
      fft_fill_metric_q <= {METRIC_W{1'b0}};
      fft_pre_served_q  <= 1'b0;
      fft_pre_done      <= 1'b0;
      fft_work_abort    <= 1'b0;
      fft_drop          <= 1'b0;
      fft_tag           <= 1'b0;
      fft_untag         <= 1'b0;
      fft_take          <= 1'b0;
    end else begin
      fft_pre_done   <= 1'b0;
      fft_work_abort <= 1'b0;
      fft_drop       <= 1'b0;
      fft_tag        <= 1'b0;
      fft_untag      <= 1'b0;
      fft_take       <= 1'b0;

      // ownership
      case (fft_mode_q)
        MODE_DL: begin
          if (sync_tracking) begin
            fft_mode_q <= MODE_TRACK;
          end
        end
        MODE_TRACK: begin
          if (!sync_tracking) begin
            fft_mode_q <= MODE_DRAIN;
          end
        end
        default: begin
          if (sync_tracking) begin
            fft_mode_q <= MODE_TRACK;
          end else if (fft_work_state_q == WORK_EMPTY) begin
            fft_mode_q <= MODE_DL;
          end
        end
      endcase

      // fill metric of the current fill buffer
      if (swap || fft_mode_q == MODE_DL) begin
        fft_fill_metric_q <= {METRIC_W{1'b0}};
      end else begin
        fft_fill_metric_q <= fft_fill_metric_q | fill_metric;
      end

      // work buffer
      if (swap) begin
        fft_fill_sel_q    <= ~fft_fill_sel_q;
        fft_work_state_q  <= WORK_PENDING;
        fft_work_desc_q   <= fill_desc_q;
        fft_work_log2_q   <= fill_log2;
        fft_work_metric_q <= fft_fill_metric_q | fill_metric;
        fft_drop          <= fft_work_state_q != WORK_EMPTY;
        fft_work_abort    <= (fft_work_state_q == WORK_VALID) && !work_held;
      end else if (eng_sym_start) begin
        fft_work_state_q <= WORK_TRANSFORM;
      end else if (eng_done && !eng_pre_mode && fft_work_state_q == WORK_TRANSFORM) begin
        fft_work_state_q <= WORK_VALID;
        fft_work_desc_q[DLN_DESC_EXP_LSB+:DLN_EXP_W] <= eng_exp;
      end else if (work_done && fft_work_state_q == WORK_VALID) begin
        fft_work_state_q <= WORK_EMPTY;
      end

      // verdict on a held symbol
      if (!swap && held_verdict && !take_now) begin
        fft_work_desc_q[DLN_DESC_HOLD] <= 1'b0;
        if (held_discard) begin
          fft_work_desc_q[DLN_DESC_DISCARD] <= 1'b1;
        end else begin
          fft_tag      <= 1'b1;
          fft_tag_bank <= work_bank;
        end
      end

      // take-back, the tag bank reused for the untag
      if (take_abort) begin
        fft_work_state_q <= WORK_EMPTY;
        fft_work_abort   <= 1'b1;
        fft_take         <= 1'b1;
      end else if (take_now) begin
        fft_work_desc_q[DLN_DESC_HOLD]    <= 1'b0;
        fft_work_desc_q[DLN_DESC_DISCARD] <= 1'b1;
        fft_work_desc_q[DLN_DESC_WARM]    <= 1'b0;
        fft_untag                         <= !work_held;
        fft_tag_bank                      <= work_bank;
      end

      // preamble transform
      if (eng_done && eng_pre_mode) begin
        fft_pre_done     <= 1'b1;
        fft_pre_exp      <= eng_exp;
        fft_pre_served_q <= 1'b1;
      end else if (!sig_fft_req) begin
        fft_pre_served_q <= 1'b0;
      end
    end
  end

  // SLOT RELEASE
  // A symbol that leaves the work buffer before pmap has taken it ends here,
  // and pmap or a later unit releases the others.
  wire [DLN_SLOTS-1:0] work_slot_hot = {{(DLN_SLOTS - 1) {1'b0}}, 1'b1} << work_slot;
  wire [DLN_SLOTS-1:0] fill_slot_hot = {{(DLN_SLOTS - 1) {1'b0}}, 1'b1} <<
      sync_fill_desc[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W];
  wire work_leaves = (swap && (fft_work_state_q != WORK_EMPTY)) || take_abort ||
      (work_done && (fft_work_state_q == WORK_VALID));
  wire fill_lost = sync_fill_done && (fft_mode_q != MODE_TRACK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_slot_free <= {DLN_SLOTS{1'b0}};
    end else if (sw_rst) begin
      fft_slot_free <= {DLN_SLOTS{1'b0}};
    end else begin
      fft_slot_free <= ((work_leaves && !pmap_own) ? work_slot_hot : {DLN_SLOTS{1'b0}}) |
          (fill_lost ? fill_slot_hot : {DLN_SLOTS{1'b0}});
    end
  end

  assign fft_work_valid = (fft_work_state_q == WORK_VALID) && !work_held;
  assign fft_work_desc  = fft_work_desc_q;
  assign fft_pre_active = eng_busy && eng_pre_mode;

  // READOUT AND DELAY-LINE REQUEST
  wire req_dl = (fft_mode_q == MODE_DL) && gi_dl_en && dl_in_range;
  wire req_rd = (fft_mode_q != MODE_DL) && fft_rd_en && fft_work_valid && !swap;
  wire [15:0] rd_bin = {1'b0, fft_rd_addr} ^ (16'd1 << (fft_work_log2_q - 4'd1));
  wire [POS_W-1:0] rd_pos = bin_position(rd_bin, fft_work_log2_q);
  wire [POS_W-1:0] req_pos = req_dl ? gi_dl_addr[POS_W-1:0] : rd_pos;
  wire req_buf = req_dl ? gi_dl_addr[POS_W] : work_buf;

  reg acc_valid_s1;
  reg acc_we_s1;
  reg acc_dl_s1;
  reg acc_buf_s1;
  reg [1:0] acc_bank_s1;
  reg [BANK_AW-1:0] acc_addr_s1;
  reg acc_half_s1;
  reg [DLN_CPLX_W-1:0] acc_wdata_s1;
  reg acc_valid_s2;
  reg acc_dl_s2;
  reg acc_buf_s2;
  reg [1:0] acc_bank_s2;
  reg acc_half_s2;
  reg acc_dl_s3;
  reg [DLN_CPLX_W-1:0] acc_rdata_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s1 <= 1'b0;
      acc_we_s1    <= 1'b0;
      acc_valid_s2 <= 1'b0;
      acc_dl_s3    <= 1'b0;
    end else if (sw_rst) begin
      acc_valid_s1 <= 1'b0;
      acc_we_s1    <= 1'b0;
      acc_valid_s2 <= 1'b0;
      acc_dl_s3    <= 1'b0;
    end else begin
      acc_valid_s1 <= req_dl || req_rd;
      acc_we_s1    <= req_dl && gi_dl_we;
      acc_valid_s2 <= acc_valid_s1 && !acc_we_s1;
      acc_dl_s3    <= acc_valid_s2 && acc_dl_s2;
    end
  end

  always @(posedge clk) begin
    if (req_dl || req_rd) begin
      acc_dl_s1    <= req_dl;
      acc_buf_s1   <= req_buf;
      acc_bank_s1  <= digit_sum(req_pos[POS_W-1:1]);
      acc_addr_s1  <= req_pos[POS_W-1:3];
      acc_half_s1  <= req_pos[0];
      acc_wdata_s1 <= gi_dl_wdata;
    end
    if (acc_valid_s1) begin
      acc_dl_s2   <= acc_dl_s1;
      acc_buf_s2  <= acc_buf_s1;
      acc_bank_s2 <= acc_bank_s1;
      acc_half_s2 <= acc_half_s1;
    end
  end

  // SYMBOL BUFFERS
  wire [1:0] fill_bank = digit_sum(fill_pos_q[POS_W-1:1]);
  wire [WORD_W-1:0] buf_rdata[0:7];
  reg [7:0] bank_en;
  reg [7:0] bank_we;
  reg [BANK_AW-1:0] bank_addr[0:7];
  reg [WORD_W-1:0] bank_wmask[0:7];
  reg [WORD_W-1:0] bank_wdata[0:7];

  // per-source requests, one-hot by construction
  reg [7:0] src_fill;
  reg [7:0] src_port;
  reg [7:0] src_engine;
  integer b;

  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      src_fill[b] = fill_valid_q && (fill_buf_q == b[2]) && (fill_bank == b[1:0]);
      src_port[b] = acc_valid_s1 && (acc_buf_s1 == b[2]) && (acc_bank_s1 == b[1:0]);
      src_engine[b] = eng_sym_active && (work_buf == b[2]) && eng_bank_en[b[1:0]];

      bank_en[b] = src_fill[b] || src_port[b] || src_engine[b];
      if (src_fill[b]) begin
        bank_we[b] = 1'b1;
        bank_addr[b] = fill_pos_q[POS_W-1:3];
        bank_wmask[b] = fill_pos_q[0] ? {{DLN_CPLX_W{1'b1}}, {DLN_CPLX_W{1'b0}}}
                                      : {{DLN_CPLX_W{1'b0}}, {DLN_CPLX_W{1'b1}}};
        bank_wdata[b] = {fill_data_q, fill_data_q};
      end else if (src_port[b]) begin
        bank_we[b] = acc_we_s1;
        bank_addr[b] = acc_addr_s1;
        bank_wmask[b] = acc_half_s1 ? {{DLN_CPLX_W{1'b1}}, {DLN_CPLX_W{1'b0}}}
                                    : {{DLN_CPLX_W{1'b0}}, {DLN_CPLX_W{1'b1}}};
        bank_wdata[b] = {acc_wdata_s1, acc_wdata_s1};
      end else begin
        bank_we[b]    = eng_bank_we;
        bank_addr[b]  = eng_bank_addr[BANK_AW*b[1:0]+:BANK_AW];
        bank_wmask[b] = {WORD_W{1'b1}};
        bank_wdata[b] = eng_bank_wdata[WORD_W*b[1:0]+:WORD_W];
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      dln_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr[bank]),
          .wmask(bank_wmask[bank]),
          .wdata(bank_wdata[bank]),
          .rdata(buf_rdata[bank])
      );
    end
  endgenerate

  // READ DATA
  wire [WORD_W-1:0] acc_word = buf_rdata[{acc_buf_s2, acc_bank_s2}];

  always @(posedge clk) begin
    if (acc_valid_s2) begin
      acc_rdata_s3 <= acc_half_s2 ? acc_word[WORD_W-1:DLN_CPLX_W] : acc_word[DLN_CPLX_W-1:0];
    end
  end

  assign fft_rd_data  = acc_rdata_s3;
  assign fft_dl_rdata = acc_dl_s3 ? acc_rdata_s3 : {DLN_CPLX_W{1'b0}};
  assign fft_dl_ready = fft_mode_q == MODE_DL;

  // ENGINE DATA AND CAPTURE BANKS
  integer k;

  always @* begin
    fft_cap_en    = 4'd0;
    fft_cap_we    = 4'd0;
    fft_cap_addr  = 32'd0;
    fft_cap_wdata = 96'd0;
    for (k = 0; k < 4; k = k + 1) begin
      if (eng_pre_mode) begin
        eng_bank_rdata[WORD_W*k+:WORD_W] = {
          {DLN_CPLX_W{1'b0}}, cap_rdata[DLN_CPLX_W*k+:DLN_CPLX_W]
        };
      end else begin
        eng_bank_rdata[WORD_W*k+:WORD_W] = buf_rdata[{work_buf, k[1:0]}];
      end
      if (fft_pre_active) begin
        fft_cap_en[k] = eng_bank_en[k];
        fft_cap_we[k] = eng_bank_en[k] && eng_bank_we;
        fft_cap_addr[DLN_CAP_ADDR_W*k+:DLN_CAP_ADDR_W] = eng_bank_addr[BANK_AW*k+:DLN_CAP_ADDR_W];
        fft_cap_wdata[DLN_CPLX_W*k+:DLN_CPLX_W] = eng_bank_wdata[WORD_W*k+:DLN_CPLX_W];
      end
    end
  end

endmodule
