// Radix-4 butterfly engine with shift-add twiddles and block floating point
module dln_fft_engine #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          sw_rst,
    input  wire                          eng_abort,
    input  wire                          eng_sym_start,
    input  wire [                   3:0] eng_sym_log2,
    input  wire [                  12:0] eng_sym_metric,
    input  wire                          eng_pre_start,
    output wire                          eng_busy,
    output wire                          eng_pre_mode,
    output wire                          eng_done,
    output wire [                   4:0] eng_exp,
    output reg  [                   3:0] eng_bank_en,
    output reg                           eng_bank_we,
    output reg  [4*(FFT_MAX_LOG2-3)-1:0] eng_bank_addr,
    output reg  [                 191:0] eng_bank_wdata,
    input  wire [                 191:0] eng_bank_rdata
);

  `include "dln_defs.vh"

  // WIDTHS
  localparam integer BANK_AW = FFT_MAX_LOG2 - 3;
  localparam integer BASE_W = FFT_MAX_LOG2 - 1;
  localparam integer COUNT_W = FFT_MAX_LOG2 - 3;
  localparam integer WORD_W = 2 * DLN_CPLX_W;
  localparam integer MANT_W = DLN_SAMPLE_W;
  localparam integer METRIC_W = MANT_W + 1;
  localparam integer TW_FRAC = 15;
  localparam integer TW_ANGLE_W = 16;
  localparam integer TW_ITER = 16;
  localparam integer TW_PER_STAGE = 2;
  localparam integer TW_LAT = (TW_ITER + TW_PER_STAGE - 1) / TW_PER_STAGE + 2;
  localparam integer PRE_COUNT_MAX = 255;  // 1K preamble, 256 words per capture bank
  localparam integer PRE_FIRST_S = 8;

  // PIPELINE STAGES
  // A pair is read when its first entry reaches ST_RD and written when its
  // second entry reaches ST_WR, nine cycles later. Pairs leave the generator
  // every other cycle, so the odd distance makes every bank cycle a read or a
  // write, never both. The read waits for the twiddles.
  localparam integer ST_RD = TW_LAT - 3;
  localparam integer ST_RDATA = ST_RD + 1;
  localparam integer ST_BF_A = ST_RD + 2;
  localparam integer ST_BF_B = ST_RD + 3;
  localparam integer ST_MUL = ST_RD + 4;
  localparam integer ST_COMB = ST_RD + 5;
  localparam integer ST_ROUND = ST_RD + 6;
  localparam integer ST_OUT = ST_RD + 7;
  localparam integer ST_WR = ST_RD + 8;
  localparam integer PIPE_D = ST_WR + 1;

  // PASS TYPES
  localparam [2:0] PASS_R4 = 3'd0;
  localparam [2:0] PASS_R4_LAST = 3'd1;  // radix-4 on sample bits 1:0
  localparam [2:0] PASS_R2 = 3'd2;
  localparam [2:0] PASS_PRE = 3'd3;  // radix-4 on the capture banks
  localparam [2:0] PASS_SCAN = 3'd4;  // capture-bank maximum

  // STATES
  localparam [2:0] ENG_IDLE = 3'd0;
  localparam [2:0] ENG_SETUP = 3'd1;
  localparam [2:0] ENG_GEN = 3'd2;
  localparam [2:0] ENG_DRAIN = 3'd3;
  localparam [2:0] ENG_DONE = 3'd4;

  // FUNCTIONS
  function [1:0] digit_sum;
    input [BASE_W-1:0] addr;
    reg [1:0] sum;
    integer d;
    begin
      sum = 2'd0;
      for (d = 0; d < BASE_W; d = d + 2) begin
        if (d + 1 < BASE_W) begin
          sum = sum + addr[d+:2];
        end else begin
          sum = sum + {1'b0, addr[d]};
        end
      end
      digit_sum = sum;
    end
  endfunction

  // bank address of group word g, the word address without its low digit
  function [BANK_AW-1:0] group_address;
    input [BANK_AW-1:0] base_address;
    input [1:0] group;
    input [BANK_AW-1:0] gbit0;
    input [BANK_AW-1:0] gbit1;
    begin
      group_address = base_address | (group[0] ? gbit0 : {BANK_AW{1'b0}})
                    | (group[1] ? gbit1 : {BANK_AW{1'b0}});
    end
  endfunction

  // group bit at word bit pos, as seen in the bank address
  function [BANK_AW-1:0] group_bit;
    input [3:0] pos;
    begin
      group_bit = (pos < 4'd2) ? {BANK_AW{1'b0}} : ({{(BANK_AW - 1) {1'b0}}, 1'b1} << (pos - 4'd2));
    end
  endfunction

  localparam integer LEADING_IN_W = METRIC_W;
  localparam integer LEADING_PLACE_W = 4;
  `include "dln_leading_one.vh"

  // CONTROL STATE
  reg [2:0] eng_state_q;
  reg eng_pre_q;
  reg eng_scan_q;
  reg [3:0] eng_log2_q;
  reg signed [4:0] eng_s_q;
  reg [2:0] eng_type_q;
  reg eng_swap_q;
  reg [BASE_W-1:0] eng_lowmask_q;
  reg [BANK_AW-1:0] eng_gbit0_q;
  reg [BANK_AW-1:0] eng_gbit1_q;
  reg [COUNT_W-1:0] eng_count_max_q;
  reg [COUNT_W-1:0] eng_count_q;
  reg eng_slot_q;
  reg [3:0] eng_twshift_q;
  reg [4:0] eng_shift_q;  // right shift of the product, TW_FRAC plus the pass shift
  reg signed [6:0] eng_exp_q;
  reg [METRIC_W-1:0] eng_metric_q;
  reg [METRIC_W-1:0] eng_acc_q;

  reg [PIPE_D-1:0] pipe_rd_q;
  reg [PIPE_D-1:0] pipe_bf_q;
  reg [PIPE_D-1:0] pipe_wr_q;
  reg [PIPE_D-1:0] pipe_slot_q;
  reg [PIPE_D-1:0] pipe_scan_q;
  reg [PIPE_D-1:0] pipe_notw_q;
  reg [BASE_W-1:0] pipe_base_q[0:PIPE_D-1];
  reg [1:0] pipe_bank_q[0:PIPE_D-1];

  wire eng_kill = sw_rst | eng_abort;
  wire pipe_empty = ~|(pipe_rd_q | pipe_bf_q | pipe_wr_q);

  // PASS SETUP
  reg [2:0] setup_type;
  reg [3:0] setup_z;
  reg setup_swap;
  reg [3:0] setup_hb;
  reg setup_last;
  reg signed [6:0] setup_shift;
  reg signed [6:0] setup_floor;

  always @* begin
    if (eng_pre_q) begin
      setup_type = eng_scan_q ? PASS_SCAN : PASS_PRE;
    end else if (eng_s_q > 0) begin
      setup_type = PASS_R4;
    end else if (eng_s_q == 0) begin
      setup_type = PASS_R4_LAST;
    end else begin
      setup_type = PASS_R2;
    end

    case (setup_type)
      PASS_R4:  setup_z = eng_s_q[3:0] - 4'd1;
      PASS_PRE: setup_z = eng_s_q[3:0];
      default:  setup_z = 4'd0;
    endcase
    setup_swap = (setup_type == PASS_R4) && !eng_s_q[0];

    // The metric bounds the magnitude, which a radix-4 pass grows at most
    // 4 times and a radix-2 pass 2 times.
    // Small data are scaled up, and the last pass brings the exponent back
    // to zero or above, so that the symbol exponent is never negative.
    setup_hb = leading_one(eng_metric_q);
    setup_last = (setup_type == PASS_R4_LAST) || (setup_type == PASS_R2)
               || (setup_type == PASS_PRE && eng_s_q == 5'sd0);
    if (setup_type == PASS_SCAN) begin
      setup_shift = 7'sd0;
    end else if (setup_type == PASS_R2) begin
      setup_shift = $signed({3'd0, setup_hb}) - 7'sd9;
    end else begin
      setup_shift = $signed({3'd0, setup_hb}) - 7'sd8;
    end
    setup_floor = setup_last ? -eng_exp_q : -7'sd15 - eng_exp_q;
    if (setup_shift < setup_floor) begin
      setup_shift = setup_floor;
    end
  end

  // ENGINE STATE MACHINE
  wire gen_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q     <= ENG_IDLE;
      eng_pre_q       <= 1'b0;
      eng_scan_q      <= 1'b0;
      eng_log2_q      <= 4'd0;
      eng_s_q         <= 5'sd0;
      eng_type_q      <= PASS_R4;
      eng_swap_q      <= 1'b0;
      eng_lowmask_q   <= {BASE_W{1'b0}};
      eng_gbit0_q     <= {BANK_AW{1'b0}};
      eng_gbit1_q     <= {BANK_AW{1'b0}};
      eng_count_max_q <= {COUNT_W{1'b0}};
      eng_count_q     <= {COUNT_W{1'b0}};
      eng_slot_q      <= 1'b0;
      eng_twshift_q   <= 4'd0;
      eng_shift_q     <= 5'd0;
      eng_exp_q       <= 7'sd0;
      eng_metric_q    <= {METRIC_W{1'b0}};
    end else if (eng_kill) begin
      eng_state_q <= ENG_IDLE;
      eng_pre_q   <= 1'b0;
      eng_scan_q  <= 1'b0;
      eng_slot_q  <= 1'b0;
    end else begin
      case (eng_state_q)
        ENG_IDLE: begin
          if (eng_pre_start) begin
            eng_state_q  <= ENG_SETUP;
            eng_pre_q    <= 1'b1;
            eng_scan_q   <= 1'b1;
            eng_s_q      <= PRE_FIRST_S[4:0];
            eng_exp_q    <= 7'sd0;
            eng_metric_q <= {METRIC_W{1'b0}};
          end else if (eng_sym_start) begin
            eng_state_q  <= ENG_SETUP;
            eng_pre_q    <= 1'b0;
            eng_scan_q   <= 1'b0;
            eng_log2_q   <= eng_sym_log2;
            eng_s_q      <= $signed({1'b0, eng_sym_log2}) - 5'sd2;
            eng_exp_q    <= 7'sd0;
            eng_metric_q <= eng_sym_metric;
          end
        end

        ENG_SETUP: begin
          eng_state_q <= ENG_GEN;
          eng_type_q <= setup_type;
          eng_swap_q <= setup_swap;
          eng_lowmask_q <= ~({BASE_W{1'b1}} << setup_z);
          eng_gbit0_q <= group_bit(setup_swap ? setup_z + 4'd1 : setup_z);
          eng_gbit1_q <= group_bit(setup_swap ? setup_z : setup_z + 4'd1);
          eng_count_max_q <= eng_pre_q ? PRE_COUNT_MAX[COUNT_W-1:0]
                                       : ~({COUNT_W{1'b1}} << (eng_log2_q - 4'd3));
          eng_count_q <= {COUNT_W{1'b0}};
          eng_slot_q <= 1'b0;
          eng_twshift_q <= 4'd14 - eng_s_q[3:0];
          eng_shift_q <= TW_FRAC[4:0] + setup_shift[4:0];
          eng_exp_q <= eng_exp_q + setup_shift;
        end

        ENG_GEN: begin
          if (eng_type_q != PASS_SCAN) begin
            eng_slot_q <= ~eng_slot_q;
          end
          if (eng_type_q == PASS_SCAN || eng_slot_q) begin
            eng_count_q <= eng_count_q + 1'b1;
          end
          if (gen_last) begin
            eng_state_q <= ENG_DRAIN;
          end
        end

        ENG_DRAIN: begin
          if (pipe_empty) begin
            eng_metric_q <= eng_acc_q;
            if (eng_type_q == PASS_SCAN) begin
              eng_scan_q  <= 1'b0;
              eng_state_q <= ENG_SETUP;
            end else if (eng_type_q == PASS_R4) begin
              eng_s_q     <= eng_s_q - 5'sd2;
              eng_state_q <= ENG_SETUP;
            end else if (eng_type_q == PASS_PRE && eng_s_q != 5'sd0) begin
              eng_s_q     <= eng_s_q - 5'sd2;
              eng_state_q <= ENG_SETUP;
            end else begin
              eng_state_q <= ENG_DONE;
            end
          end
        end

        default: begin
          eng_state_q <= ENG_IDLE;
          eng_pre_q   <= 1'b0;
        end
      endcase
    end
  end

  assign eng_busy     = eng_state_q != ENG_IDLE;
  assign eng_pre_mode = eng_pre_q;
  assign eng_done     = eng_state_q == ENG_DONE;
  assign eng_exp      = eng_exp_q[4:0];

  // ADDRESS GENERATOR
  wire gen_active = eng_state_q == ENG_GEN;
  wire gen_scan = eng_type_q == PASS_SCAN;
  wire [BASE_W-1:0] gen_count = {{(BASE_W - COUNT_W) {1'b0}}, eng_count_q};
  wire [BASE_W-1:0]  gen_base = gen_scan ? gen_count
                              : (((gen_count & ~eng_lowmask_q) << 2) | (gen_count & eng_lowmask_q));
  reg [BASE_W-1:0] gen_j;
  wire gen_twiddled = (eng_type_q == PASS_R4) || (eng_type_q == PASS_PRE);
  wire [TW_ANGLE_W-1:0] gen_angle1;
  wire [TW_ANGLE_W-1:0] gen_unit;

  always @* begin
    if (eng_type_q == PASS_R4) begin
      gen_j = ((gen_count & eng_lowmask_q) << 1) | {{(BASE_W - 1) {1'b0}}, eng_slot_q};
    end else if (eng_type_q == PASS_PRE) begin
      gen_j = gen_count & eng_lowmask_q;
    end else begin
      gen_j = {BASE_W{1'b0}};
    end
  end

  assign gen_last   = gen_active && (eng_count_q == eng_count_max_q) && (gen_scan || eng_slot_q);
  assign gen_unit   = {{(TW_ANGLE_W - BASE_W) {1'b0}}, gen_j} << eng_twshift_q;
  assign gen_angle1 = gen_unit;

  // PIPELINE CONTROL
  integer st;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_rd_q   <= {PIPE_D{1'b0}};
      pipe_bf_q   <= {PIPE_D{1'b0}};
      pipe_wr_q   <= {PIPE_D{1'b0}};
      pipe_slot_q <= {PIPE_D{1'b0}};
      pipe_scan_q <= {PIPE_D{1'b0}};
      pipe_notw_q <= {PIPE_D{1'b0}};
    end else if (eng_kill) begin
      pipe_rd_q   <= {PIPE_D{1'b0}};
      pipe_bf_q   <= {PIPE_D{1'b0}};
      pipe_wr_q   <= {PIPE_D{1'b0}};
      pipe_scan_q <= {PIPE_D{1'b0}};
    end else begin
      pipe_rd_q <= {pipe_rd_q[PIPE_D-2:0], gen_active && (gen_scan || !eng_slot_q)};
      pipe_bf_q <= {
        pipe_bf_q[PIPE_D-2:0], gen_active && !gen_scan && (!eng_slot_q || eng_type_q != PASS_PRE)
      };
      pipe_wr_q <= {pipe_wr_q[PIPE_D-2:0], gen_active && !gen_scan && eng_slot_q};
      pipe_slot_q <= {pipe_slot_q[PIPE_D-2:0], eng_slot_q};
      pipe_scan_q <= {pipe_scan_q[PIPE_D-2:0], gen_active && gen_scan};
      pipe_notw_q <= {pipe_notw_q[PIPE_D-2:0], !gen_twiddled || (gen_j == {BASE_W{1'b0}})};
    end
  end

  always @(posedge clk) begin
    pipe_base_q[0] <= gen_base;
    pipe_bank_q[0] <= digit_sum(gen_base);
    for (st = 1; st < PIPE_D; st = st + 1) begin
      pipe_base_q[st] <= pipe_base_q[st-1];
      pipe_bank_q[st] <= pipe_bank_q[st-1];
    end
  end

  // DATAPATH
  wire [METRIC_W-1:0] out_metric;
  wire [METRIC_W-1:0] scan_metric;
  wire [4*WORD_W-1:0] wr_q;

  dln_fft_butterfly #(
      .TW_ITER     (TW_ITER),
      .TW_PER_STAGE(TW_PER_STAGE)
  ) u_butterfly (
      .clk        (clk),
      .rst_n      (rst_n),
      .pass_type  (eng_type_q),
      .pass_swap  (eng_swap_q),
      .pass_shift (eng_shift_q),
      .tw_start   (pipe_bf_q[0]),
      .tw_unit    (gen_angle1),
      .rd_capture (pipe_rd_q[ST_RDATA]),
      .rd_bank    (pipe_bank_q[ST_RDATA]),
      .bank_rdata (eng_bank_rdata),
      .in_valid   (pipe_bf_q[ST_BF_A]),
      .in_slot    (pipe_slot_q[ST_BF_A]),
      .sum_valid  (pipe_bf_q[ST_BF_B]),
      .mul_valid  (pipe_bf_q[ST_MUL]),
      .comb_valid (pipe_bf_q[ST_COMB]),
      .comb_notw  (pipe_notw_q[ST_COMB]),
      .round_valid(pipe_bf_q[ST_ROUND]),
      .out_valid  (pipe_bf_q[ST_OUT]),
      .out_slot   (pipe_slot_q[ST_OUT]),
      .out_write  (pipe_wr_q[ST_OUT]),
      .out_metric (out_metric),
      .scan_metric(scan_metric),
      .wr_data    (wr_q)
  );

  // PASS MAXIMUM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_acc_q <= {METRIC_W{1'b0}};
    end else if (eng_kill || eng_state_q == ENG_SETUP) begin
      eng_acc_q <= {METRIC_W{1'b0}};
    end else if (pipe_bf_q[ST_OUT]) begin
      eng_acc_q <= eng_acc_q | out_metric;
    end else if (pipe_scan_q[ST_BF_A]) begin
      eng_acc_q <= eng_acc_q | scan_metric;
    end
  end

  // BANK PORTS
  reg [1:0] port_group;
  integer k;

  always @* begin
    eng_bank_en    = 4'd0;
    eng_bank_we    = 1'b0;
    eng_bank_addr  = {(4 * BANK_AW) {1'b0}};
    eng_bank_wdata = {(4 * WORD_W) {1'b0}};
    port_group     = 2'd0;
    if (pipe_rd_q[ST_RD]) begin
      eng_bank_en = 4'hf;
      for (k = 0; k < 4; k = k + 1) begin
        port_group = k[1:0] - pipe_bank_q[ST_RD];
        eng_bank_addr[BANK_AW*k+:BANK_AW] = pipe_scan_q[ST_RD] ? pipe_base_q[ST_RD][BANK_AW-1:0]
            : group_address(pipe_base_q[ST_RD][BASE_W-1:2], port_group, eng_gbit0_q, eng_gbit1_q);
      end
    end else if (pipe_wr_q[ST_WR]) begin
      eng_bank_en = 4'hf;
      eng_bank_we = 1'b1;
      for (k = 0; k < 4; k = k + 1) begin
        port_group = k[1:0] - pipe_bank_q[ST_WR];
        eng_bank_addr[BANK_AW*k+:BANK_AW] =
            group_address(pipe_base_q[ST_WR][BASE_W-1:2], port_group, eng_gbit0_q, eng_gbit1_q);
        eng_bank_wdata[WORD_W*k+:WORD_W] = wr_q[WORD_W*port_group+:WORD_W];
      end
    end
  end

endmodule
