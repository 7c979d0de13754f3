// CORDIC rotation and vectoring against real arithmetic
module tb_cordic;

  localparam integer WIDTH = 16;
  localparam integer ANGLE_W = 16;
  localparam integer ITER = 16;
  localparam integer PER_STAGE = 2;
  localparam integer LATENCY = (ITER + PER_STAGE - 1) / PER_STAGE + 2;
  localparam integer VECTORS = 2000;
  localparam real TWO_PI = 6.283185307179586;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                      in_valid;
  reg signed [  WIDTH-1:0] in_x;
  reg signed [  WIDTH-1:0] in_y;
  reg signed [ANGLE_W-1:0] in_angle;

  wire                      rot_valid;
  wire signed [  WIDTH-1:0] rot_x;
  wire signed [  WIDTH-1:0] rot_y;
  wire signed [ANGLE_W-1:0] rot_angle;
  wire                      vec_valid;
  wire signed [    WIDTH:0] vec_x;
  wire signed [    WIDTH:0] vec_y;
  wire signed [ANGLE_W-1:0] vec_angle;

  dln_cordic #(
      .WIDTH    (WIDTH),
      .ANGLE_W  (ANGLE_W),
      .ITER     (ITER),
      .PER_STAGE(PER_STAGE),
      .VECTORING(0),
      .GAIN_COMP(1)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_angle (in_angle),
      .out_valid(rot_valid),
      .out_x    (rot_x),
      .out_y    (rot_y),
      .out_angle(rot_angle)
  );

  dln_cordic #(
      .WIDTH    (WIDTH),
      .ANGLE_W  (ANGLE_W),
      .ITER     (ITER),
      .PER_STAGE(PER_STAGE),
      .VECTORING(1),
      .GAIN_COMP(0)
  ) u_vec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_angle (in_angle),
      .out_valid(vec_valid),
      .out_x    (vec_x),
      .out_y    (vec_y),
      .out_angle(vec_angle)
  );

  // STIMULUS QUEUE
  real exp_rot_x[$];
  real exp_rot_y[$];
  real exp_mag[$];
  real exp_phase[$];
  integer checked;
  integer errors;
  real worst_rot;
  real worst_mag;
  real worst_phase;

  task automatic drive(input integer x, input integer y, input integer a);
    real xr, yr, ar;
    begin
      xr = x;
      yr = y;
      ar = TWO_PI * a / 65536.0;
      exp_rot_x.push_back(xr * $cos(ar) - yr * $sin(ar));
      exp_rot_y.push_back(xr * $sin(ar) + yr * $cos(ar));
      exp_mag.push_back(1.6467602581 * $sqrt(xr * xr + yr * yr));
      exp_phase.push_back($atan2(yr, xr) / TWO_PI * 65536.0);
      @(negedge clk);
      in_valid = 1'b1;
      in_x     = x[WIDTH-1:0];
      in_y     = y[WIDTH-1:0];
      in_angle = a[ANGLE_W-1:0];
    end
  endtask

  always @(posedge clk) begin
    real dx, dy, dm, dp, ex, ey, em, ep, tol;
    if (rot_valid) begin
      ex = exp_rot_x.pop_front();
      ey = exp_rot_y.pop_front();
      em = exp_mag.pop_front();
      ep = exp_phase.pop_front();
      dx = rot_x - ex;
      dy = rot_y - ey;
      dm = vec_x - em;
      dp = vec_angle - ep;
      if (dp > 32768.0) dp = dp - 65536.0;
      if (dp < -32768.0) dp = dp + 65536.0;
      if ($sqrt(dx * dx + dy * dy) > worst_rot) worst_rot = $sqrt(dx * dx + dy * dy);
      if ((dm < 0 ? -dm : dm) > worst_mag) worst_mag = (dm < 0 ? -dm : dm);
      // one LSB of magnitude moves the angle by 65536 / (2 pi |v|) LSB
      tol = 4.0 + 2.0 * 65536.0 / (TWO_PI * em / 1.6467602581);
      if ((dp < 0 ? -dp : dp) > worst_phase) worst_phase = (dp < 0 ? -dp : dp);
      if ($sqrt(dx * dx + dy * dy) > 3.0 || (dm < 0 ? -dm : dm) > 3.0
          || (dp < 0 ? -dp : dp) > tol) begin
        errors = errors + 1;
        if (errors < 6)
          $display("mismatch: rot (%0d,%0d) exp (%f,%f); mag %0d exp %f; phase %0d exp %f",
                   rot_x, rot_y, ex, ey, vec_x, em, vec_angle, ep);
      end
      checked = checked + 1;
    end
    if (rot_valid !== vec_valid) begin
      errors = errors + 1;
      $display("valid mismatch between instances");
    end
  end

  integer n;
  integer cycles;
  initial begin
    in_valid = 1'b0;
    in_x = 0;
    in_y = 0;
    in_angle = 0;
    checked = 0;
    errors = 0;
    worst_rot = 0.0;
    worst_mag = 0.0;
    worst_phase = 0.0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    // corners then random, amplitude kept so the rotated vector fits 16 bits
    drive(19000, 0, 0);
    drive(0, 19000, 16384);
    drive(-19000, 0, -32768);
    drive(-23170, -23170, 8192);
    drive(-32768, 0, 0);
    for (n = 0; n < VECTORS; n = n + 1) begin
      drive($urandom_range(46000) - 23000, $urandom_range(46000) - 23000, $urandom_range(65535));
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    cycles = 0;
    while (exp_rot_x.size() != 0 && cycles < 100) begin
      @(posedge clk);
      cycles = cycles + 1;
    end
    $display("checked %0d, worst rotation error %f, magnitude %f, phase %f LSB", checked, worst_rot,
             worst_mag, worst_phase);
    if (errors != 0 || checked != VECTORS + 5) begin
      $fatal(1, "cordic: %0d errors, %0d checked", errors, checked);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * (VECTORS * 3 + 1000));
    $fatal(1, "watchdog");
  end

endmodule
