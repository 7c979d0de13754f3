// Preamble correlator, delay line and capture of part A.
module dln_pre (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sw_rst,
    // only PRE_LEN and PRE_THR of the acquisition bus are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [511:0] cfg_acq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         fe_valid,
    input  wire [ 11:0] fe_i,
    input  wire [ 11:0] fe_q,
    input  wire [ 31:0] fe_index,
    input  wire [  3:0] fft_cap_en,
    input  wire [  3:0] fft_cap_we,
    input  wire [ 31:0] fft_cap_addr,
    input  wire [ 95:0] fft_cap_wdata,
    input  wire [  3:0] sig_cap_en,
    input  wire [ 31:0] sig_cap_addr,
    output wire [ 95:0] cap_rdata,
    input  wire         fft_pre_active,
    input  wire         sig_cap_release,
    output reg          pre_peak,
    output reg  [ 31:0] pre_peak_index,
    output reg          pre_busy_miss,
    output reg          pre_cap_ready,
    output reg  [ 31:0] pre_cap_index,
    output reg  [ 31:0] pre_cap_frac
);

  // shared include files define more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "dln_defs.vh"
  `include "dln_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DL_AW = 11;  // raw delay line, 2048 samples
  localparam integer PR_AW = 10;  // stored products, Lb + Lc = 1024 entries
  localparam integer LEN_W = 11;
  localparam integer CNT_W = 12;
  localparam integer SW = DLN_SAMPLE_W;
  localparam integer CW = DLN_CPLX_W;
  localparam integer PROD_W = 2 * SW + 1;
  localparam integer PROD_SHIFT = 7;  // stored products keep 12 bits after this shift
  localparam integer ACC_W = 24;  // running sums of up to 1024 stored products
  localparam integer ANGLE_W = 16;
  localparam integer ROT_ITER = 12;
  localparam integer ROT_PER_STAGE = 3;
  localparam integer DETECT_LAG = 2;  // the search step takes the metric of sample n-2
  localparam integer PHASES = 23;
  localparam [10:0] CAP_LEN = 11'd1024;

  // CONFIGURATION
  // A change of PRE_LEN restarts the unit, because the running sums no longer match.
  wire [LEN_W-1:0] pre_lc_cfg = cfg_acq[32*DLN_A_PRE_LEN+:LEN_W];
  wire [LEN_W-1:0] pre_lb_cfg = cfg_acq[32*DLN_A_PRE_LEN+16+:LEN_W];
  wire [4:0] pre_thr_shift = cfg_acq[32*DLN_A_PRE_THR+:5];
  wire [7:0] pre_thr_factor = cfg_acq[32*DLN_A_PRE_THR+8+:8];
  wire [15:0] pre_thr_floor = cfg_acq[32*DLN_A_PRE_THR+16+:16];
  localparam [LEN_W-1:0] LC_RESET = 11'd542;  // PRE_LEN reset value, so that the first
  localparam [LEN_W-1:0] LB_RESET = 11'd482;  // cycle after reset needs no restart
  reg [LEN_W-1:0] pre_lc_q;
  reg [LEN_W-1:0] pre_lb_q;
  wire pre_restart = sw_rst || (pre_lc_cfg != pre_lc_q) || (pre_lb_cfg != pre_lb_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_lc_q <= LC_RESET;
      pre_lb_q <= LB_RESET;
    end else begin
      pre_lc_q <= pre_lc_cfg;
      pre_lb_q <= pre_lb_cfg;
    end
  end

  // SLOT PHASES
  // Each resource is used by one sample within six consecutive cycles, and samples are at
  // least six cycles apart, so no two samples ever meet on a resource.
  wire pre_take = fe_valid && !pre_restart;
  reg [PHASES:1] pre_ph_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_ph_q <= {PHASES{1'b0}};
    end else if (pre_restart) begin
      pre_ph_q <= {PHASES{1'b0}};
    end else begin
      pre_ph_q <= {pre_ph_q[PHASES-1:1], pre_take};
    end
  end

  // SAMPLE AND FILL COUNT
  reg [   CW-1:0] pre_x_s0;
  reg [     31:0] pre_n_s0;
  reg [CNT_W-1:0] pre_cnt_q;

  always @(posedge clk) begin
    if (pre_take) begin
      pre_x_s0 <= {fe_q, fe_i};
      pre_n_s0 <= fe_index;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_cnt_q <= {CNT_W{1'b0}};
    end else if (pre_restart) begin
      pre_cnt_q <= {CNT_W{1'b0}};
    end else if (pre_ph_q[5] && (pre_cnt_q != {CNT_W{1'b1}})) begin
      pre_cnt_q <= pre_cnt_q + 1'b1;
    end
  end

  // index and start flag for the search step, handed on every five cycles
  reg [31:0] pre_n_s5;
  reg [31:0] pre_n_s10;
  reg [31:0] pre_n_s15;
  reg        pre_go_s0;
  reg        pre_go_s5;
  reg        pre_go_s10;
  reg        pre_go_s15;

  always @(posedge clk) begin
    if (pre_take) begin
      pre_go_s0 <= (pre_cnt_q >= DETECT_LAG[CNT_W-1:0]);
    end
    if (pre_ph_q[5]) begin
      pre_n_s5  <= pre_n_s0;
      pre_go_s5 <= pre_go_s0;
    end
    if (pre_ph_q[10]) begin
      pre_n_s10  <= pre_n_s5;
      pre_go_s10 <= pre_go_s5;
    end
    if (pre_ph_q[15]) begin
      pre_n_s15  <= pre_n_s10;
      pre_go_s15 <= pre_go_s10;
    end
  end

  // CAPTURE STATE
  reg pre_capturing_q;
  reg [10:0] pre_cap_rd_q;  // samples read from the delay line
  reg [10:0] pre_cap_wr_q;  // samples written to the banks
  reg [DL_AW-1:0] pre_cap_addr_q;
  reg [31:0] pre_cap_acc_q;
  wire pre_cap_read = pre_capturing_q && (pre_cap_rd_q != CAP_LEN) && (pre_ph_q[3] || pre_ph_q[4]);

  // DELAY LINE
  // Offsets 0 to 2 read the correlator taps, 3 and 4 the capture, 5 writes the new sample.
  wire [DL_AW-1:0] pre_dl_addr_b = fe_index[DL_AW-1:0] - pre_lb_q;
  wire [DL_AW-1:0] pre_dl_addr_c0 = pre_n_s0[DL_AW-1:0] - pre_lb_q - 11'd1024;
  wire [DL_AW-1:0] pre_dl_addr_c1 = pre_n_s0[DL_AW-1:0] - {pre_lb_q[LEN_W-2:0], 1'b0};
  reg pre_dl_en;
  reg pre_dl_we;
  reg [DL_AW-1:0] pre_dl_addr;
  wire [CW-1:0] pre_dl_rdata;

  always @* begin
    pre_dl_en   = 1'b0;
    pre_dl_we   = 1'b0;
    pre_dl_addr = pre_dl_addr_b;
    if (pre_take) begin
      pre_dl_en = 1'b1;
    end else if (pre_ph_q[1]) begin
      pre_dl_en   = 1'b1;
      pre_dl_addr = pre_dl_addr_c0;
    end else if (pre_ph_q[2]) begin
      pre_dl_en   = 1'b1;
      pre_dl_addr = pre_dl_addr_c1;
    end else if (pre_cap_read) begin
      pre_dl_en   = 1'b1;
      pre_dl_addr = pre_cap_addr_q;
    end else if (pre_ph_q[5]) begin
      pre_dl_en   = 1'b1;
      pre_dl_we   = 1'b1;
      pre_dl_addr = pre_n_s0[DL_AW-1:0];
    end
  end

  dln_ram_sp #(
      .WIDTH(CW),
      .DEPTH(1 << DL_AW)
  ) u_delay_line (
      .clk  (clk),
      .en   (pre_dl_en),
      .we   (pre_dl_we),
      .addr (pre_dl_addr),
      .wmask({CW{1'b1}}),
      .wdata(pre_x_s0),
      .rdata(pre_dl_rdata)
  );

  // a tap is used only once the fill count shows that it was written since the restart
  reg pre_ok_d1;
  wire [CNT_W-1:0] pre_tap_b = {1'b0, pre_lb_q};
  wire [CNT_W-1:0] pre_tap_c0 = 12'd1024 + {1'b0, pre_lb_q};
  wire [CNT_W-1:0] pre_tap_c1 = {pre_lb_q, 1'b0};
  wire [CNT_W-1:0] pre_cnt_tap = pre_take ? pre_tap_b : pre_ph_q[1] ? pre_tap_c0 : pre_tap_c1;

  always @(posedge clk) begin
    pre_ok_d1 <= (pre_cnt_tap <= pre_cnt_q) || pre_cap_read;
  end

  reg  [CW-1:0] pre_xb_s2;
  reg  [CW-1:0] pre_xc0_s3;
  reg  [CW-1:0] pre_xc1_s4;
  reg  [CW-1:0] pre_cap_s5;
  reg  [CW-1:0] pre_cap_s6;
  wire [CW-1:0] pre_dl_word = pre_ok_d1 ? pre_dl_rdata : {CW{1'b0}};

  always @(posedge clk) begin
    if (pre_ph_q[1]) begin
      pre_xb_s2 <= pre_dl_word;
    end
    if (pre_ph_q[2]) begin
      pre_xc0_s3 <= pre_dl_word;
    end
    if (pre_ph_q[3]) begin
      pre_xc1_s4 <= pre_dl_word;
    end
    if (pre_ph_q[4]) begin
      pre_cap_s5 <= pre_dl_word;
    end
    if (pre_ph_q[5]) begin
      pre_cap_s6 <= pre_dl_word;
    end
  end

  // ROTATOR
  // One CORDIC serves the frequency shift of both branches and the capture derotation.
  localparam integer ROT_LAT = (ROT_ITER + ROT_PER_STAGE - 1) / ROT_PER_STAGE + 2;
  reg  [     CW-1:0] pre_rot_in;
  reg  [ANGLE_W-1:0] pre_rot_angle;
  wire [        9:0] pre_shift_n = 10'd0 - pre_n_s0[9:0];
  wire [        9:0] pre_shift_c = 10'd0 - (pre_n_s0[9:0] - pre_lb_q[9:0]);
  wire [ANGLE_W-1:0] pre_cap_angle = 16'd0 - pre_cap_acc_q[31:16];

  always @* begin
    pre_rot_in    = pre_x_s0;
    pre_rot_angle = {pre_shift_n, 6'd0};
    if (pre_ph_q[3]) begin
      pre_rot_in    = pre_xc0_s3;
      pre_rot_angle = {pre_shift_c, 6'd0};
    end else if (pre_ph_q[5]) begin
      pre_rot_in    = pre_cap_s5;
      pre_rot_angle = pre_cap_angle;
    end else if (pre_ph_q[6]) begin
      pre_rot_in    = pre_cap_s6;
      pre_rot_angle = pre_cap_angle;
    end
  end

  wire                      pre_rot_valid;
  wire signed [     SW-1:0] pre_rot_x;
  wire signed [     SW-1:0] pre_rot_y;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ANGLE_W-1:0] pre_rot_angle_out;
  /* verilator lint_on UNUSEDSIGNAL */

  dln_cordic #(
      .WIDTH    (SW),
      .ANGLE_W  (ANGLE_W),
      .ITER     (ROT_ITER),
      .PER_STAGE(ROT_PER_STAGE),
      .VECTORING(0),
      .GAIN_COMP(1)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pre_ph_q[1] || pre_ph_q[3] || pre_ph_q[5] || pre_ph_q[6]),
      .in_x     (pre_rot_in[SW-1:0]),
      .in_y     (pre_rot_in[CW-1:SW]),
      .in_angle (pre_rot_angle),
      .out_valid(pre_rot_valid),
      .out_x    (pre_rot_x),
      .out_y    (pre_rot_y),
      .out_angle(pre_rot_angle_out)
  );

  // CORRELATOR PRODUCTS
  // B branch: s[n] * conj(x[n-Lb]). C branch: s[n-1024-Lb] * conj(x[n-2Lb]).
  wire signed [PROD_W-1:0] pre_ub_re;
  wire signed [PROD_W-1:0] pre_ub_im;
  wire signed [PROD_W-1:0] pre_uc_re;
  wire signed [PROD_W-1:0] pre_uc_im;

  dln_pre_cmul #(
      .A_W(SW),
      .B_W(SW)
  ) u_mul_b (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (pre_restart),
      .start(pre_ph_q[ROT_LAT+1]),
      .a_re (pre_rot_x),
      .a_im (pre_rot_y),
      .b_re (pre_xb_s2[SW-1:0]),
      .b_im (pre_xb_s2[CW-1:SW]),
      .re   (pre_ub_re),
      .im   (pre_ub_im)
  );

  dln_pre_cmul #(
      .A_W(SW),
      .B_W(SW)
  ) u_mul_c (
      .clk  (clk),
      .rst_n(rst_n),
      .clr  (pre_restart),
      .start(pre_ph_q[ROT_LAT+3]),
      .a_re (pre_rot_x),
      .a_im (pre_rot_y),
      .b_re (pre_xc1_s4[SW-1:0]),
      .b_im (pre_xc1_s4[CW-1:SW]),
      .re   (pre_uc_re),
      .im   (pre_uc_im)
  );

  function [SW-1:0] prod_scale;
    input signed [PROD_W-1:0] value;
    reg signed [PROD_W-1:0] rounded;
    begin
      rounded = (value + $signed({{(PROD_W - PROD_SHIFT) {1'b0}}, 1'b1, {(PROD_SHIFT - 1) {1'b0}}}))
          >>> PROD_SHIFT;
      if (rounded > $signed({{(PROD_W - SW + 1) {1'b0}}, {(SW - 1) {1'b1}}})) begin
        prod_scale = {1'b0, {(SW - 1) {1'b1}}};
      end else if (rounded < $signed({{(PROD_W - SW + 1) {1'b1}}, {(SW - 1) {1'b0}}})) begin
        prod_scale = {1'b1, {(SW - 1) {1'b0}}};
      end else begin
        prod_scale = rounded[SW-1:0];
      end
    end
  endfunction

  wire [CW-1:0] pre_ub_word = {prod_scale(pre_ub_im), prod_scale(pre_ub_re)};
  wire [CW-1:0] pre_uc_word = {prod_scale(pre_uc_im), prod_scale(pre_uc_re)};

  // STORED PRODUCTS
  // Entries 0 to Lb-1 delay the B products, Lb to 1023 the C products.
  localparam integer PH_RD_B = ROT_LAT + 4;
  localparam integer PH_RD_C = ROT_LAT + 5;
  localparam integer PH_SUM_B = ROT_LAT + 6;
  localparam integer PH_SUM_C = ROT_LAT + 8;
  reg  [PR_AW-1:0] pre_pb_q;
  reg  [PR_AW-1:0] pre_pc_q;
  reg              pre_full_b_q;
  reg              pre_full_c_q;
  reg              pre_pr_en;
  reg              pre_pr_we;
  reg  [PR_AW-1:0] pre_pr_addr;
  reg  [   CW-1:0] pre_pr_wdata;
  wire [   CW-1:0] pre_pr_rdata;
  wire [PR_AW-1:0] pre_pc_addr = pre_lb_q[PR_AW-1:0] + pre_pc_q;

  always @* begin
    pre_pr_en    = 1'b0;
    pre_pr_we    = 1'b0;
    pre_pr_addr  = pre_pb_q;
    pre_pr_wdata = pre_ub_word;
    if (pre_ph_q[PH_RD_B]) begin
      pre_pr_en = 1'b1;
    end else if (pre_ph_q[PH_RD_C]) begin
      pre_pr_en   = 1'b1;
      pre_pr_addr = pre_pc_addr;
    end else if (pre_ph_q[PH_SUM_B]) begin
      pre_pr_en = 1'b1;
      pre_pr_we = 1'b1;
    end else if (pre_ph_q[PH_SUM_C]) begin
      pre_pr_en    = 1'b1;
      pre_pr_we    = 1'b1;
      pre_pr_addr  = pre_pc_addr;
      pre_pr_wdata = pre_uc_word;
    end
  end

  dln_ram_sp #(
      .WIDTH(CW),
      .DEPTH(1 << PR_AW)
  ) u_products (
      .clk  (clk),
      .en   (pre_pr_en),
      .we   (pre_pr_we),
      .addr (pre_pr_addr),
      .wmask({CW{1'b1}}),
      .wdata(pre_pr_wdata),
      .rdata(pre_pr_rdata)
  );

  reg [CW-1:0] pre_old_b_q;
  reg [CW-1:0] pre_old_c_q;

  always @(posedge clk) begin
    if (pre_ph_q[PH_RD_B+1]) begin
      pre_old_b_q <= pre_full_b_q ? pre_pr_rdata : {CW{1'b0}};
    end
    if (pre_ph_q[PH_RD_C+1]) begin
      pre_old_c_q <= pre_full_c_q ? pre_pr_rdata : {CW{1'b0}};
    end
  end

  // RUNNING SUMS
  reg signed [ACC_W-1:0] pre_sb_re_q;
  reg signed [ACC_W-1:0] pre_sb_im_q;
  reg signed [ACC_W-1:0] pre_sc_re_q;
  reg signed [ACC_W-1:0] pre_sc_im_q;

  function signed [ACC_W-1:0] widen;
    input [SW-1:0] value;
    begin
      widen = {{(ACC_W - SW) {value[SW-1]}}, value};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_sb_re_q  <= {ACC_W{1'b0}};
      pre_sb_im_q  <= {ACC_W{1'b0}};
      pre_sc_re_q  <= {ACC_W{1'b0}};
      pre_sc_im_q  <= {ACC_W{1'b0}};
      pre_pb_q     <= {PR_AW{1'b0}};
      pre_pc_q     <= {PR_AW{1'b0}};
      pre_full_b_q <= 1'b0;
      pre_full_c_q <= 1'b0;
    end else if (pre_restart) begin
      pre_sb_re_q  <= {ACC_W{1'b0}};
      pre_sb_im_q  <= {ACC_W{1'b0}};
      pre_sc_re_q  <= {ACC_W{1'b0}};
      pre_sc_im_q  <= {ACC_W{1'b0}};
      pre_pb_q     <= {PR_AW{1'b0}};
      pre_pc_q     <= {PR_AW{1'b0}};
      pre_full_b_q <= 1'b0;
      pre_full_c_q <= 1'b0;
    end else begin
      if (pre_ph_q[PH_SUM_B]) begin
        pre_sb_re_q <= pre_sb_re_q + widen(pre_ub_word[SW-1:0]) - widen(pre_old_b_q[SW-1:0]);
        pre_sb_im_q <= pre_sb_im_q + widen(pre_ub_word[CW-1:SW]) - widen(pre_old_b_q[CW-1:SW]);
        if ({1'b0, pre_pb_q} == pre_lb_q - 1'b1) begin
          pre_pb_q     <= {PR_AW{1'b0}};
          pre_full_b_q <= 1'b1;
        end else begin
          pre_pb_q <= pre_pb_q + 1'b1;
        end
      end
      if (pre_ph_q[PH_SUM_C]) begin
        pre_sc_re_q <= pre_sc_re_q + widen(pre_uc_word[SW-1:0]) - widen(pre_old_c_q[SW-1:0]);
        pre_sc_im_q <= pre_sc_im_q + widen(pre_uc_word[CW-1:SW]) - widen(pre_old_c_q[CW-1:SW]);
        if ({1'b0, pre_pc_q} == pre_lc_q - 1'b1) begin
          pre_pc_q     <= {PR_AW{1'b0}};
          pre_full_c_q <= 1'b1;
        end else begin
          pre_pc_q <= pre_pc_q + 1'b1;
        end
      end
    end
  end

  // PRODUCT MAGNITUDE SUMS
  // Each branch also sums the magnitudes of its stored products, taken as the larger part
  // plus half the smaller. The detector compares the running sum's magnitude with this sum,
  // which tells a branch of aligned products from one of unrelated products at any level.
  // The sums change five cycles after the running sums, so that they still hold the same
  // sample when the CORDIC's magnitude of it comes out.
  localparam integer MAG_W = SW + 1;
  localparam integer PH_ENERGY_B = PH_SUM_B + 5;
  localparam integer PH_ENERGY_C = PH_SUM_C + 5;

  function [MAG_W-1:0] word_mag;
    input [CW-1:0] word;
    reg [SW-1:0] part_re;
    reg [SW-1:0] part_im;
    begin
      part_re = word[SW-1] ? (~word[SW-1:0] + 1'b1) : word[SW-1:0];
      part_im = word[CW-1] ? (~word[CW-1:SW] + 1'b1) : word[CW-1:SW];
      word_mag = (part_re > part_im) ? ({1'b0, part_re} + {2'b00, part_im[SW-1:1]})
                                     : ({1'b0, part_im} + {2'b00, part_re[SW-1:1]});
    end
  endfunction

  function [ACC_W-1:0] widen_mag;
    input [MAG_W-1:0] value;
    begin
      widen_mag = {{(ACC_W - MAG_W) {1'b0}}, value};
    end
  endfunction

  reg [MAG_W-1:0] pre_new_mag_b_q;
  reg [MAG_W-1:0] pre_old_mag_b_q;
  reg [MAG_W-1:0] pre_new_mag_c_q;
  reg [MAG_W-1:0] pre_old_mag_c_q;
  reg [ACC_W-1:0] pre_eb_q;
  reg [ACC_W-1:0] pre_ec_q;

  always @(posedge clk) begin
    if (pre_ph_q[PH_SUM_B]) begin
      pre_new_mag_b_q <= word_mag(pre_ub_word);
      pre_old_mag_b_q <= word_mag(pre_old_b_q);
    end
    if (pre_ph_q[PH_SUM_C]) begin
      pre_new_mag_c_q <= word_mag(pre_uc_word);
      pre_old_mag_c_q <= word_mag(pre_old_c_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_eb_q <= {ACC_W{1'b0}};
      pre_ec_q <= {ACC_W{1'b0}};
    end else if (pre_restart) begin
      pre_eb_q <= {ACC_W{1'b0}};
      pre_ec_q <= {ACC_W{1'b0}};
    end else begin
      if (pre_ph_q[PH_ENERGY_B]) begin
        pre_eb_q <= pre_eb_q + widen_mag(pre_new_mag_b_q) - widen_mag(pre_old_mag_b_q);
      end
      if (pre_ph_q[PH_ENERGY_C]) begin
        pre_ec_q <= pre_ec_q + widen_mag(pre_new_mag_c_q) - widen_mag(pre_old_mag_c_q);
      end
    end
  end

  // DETECTOR
  localparam integer VEC_LAT = 8;
  localparam integer PH_VEC_B = PH_SUM_B + 1;
  localparam integer PH_VEC_C = PH_SUM_C + 1;
  localparam integer PH_STEP = 16;
  wire        pre_det_peak;
  wire [31:0] pre_det_index;
  wire [31:0] pre_det_frac;

  dln_pre_detect #(
      .ACC_W   (ACC_W),
      .METRIC_W(24),
      .ANGLE_W (ANGLE_W),
      .LEN_W   (LEN_W)
  ) u_detect (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (pre_restart),
      .cfg_shift  (pre_thr_shift),
      .cfg_factor (pre_thr_factor),
      .cfg_floor  (pre_thr_floor),
      .cfg_timeout(pre_lc_q[LEN_W-1:1]),
      .len_b      (pre_lb_q),
      .len_c      (pre_lc_q),
      .vector_b   (pre_ph_q[PH_VEC_B]),
      .vector_c   (pre_ph_q[PH_VEC_C]),
      .sum_b_re   (pre_sb_re_q),
      .sum_b_im   (pre_sb_im_q),
      .sum_c_re   (pre_sc_re_q),
      .sum_c_im   (pre_sc_im_q),
      .energy_b   (pre_eb_q),
      .energy_c   (pre_ec_q),
      .result_b   (pre_ph_q[PH_VEC_B+VEC_LAT]),
      .result_c   (pre_ph_q[PH_VEC_C+VEC_LAT]),
      .step       (pre_ph_q[PH_STEP]),
      .step_go    (pre_go_s15),
      .step_index (pre_n_s15 - DETECT_LAG),
      .peak       (pre_det_peak),
      .peak_index (pre_det_index),
      .peak_frac  (pre_det_frac)
  );

  // CAPTURE
  // Part A starts Lc samples after the peak index and is read two samples per slot, so the
  // reads gain on the delay line's write pointer from the first slot on.
  wire pre_busy = pre_capturing_q || pre_cap_ready;
  wire pre_rot_cap_a = pre_rot_valid && pre_ph_q[ROT_LAT+5];
  wire pre_rot_cap_b = pre_rot_valid && pre_ph_q[ROT_LAT+6];
  reg [ROT_LAT+2:1] pre_cap_sr_q;  // capture reads in flight, one bit per cycle
  wire pre_cap_write = (pre_rot_cap_a || pre_rot_cap_b) && pre_cap_sr_q[ROT_LAT+2];
  wire [9:0] pre_wr_m = pre_cap_wr_q[9:0];
  wire [1:0] pre_wr_bank = pre_wr_m[1:0] + pre_wr_m[3:2] + pre_wr_m[5:4] + pre_wr_m[7:6]
                         + pre_wr_m[9:8];
  wire [3:0] pre_bank_we = pre_cap_write ? (4'b0001 << pre_wr_bank) : 4'b0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_cap_sr_q <= {(ROT_LAT + 2) {1'b0}};
    end else if (pre_restart) begin
      pre_cap_sr_q <= {(ROT_LAT + 2) {1'b0}};
    end else begin
      pre_cap_sr_q <= {pre_cap_sr_q[ROT_LAT+1:1], pre_cap_read};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_capturing_q <= 1'b0;
      pre_cap_ready   <= 1'b0;
      pre_cap_rd_q    <= 11'd0;
      pre_cap_wr_q    <= 11'd0;
      pre_cap_addr_q  <= {DL_AW{1'b0}};
      pre_cap_acc_q   <= 32'd0;
      pre_cap_index   <= 32'd0;
      pre_cap_frac    <= 32'd0;
      pre_peak        <= 1'b0;
      pre_peak_index  <= 32'd0;
      pre_busy_miss   <= 1'b0;
    end else if (pre_restart) begin
      pre_capturing_q <= 1'b0;
      pre_cap_ready   <= 1'b0;
      pre_cap_rd_q    <= 11'd0;
      pre_cap_wr_q    <= 11'd0;
      pre_peak        <= 1'b0;
      pre_busy_miss   <= 1'b0;
    end else begin
      pre_peak      <= pre_det_peak;
      pre_busy_miss <= pre_det_peak && pre_busy;
      if (pre_det_peak) begin
        pre_peak_index <= pre_det_index;
      end
      if (pre_det_peak && !pre_busy) begin
        pre_capturing_q <= 1'b1;
        pre_cap_rd_q    <= 11'd0;
        pre_cap_wr_q    <= 11'd0;
        pre_cap_addr_q  <= pre_det_index[DL_AW-1:0] + pre_lc_q;
        pre_cap_acc_q   <= 32'd0;
        pre_cap_index   <= pre_det_index;
        pre_cap_frac    <= pre_det_frac;
      end
      if (pre_cap_read) begin
        pre_cap_rd_q   <= pre_cap_rd_q + 11'd1;
        pre_cap_addr_q <= pre_cap_addr_q + 1'b1;
      end
      if (pre_cap_sr_q[2] && (pre_ph_q[5] || pre_ph_q[6])) begin
        pre_cap_acc_q <= pre_cap_acc_q + pre_cap_frac;
      end
      if (pre_cap_write) begin
        pre_cap_wr_q <= pre_cap_wr_q + 11'd1;
        if (pre_cap_wr_q == CAP_LEN - 11'd1) begin
          pre_capturing_q <= 1'b0;
          pre_cap_ready   <= 1'b1;
        end
      end
      if (sig_cap_release && !pre_capturing_q) begin
        pre_cap_ready <= 1'b0;
      end
    end
  end

  // CAPTURE BANKS
  dln_pre_banks #(
      .WORD_W(CW),
      .ADDR_W(DLN_CAP_ADDR_W),
      .BANKS (DLN_CAP_BANKS)
  ) u_banks (
      .clk           (clk),
      .capturing     (pre_capturing_q),
      .cap_ready     (pre_cap_ready),
      .cap_we        (pre_bank_we),
      .cap_addr      (pre_wr_m[9:2]),
      .cap_wdata     ({pre_rot_y, pre_rot_x}),
      .fft_pre_active(fft_pre_active),
      .fft_cap_en    (fft_cap_en),
      .fft_cap_we    (fft_cap_we),
      .fft_cap_addr  (fft_cap_addr),
      .fft_cap_wdata (fft_cap_wdata),
      .sig_cap_en    (sig_cap_en),
      .sig_cap_addr  (sig_cap_addr),
      .cap_rdata     (cap_rdata)
  );

endmodule
