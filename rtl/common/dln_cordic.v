// Pipelined CORDIC for rotation and vectoring, angles in turns
module dln_cordic #(
    parameter integer WIDTH     = 16,
    parameter integer ANGLE_W   = 16,
    parameter integer ITER      = 14,
    parameter integer PER_STAGE = 2,
    parameter integer VECTORING = 0,
    parameter integer GAIN_COMP = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    input  wire signed [   WIDTH-1:0] in_x,
    input  wire signed [   WIDTH-1:0] in_y,
    input  wire signed [ ANGLE_W-1:0] in_angle,
    output wire                       out_valid,
    output wire signed [WIDTH-GAIN_COMP:0] out_x,
    output wire signed [WIDTH-GAIN_COMP:0] out_y,
    output wire signed [ ANGLE_W-1:0] out_angle
);

  localparam integer NSTAGE = (ITER + PER_STAGE - 1) / PER_STAGE;
  localparam integer FRAC = 3;  // fractional guard bits
  localparam integer IW = WIDTH + 3 + FRAC;  // gain, diagonal and negation headroom
  localparam integer AW = 32;
  localparam integer OUT_W = WIDTH - GAIN_COMP + 1;

  function [AW-1:0] atan_turns;
    input integer i;
    begin
      case (i)
        0: atan_turns = 32'd536870912;
        1: atan_turns = 32'd316933406;
        2: atan_turns = 32'd167458907;
        3: atan_turns = 32'd85004756;
        4: atan_turns = 32'd42667331;
        5: atan_turns = 32'd21354465;
        6: atan_turns = 32'd10679838;
        7: atan_turns = 32'd5340245;
        8: atan_turns = 32'd2670163;
        9: atan_turns = 32'd1335087;
        10: atan_turns = 32'd667544;
        11: atan_turns = 32'd333772;
        12: atan_turns = 32'd166886;
        13: atan_turns = 32'd83443;
        14: atan_turns = 32'd41722;
        15: atan_turns = 32'd20861;
        16: atan_turns = 32'd10430;
        17: atan_turns = 32'd5215;
        18: atan_turns = 32'd2608;
        19: atan_turns = 32'd1304;
        20: atan_turns = 32'd652;
        21: atan_turns = 32'd326;
        22: atan_turns = 32'd163;
        23: atan_turns = 32'd81;
        24: atan_turns = 32'd41;
        25: atan_turns = 32'd20;
        26: atan_turns = 32'd10;
        27: atan_turns = 32'd5;
        28: atan_turns = 32'd3;
        29: atan_turns = 32'd1;
        30: atan_turns = 32'd1;
        default: atan_turns = 32'd0;
      endcase
    end
  endfunction

  localparam signed [AW-1:0] QUARTER = 32'sh4000_0000;

  // QUADRANT PRE-ROTATION
  wire signed [IW-1:0] cordic_x_in = {{3{in_x[WIDTH-1]}}, in_x, {FRAC{1'b0}}};
  wire signed [IW-1:0] cordic_y_in = {{3{in_y[WIDTH-1]}}, in_y, {FRAC{1'b0}}};
  wire signed [AW-1:0] cordic_a_in = {in_angle, {(AW - ANGLE_W) {1'b0}}};

  reg signed  [IW-1:0] cordic_x_s0;
  reg signed  [IW-1:0] cordic_y_s0;
  reg signed  [AW-1:0] cordic_z_s0;

  always @* begin
    cordic_x_s0 = cordic_x_in;
    cordic_y_s0 = cordic_y_in;
    cordic_z_s0 = (VECTORING != 0) ? {AW{1'b0}} : cordic_a_in;
    if (VECTORING != 0) begin
      if (cordic_x_in < 0) begin
        if (cordic_y_in >= 0) begin
          cordic_x_s0 = cordic_y_in;
          cordic_y_s0 = -cordic_x_in;
          cordic_z_s0 = QUARTER;
        end else begin
          cordic_x_s0 = -cordic_y_in;
          cordic_y_s0 = cordic_x_in;
          cordic_z_s0 = -QUARTER;
        end
      end
    end else begin
      if (cordic_a_in >= QUARTER) begin
        cordic_x_s0 = -cordic_y_in;
        cordic_y_s0 = cordic_x_in;
        cordic_z_s0 = cordic_a_in - QUARTER;
      end else if (cordic_a_in < -QUARTER) begin
        cordic_x_s0 = cordic_y_in;
        cordic_y_s0 = -cordic_x_in;
        cordic_z_s0 = cordic_a_in + QUARTER;
      end
    end
  end

  // ITERATION PIPELINE
  reg signed [IW-1:0] cordic_x_q[0:NSTAGE];
  reg signed [IW-1:0] cordic_y_q[0:NSTAGE];
  reg signed [AW-1:0] cordic_z_q[0:NSTAGE];
  reg [NSTAGE+1:0] cordic_valid_q;

  always @(posedge clk) begin
    if (in_valid) begin
      cordic_x_q[0] <= cordic_x_s0;
      cordic_y_q[0] <= cordic_y_s0;
      cordic_z_q[0] <= cordic_z_s0;
    end
  end

  genvar stage;
  generate
    for (stage = 0; stage < NSTAGE; stage = stage + 1) begin : g_stage
      reg signed [IW-1:0] step_x;
      reg signed [IW-1:0] step_y;
      reg signed [AW-1:0] step_z;
      reg signed [IW-1:0] step_x_next;
      integer             iter;
      integer             shift;

      always @* begin
        step_x = cordic_x_q[stage];
        step_y = cordic_y_q[stage];
        step_z = cordic_z_q[stage];
        for (iter = 0; iter < PER_STAGE; iter = iter + 1) begin
          shift = stage * PER_STAGE + iter;
          if (shift < ITER) begin
            if ((VECTORING != 0) ? (step_y < 0) : (step_z >= 0)) begin
              step_x_next = step_x - (step_y >>> shift);
              step_y      = step_y + (step_x >>> shift);
              step_z      = step_z - $signed(atan_turns(shift));
            end else begin
              step_x_next = step_x + (step_y >>> shift);
              step_y      = step_y - (step_x >>> shift);
              step_z      = step_z + $signed(atan_turns(shift));
            end
            step_x = step_x_next;
          end
        end
      end

      always @(posedge clk) begin
        if (cordic_valid_q[stage]) begin
          cordic_x_q[stage+1] <= step_x;
          cordic_y_q[stage+1] <= step_y;
          cordic_z_q[stage+1] <= step_z;
        end
      end
    end
  endgenerate

  // GAIN AND OUTPUT
  wire signed [IW-1:0] cordic_x_end = cordic_x_q[NSTAGE];
  wire signed [IW-1:0] cordic_y_end = cordic_y_q[NSTAGE];

  // 1/K = 2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-13 - 2^-14 + 2^-16
  function signed [IW-1:0] gain_scale;
    input signed [IW-1:0] value;
    begin
      gain_scale = (value >>> 1) + (value >>> 3) - (value >>> 6) - (value >>> 9)
                 - (value >>> 13) - (value >>> 14) + (value >>> 16);
    end
  endfunction

  wire signed [IW-1:0] cordic_x_gain = (GAIN_COMP != 0) ? gain_scale(cordic_x_end) : cordic_x_end;
  wire signed [IW-1:0] cordic_y_gain = (GAIN_COMP != 0) ? gain_scale(cordic_y_end) : cordic_y_end;

  function signed [OUT_W-1:0] round_sat;
    input signed [IW-1:0] value;
    reg signed [IW:0] rounded;
    reg signed [IW:0] limit;
    begin
      rounded = ($signed({value[IW-1], value}) + $signed({{IW{1'b0}}, 1'b1} << (FRAC - 1))) >>> FRAC;
      limit   = $signed({{IW{1'b0}}, 1'b1} << (OUT_W - 1));
      if (rounded >= limit) begin
        round_sat = {1'b0, {(OUT_W - 1) {1'b1}}};
      end else if (rounded < -limit) begin
        round_sat = {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        round_sat = rounded[OUT_W-1:0];
      end
    end
  endfunction

  reg signed [OUT_W-1:0] cordic_x_out_q;
  reg signed [OUT_W-1:0] cordic_y_out_q;
  reg signed [ANGLE_W-1:0] cordic_a_out_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AW:0] cordic_z_round = {cordic_z_q[NSTAGE], 1'b0} + $signed({{AW{1'b0}}, 1'b1} << (AW - ANGLE_W));
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (cordic_valid_q[NSTAGE]) begin
      cordic_x_out_q <= round_sat(cordic_x_gain);
      cordic_y_out_q <= round_sat(cordic_y_gain);
      cordic_a_out_q <= cordic_z_round[AW-:ANGLE_W];
    end
  end

  // VALID PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_q <= {(NSTAGE + 2) {1'b0}};
    end else begin
      cordic_valid_q <= {cordic_valid_q[NSTAGE:0], in_valid};
    end
  end

  assign out_valid = cordic_valid_q[NSTAGE+1];
  assign out_x     = cordic_x_out_q;
  assign out_y     = cordic_y_out_q;
  assign out_angle = cordic_a_out_q;

endmodule
