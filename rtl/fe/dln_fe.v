// Front end: gain and CORDIC derotator per input sample, input FIFO and Farrow resampler.
module dln_fe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sw_rst,
    input  wire        in_valid,
    input  wire [11:0] in_i,
    input  wire [11:0] in_q,
    input  wire [31:0] trk_freq_word,
    input  wire [15:0] trk_phase_word,
    input  wire [23:0] trk_rate_word,
    input  wire        sync_tracking,
    input  wire        sync_fe_update,
    input  wire [15:0] sync_fe_sample,
    output reg         fe_valid,
    output reg  [11:0] fe_i,
    output reg  [11:0] fe_q,
    output reg  [31:0] fe_index,
    output reg         fe_ovf
);

  // shared include file defines more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "dln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FIFO_DEPTH = 7;  // the fullest that input within the rate rule can make it
  localparam integer ROT_W = 16;  // derotated samples, FIFO and delay line
  localparam integer ROT_FRAC = 5;
  localparam integer C_W = 18;  // branch outputs and Horner terms
  localparam integer C_FRAC = 4;
  localparam integer NU_W = 18;  // nu = mu - 1/2, 18 fractional bits
  localparam integer PROD_W = C_W + NU_W;
  localparam integer ROT_ITER = 14;
  localparam integer ROT_PER_STAGE = 3;
  localparam integer ROT_LAT = (ROT_ITER + ROT_PER_STAGE - 1) / ROT_PER_STAGE + 2;
  localparam [3:0] FILL_TAPS = 4'd9;  // window fill before output 0, which sits on input 0
  localparam [2:0] SLOT_GAP = 3'd5;  // launches at least 6 cycles apart
  localparam integer PHASES = 8;
  localparam integer COUNT_W = 16;  // sample counts, compared modulo 2^16

  // OFFSET WORDS
  // While tracking, sync names an output m in the gap between two windows. The new rate
  // word times the outputs after m, and the new frequency and phase words turn the inputs
  // from K = floor(t_m) + 1 on, the first input after the instant of output m.
  reg  [   DLN_FREQ_W-1:0] fe_freq_q;
  reg  [  DLN_PHASE_W-1:0] fe_phase_q;
  reg  [   DLN_RATE_W-1:0] fe_rate_q;
  reg  [   DLN_FREQ_W-1:0] fe_new_freq_q;
  reg  [  DLN_PHASE_W-1:0] fe_new_phase_q;
  reg  [   DLN_RATE_W-1:0] fe_new_rate_q;
  reg  [      COUNT_W-1:0] fe_update_out_q;  // m
  reg  [      COUNT_W-1:0] fe_update_in_q;  // K, once the walk has found it
  reg                      fe_rate_wait_q;
  reg                      fe_turn_armed_q;

  // walk from the next output to m with the timing step of the resampler
  reg                      fe_walk_q;
  reg  [      COUNT_W-1:0] fe_walk_out_q;
  reg  [      COUNT_W-1:0] fe_walk_base_q;
  reg  [             31:0] fe_walk_frac_q;

  reg  [      COUNT_W-1:0] fe_take_count_q;  // index of the next input sample
  reg  [      COUNT_W-1:0] fe_launch_count_q;  // index of the next output
  reg  [      COUNT_W-1:0] fe_base_q;  // floor(t) of the next output
  reg  [             31:0] fe_frac_q;
  wire                     fe_launch;
  wire                     fe_take = in_valid && !sw_rst;

  wire                     fe_name = sync_tracking && sync_fe_update;
  wire                     fe_walk_end = fe_walk_q && (fe_walk_out_q == fe_update_out_q);
  wire [             33:0] fe_walk_next = {2'b01, fe_walk_frac_q} +
      {{10{fe_rate_q[DLN_RATE_W-1]}}, fe_rate_q};
  wire                     fe_turn_now = fe_take && fe_turn_armed_q &&
      (fe_take_count_q == fe_update_in_q);
  wire                     fe_rate_now = fe_launch && fe_rate_wait_q &&
      (fe_launch_count_q == fe_update_out_q);
  wire [   DLN_FREQ_W-1:0] fe_freq_use = fe_turn_now ? fe_new_freq_q : fe_freq_q;
  wire [  DLN_PHASE_W-1:0] fe_phase_use = fe_turn_now ? fe_new_phase_q : fe_phase_q;
  wire [   DLN_RATE_W-1:0] fe_rate_use = fe_rate_now ? fe_new_rate_q : fe_rate_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_freq_q       <= {DLN_FREQ_W{1'b0}};
      fe_phase_q      <= {DLN_PHASE_W{1'b0}};
      fe_rate_q       <= {DLN_RATE_W{1'b0}};
      fe_new_freq_q   <= {DLN_FREQ_W{1'b0}};
      fe_new_phase_q  <= {DLN_PHASE_W{1'b0}};
      fe_new_rate_q   <= {DLN_RATE_W{1'b0}};
      fe_update_out_q <= {COUNT_W{1'b0}};
      fe_update_in_q  <= {COUNT_W{1'b0}};
      fe_rate_wait_q  <= 1'b0;
      fe_turn_armed_q <= 1'b0;
      fe_walk_q       <= 1'b0;
      fe_walk_out_q   <= {COUNT_W{1'b0}};
      fe_walk_base_q  <= {COUNT_W{1'b0}};
      fe_walk_frac_q  <= 32'd0;
    end else if (!sync_tracking || sw_rst) begin
      fe_freq_q       <= trk_freq_word;
      fe_phase_q      <= trk_phase_word;
      fe_rate_q       <= trk_rate_word;
      fe_rate_wait_q  <= 1'b0;
      fe_turn_armed_q <= 1'b0;
      fe_walk_q       <= 1'b0;
    end else begin
      if (fe_turn_now) begin
        fe_freq_q       <= fe_new_freq_q;
        fe_phase_q      <= fe_new_phase_q;
        fe_turn_armed_q <= 1'b0;
      end
      if (fe_rate_now) begin
        fe_rate_q      <= fe_new_rate_q;
        fe_rate_wait_q <= 1'b0;
      end

      if (fe_walk_end) begin
        fe_walk_q       <= 1'b0;
        fe_update_in_q  <= fe_walk_base_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        fe_turn_armed_q <= 1'b1;
      end else if (fe_walk_q) begin
        fe_walk_out_q  <= fe_walk_out_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        fe_walk_base_q <= fe_walk_base_q + {{(COUNT_W - 2) {1'b0}}, fe_walk_next[33:32]};
        fe_walk_frac_q <= fe_walk_next[31:0];
      end

      // a new name replaces an update still waiting, which sync never gives
      if (fe_name) begin
        fe_new_freq_q   <= trk_freq_word;
        fe_new_phase_q  <= trk_phase_word;
        fe_new_rate_q   <= trk_rate_word;
        fe_update_out_q <= sync_fe_sample;
        fe_rate_wait_q  <= 1'b1;
        fe_turn_armed_q <= 1'b0;
        fe_walk_q       <= 1'b1;
        fe_walk_out_q   <= fe_launch_count_q;
        fe_walk_base_q  <= fe_base_q;
        fe_walk_frac_q  <= fe_frac_q;
      end
    end
  end

  // INPUT SAMPLE AND ITS PHASE
  // The accumulator steps once per sample taken, so the frequency word counts per input sample.
  reg                           fe_in_valid_s0;
  reg signed [DLN_SAMPLE_W-1:0] fe_in_i_s0;
  reg signed [DLN_SAMPLE_W-1:0] fe_in_q_s0;
  reg signed [ DLN_PHASE_W-1:0] fe_angle_s0;
  reg        [  DLN_FREQ_W-1:0] fe_phi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_in_valid_s0  <= 1'b0;
      fe_phi_q        <= {DLN_FREQ_W{1'b0}};
      fe_take_count_q <= {COUNT_W{1'b0}};
    end else if (sw_rst) begin
      fe_in_valid_s0  <= 1'b0;
      fe_phi_q        <= {DLN_FREQ_W{1'b0}};
      fe_take_count_q <= {COUNT_W{1'b0}};
    end else begin
      fe_in_valid_s0 <= in_valid;
      if (in_valid) begin
        fe_phi_q        <= fe_phi_q + fe_freq_use;
        fe_take_count_q <= fe_take_count_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (fe_take) begin
      fe_in_i_s0  <= in_i;
      fe_in_q_s0  <= in_q;
      fe_angle_s0 <= -$signed(fe_phi_q[DLN_FREQ_W-1-:DLN_PHASE_W] + fe_phase_use);
    end
  end

  // FIXED GAIN
  // 5/16 is 8x + 2x at ROT_FRAC = 5, exact in ROT_W bits. Any rotation can grow a component
  // by sqrt(2) and the interpolator by its tap magnitude sum, and the gain keeps the worst
  // case of both inside 12 bits at the output. The coefficient script checks the bound.
  function signed [ROT_W-1:0] scale_gain;
    input signed [DLN_SAMPLE_W-1:0] value;
    reg signed [ROT_W-1:0] wide;
    begin
      wide       = {{(ROT_W - DLN_SAMPLE_W) {value[DLN_SAMPLE_W-1]}}, value};
      scale_gain = (wide <<< 3) + (wide <<< 1);
    end
  endfunction

  wire signed [      ROT_W-1:0] fe_gain_i = scale_gain(fe_in_i_s0);
  wire signed [      ROT_W-1:0] fe_gain_q = scale_gain(fe_in_q_s0);

  // DEROTATION
  wire                          fe_rot_valid;
  wire signed [      ROT_W-1:0] fe_rot_x;
  wire signed [      ROT_W-1:0] fe_rot_y;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DLN_PHASE_W-1:0] fe_rot_angle;
  /* verilator lint_on UNUSEDSIGNAL */

  dln_cordic #(
      .WIDTH    (ROT_W),
      .ANGLE_W  (DLN_PHASE_W),
      .ITER     (ROT_ITER),
      .PER_STAGE(ROT_PER_STAGE),
      .VECTORING(0),
      .GAIN_COMP(1)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fe_in_valid_s0),
      .in_x     (fe_gain_i),
      .in_y     (fe_gain_q),
      .in_angle (fe_angle_s0),
      .out_valid(fe_rot_valid),
      .out_x    (fe_rot_x),
      .out_y    (fe_rot_y),
      .out_angle(fe_rot_angle)
  );

  // in-flight tags, so that a software reset also cancels the rotator's contents
  reg [ROT_LAT-1:0] fe_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_tag_q <= {ROT_LAT{1'b0}};
    end else if (sw_rst) begin
      fe_tag_q <= {ROT_LAT{1'b0}};
    end else begin
      fe_tag_q <= {fe_tag_q[ROT_LAT-2:0], fe_in_valid_s0};
    end
  end

  // INPUT FIFO
  wire                        fe_fifo_push = fe_rot_valid && fe_tag_q[ROT_LAT-1] && !sw_rst;
  wire                        fe_fifo_in_ready;
  wire                        fe_fifo_out_valid;
  wire                        fe_fifo_pop;
  wire [         2*ROT_W-1:0] fe_fifo_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(FIFO_DEPTH):0] fe_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dln_fifo #(
      .WIDTH(2 * ROT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (sw_rst),
      .in_valid  (fe_fifo_push),
      .in_ready  (fe_fifo_in_ready),
      .in_data   ({fe_rot_y, fe_rot_x}),
      .out_valid (fe_fifo_out_valid),
      .out_ready (fe_fifo_pop),
      .out_data  (fe_fifo_out_data),
      .next_valid(),
      .next_data (),
      .count     (fe_fifo_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ovf <= 1'b0;
    end else begin
      fe_ovf <= fe_fifo_push && !fe_fifo_in_ready;
    end
  end

  // OUTPUT TIMING
  // pending counts input samples still to enter the window before the next output.
  reg  [     3:0] fe_pending_q;
  reg  [     2:0] fe_gap_q;
  reg  [PHASES:1] fe_phase_sr_q;

  assign fe_launch   = (fe_pending_q == 4'd0) && (fe_gap_q == 3'd0) && !sw_rst;
  assign fe_fifo_pop = fe_fifo_out_valid && (fe_pending_q != 4'd0) && !sw_rst;

  wire [33:0] fe_time_next = {2'b01, fe_frac_q} + {{10{fe_rate_use[DLN_RATE_W-1]}}, fe_rate_use};
  wire [ 3:0] fe_step = {2'b00, fe_time_next[33:32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pending_q      <= FILL_TAPS;
      fe_frac_q         <= 32'd0;
      fe_base_q         <= {COUNT_W{1'b0}};
      fe_launch_count_q <= {COUNT_W{1'b0}};
      fe_gap_q          <= 3'd0;
      fe_phase_sr_q     <= {PHASES{1'b0}};
    end else if (sw_rst) begin
      fe_pending_q      <= FILL_TAPS;
      fe_frac_q         <= 32'd0;
      fe_base_q         <= {COUNT_W{1'b0}};
      fe_launch_count_q <= {COUNT_W{1'b0}};
      fe_gap_q          <= 3'd0;
      fe_phase_sr_q     <= {PHASES{1'b0}};
    end else begin
      fe_phase_sr_q <= {fe_phase_sr_q[PHASES-1:1], fe_launch};
      if (fe_launch) begin
        fe_pending_q      <= fe_step;
        fe_frac_q         <= fe_time_next[31:0];
        fe_base_q         <= fe_base_q + {{(COUNT_W - 4) {1'b0}}, fe_step};
        fe_launch_count_q <= fe_launch_count_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        fe_gap_q          <= SLOT_GAP;
      end else begin
        if (fe_fifo_pop) begin
          fe_pending_q <= fe_pending_q - 4'd1;
        end
        if (fe_gap_q != 3'd0) begin
          fe_gap_q <= fe_gap_q - 3'd1;
        end
      end
    end
  end

  // delay at launch, moved to the Horner stage two cycles later
  reg signed [NU_W-1:0] fe_nu_s0;
  reg signed [NU_W-1:0] fe_nu_s2;

  always @(posedge clk) begin
    if (fe_launch) begin
      fe_nu_s0 <= $signed({~fe_frac_q[31], fe_frac_q[30:14]});
    end
    if (fe_phase_sr_q[2]) begin
      fe_nu_s2 <= fe_nu_s0;
    end
  end

  // BRANCH FILTERS
  wire signed [C_W-1:0] fe_c0_i;
  wire signed [C_W-1:0] fe_c1_i;
  wire signed [C_W-1:0] fe_c2_i;
  wire signed [C_W-1:0] fe_c3_i;
  wire signed [C_W-1:0] fe_c0_q;
  wire signed [C_W-1:0] fe_c1_q;
  wire signed [C_W-1:0] fe_c2_q;
  wire signed [C_W-1:0] fe_c3_q;

  dln_fe_farrow #(
      .SAMPLE_W   (ROT_W),
      .SAMPLE_FRAC(ROT_FRAC),
      .C_W        (C_W),
      .C_FRAC     (C_FRAC)
  ) u_farrow (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (sw_rst),
      .shift_valid(fe_fifo_pop),
      .shift_i    (fe_fifo_out_data[ROT_W-1:0]),
      .shift_q    (fe_fifo_out_data[2*ROT_W-1:ROT_W]),
      .start      (fe_launch),
      .c0_i       (fe_c0_i),
      .c1_i       (fe_c1_i),
      .c2_i       (fe_c2_i),
      .c3_i       (fe_c3_i),
      .c0_q       (fe_c0_q),
      .c1_q       (fe_c1_q),
      .c2_q       (fe_c2_q),
      .c3_q       (fe_c3_q)
  );

  // HORNER STEPS ON THE ONE MULTIPLIER
  // Phases 2 to 7 alternate I and Q: (c3*nu + c2), then (t*nu + c1), then (t*nu + c0).
  reg signed [C_W-1:0] fe_t_i_q;
  reg signed [C_W-1:0] fe_t_q_q;
  reg signed [C_W-1:0] fe_mul_a;
  reg signed [C_W-1:0] fe_mul_c;

  always @* begin
    fe_mul_a = fe_t_i_q;
    fe_mul_c = fe_c0_i;
    case (1'b1)
      fe_phase_sr_q[2]: begin
        fe_mul_a = fe_c3_i;
        fe_mul_c = fe_c2_i;
      end
      fe_phase_sr_q[3]: begin
        fe_mul_a = fe_c3_q;
        fe_mul_c = fe_c2_q;
      end
      fe_phase_sr_q[4]: begin
        fe_mul_a = fe_t_i_q;
        fe_mul_c = fe_c1_i;
      end
      fe_phase_sr_q[5]: begin
        fe_mul_a = fe_t_q_q;
        fe_mul_c = fe_c1_q;
      end
      fe_phase_sr_q[6]: begin
        fe_mul_a = fe_t_i_q;
        fe_mul_c = fe_c0_i;
      end
      fe_phase_sr_q[7]: begin
        fe_mul_a = fe_t_q_q;
        fe_mul_c = fe_c0_q;
      end
      default: begin
        fe_mul_a = fe_t_i_q;
        fe_mul_c = fe_c0_i;
      end
    endcase
  end

  wire signed [NU_W-1:0] fe_mul_nu = fe_phase_sr_q[2] ? fe_nu_s0 : fe_nu_s2;
  wire signed [PROD_W-1:0] fe_prod = fe_mul_a * fe_mul_nu;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] fe_prod_round = fe_prod + $signed(
      {{(PROD_W - 1) {1'b0}}, 1'b1} << (NU_W - 1)
  );
  /* verilator lint_on UNUSEDSIGNAL */
  // |nu| <= 1/2, so the scaled product fits C_W bits
  wire signed [C_W-1:0] fe_prod_term = fe_prod_round[PROD_W-1:NU_W];
  wire signed [C_W+1:0] fe_mac = $signed(
      {{2{fe_prod_term[C_W-1]}}, fe_prod_term}
  ) + $signed(
      {{2{fe_mul_c[C_W-1]}}, fe_mul_c}
  );
  wire signed [C_W-1:0] fe_mac_sat = (fe_mac > $signed(
      {3'b000, {(C_W - 1) {1'b1}}}
  )) ? {1'b0, {(C_W - 1) {1'b1}}} : (fe_mac < $signed(
      {3'b111, {(C_W - 1) {1'b0}}}
  )) ? {1'b1, {(C_W - 1) {1'b0}}} : fe_mac[C_W-1:0];

  always @(posedge clk) begin
    if (fe_phase_sr_q[2] || fe_phase_sr_q[4] || fe_phase_sr_q[6]) begin
      fe_t_i_q <= fe_mac_sat;
    end
    if (fe_phase_sr_q[3] || fe_phase_sr_q[5] || fe_phase_sr_q[7]) begin
      fe_t_q_q <= fe_mac_sat;
    end
  end

  // OUTPUT
  // The gain leaves the interpolated sample within 1,943, so the rounding never saturates.
  function [DLN_SAMPLE_W-1:0] round_out;
    input signed [C_W-1:0] value;
    reg signed [C_W:0] rounded;
    begin
      rounded = ($signed({value[C_W-1], value}) + $signed({{C_W{1'b0}}, 1'b1} <<< (C_FRAC - 1))) >>>
          C_FRAC;
      if (rounded > $signed({{(C_W - DLN_SAMPLE_W + 2) {1'b0}}, {(DLN_SAMPLE_W - 1) {1'b1}}})) begin
        round_out = {1'b0, {(DLN_SAMPLE_W - 1) {1'b1}}};
      end else if (rounded < $signed(
              {{(C_W - DLN_SAMPLE_W + 2) {1'b1}}, {(DLN_SAMPLE_W - 1) {1'b0}}}
          )) begin
        round_out = {1'b1, {(DLN_SAMPLE_W - 1) {1'b0}}};
      end else begin
        round_out = rounded[DLN_SAMPLE_W-1:0];
      end
    end
  endfunction

  wire fe_out_take = fe_phase_sr_q[PHASES] && !sw_rst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid <= 1'b0;
      fe_i     <= {DLN_SAMPLE_W{1'b0}};
      fe_q     <= {DLN_SAMPLE_W{1'b0}};
      fe_index <= {DLN_INDEX_W{1'b0}};
    end else if (sw_rst) begin
      fe_valid <= 1'b0;
      fe_index <= {DLN_INDEX_W{1'b0}};
    end else begin
      fe_valid <= fe_out_take;
      if (fe_valid) begin
        fe_index <= fe_index + 32'd1;
      end
      if (fe_out_take) begin
        fe_i <= round_out(fe_t_i_q);
        fe_q <= round_out(fe_t_q_q);
      end
    end
  end

endmodule
