// Search cell turned by the phase of the window advance at its carrier
module dln_trk_turn (
    input wire clk,
    input wire rst_n,

    // advance as mantissa times 2^exponent, and exponent + 16 - log2 N
    input wire [3:0] mantissa,
    input wire [4:0] scale,

    input wire [14:0] carrier,  // four cycles ahead of its cell

    input  wire               cell_valid,
    input  wire signed [11:0] cell_i,
    input  wire signed [11:0] cell_q,
    output wire signed [12:0] turned_i,    // seven cycles after the cell
    output wire signed [12:0] turned_q
);

  localparam integer CELL_W = 13;  // a turned 12-bit cell needs one more bit

  reg [15:0] turn_part_a_q;
  reg [15:0] turn_part_b_q;
  reg [15:0] turn_prod_q;
  reg [15:0] turn_angle_q;
  reg [15:0] turn_angle_in_q;

  // ANGLE
  // Only the angle modulo one turn is needed, so the product keeps its low 16 bits.
  wire [15:0] carrier_ext = {1'b0, carrier};
  wire [15:0] part_a = (mantissa[3] ? (carrier_ext << 3) : 16'd0) +
                       (mantissa[2] ? (carrier_ext << 2) : 16'd0);
  wire [15:0] part_b = (mantissa[1] ? (carrier_ext << 1) : 16'd0) + (mantissa[0] ? carrier_ext : 16'd0);
  wire [31:0] turn_wide = {16'd0, turn_prod_q} << scale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_part_a_q   <= 16'd0;
      turn_part_b_q   <= 16'd0;
      turn_prod_q     <= 16'd0;
      turn_angle_q    <= 16'd0;
      turn_angle_in_q <= 16'd0;
    end else begin
      turn_part_a_q   <= part_a;
      turn_part_b_q   <= part_b;
      turn_prod_q     <= turn_part_a_q + turn_part_b_q;
      turn_angle_q    <= turn_wide[15:0];
      turn_angle_in_q <= turn_angle_q;
    end
  end

  // CORDIC
  wire               turn_valid;
  wire signed [15:0] turn_rest;

  dln_cordic #(
      .WIDTH    (CELL_W),
      .ANGLE_W  (16),
      .ITER     (10),
      .PER_STAGE(2),
      .VECTORING(0),
      .GAIN_COMP(1)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cell_valid),
      .in_x     ({cell_i[11], cell_i}),
      .in_y     ({cell_q[11], cell_q}),
      .in_angle (turn_angle_in_q),
      .out_valid(turn_valid),
      .out_x    (turned_i),
      .out_y    (turned_q),
      .out_angle(turn_rest)
  );

  wire unused_turn = &{1'b0, turn_valid, turn_rest, turn_wide[31:16]};

endmodule
