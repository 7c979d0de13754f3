// Readout cells turned back by the window offset at their carrier
module dln_pmap_turn #(
    parameter integer TURN_ITER = 12
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    // SYMBOL
    input  wire        start,
    input  wire [14:0] shift,  // window offset b, samples
    input  wire [ 3:0] log2,
    input  wire [14:0] first,  // readout address of the first carrier
    output wire        ready,

    // CELLS IN CARRIER ORDER
    input  wire        cell_valid,
    input  wire [23:0] cell_data,
    output wire [23:0] turned
);

  `include "dln_defs.vh"

  localparam integer ANGLE_W = DLN_PHASE_W;  // turns x 2^16
  localparam integer SHIFT_W = 15;
  localparam [4:0] ANGLE_LOG2 = ANGLE_W[4:0];

  // FIRST CARRIER PHASE
  // The first carrier's bin is K0 - N/2, which is K0 with its top bit flipped
  // modulo N. Scaled to 2^16 per turn the product and the step are whole
  // numbers at every size, so the phase holds no rounding error.
  wire [4:0] scale_log2 = ANGLE_LOG2 - {1'b0, log2};
  wire [ ANGLE_W-1:0] first_bin = ({1'b0, first} ^ ({{(ANGLE_W - 1) {1'b0}}, 1'b1} << (log2 - 4'd1))) &
                                  (({{(ANGLE_W - 1) {1'b0}}, 1'b1} << log2) - 1'b1);
  wire [ANGLE_W-1:0] prod_bin = first_bin << scale_log2;
  wire prod_busy;
  wire prod_done;
  wire [ANGLE_W-1:0] prod_angle;

  dln_serial_product #(
      .MULTIPLIER_W(SHIFT_W),
      .PRODUCT_W   (ANGLE_W),
      .SIGNED      (0)
  ) u_product (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (sw_rst),
      .start       (start),
      .multiplicand(prod_bin),
      .multiplier  (shift),
      .busy        (prod_busy),
      .done        (prod_done),
      .product     (prod_angle)
  );

  // TURN STEPPED PER CARRIER
  // The product is taken in the cycle that it is done, so that a cell in that
  // cycle already turns by it.
  reg  [ANGLE_W-1:0] turn_step_q;
  reg  [ANGLE_W-1:0] turn_angle_q;
  reg                turn_ready_q;

  wire [ANGLE_W-1:0] turn_angle = prod_done ? prod_angle : turn_angle_q;
  wire               turn_advance = cell_valid && !sw_rst && !start && !prod_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_ready_q <= 1'b0;
      turn_step_q  <= {ANGLE_W{1'b0}};
      turn_angle_q <= {ANGLE_W{1'b0}};
    end else begin
      turn_angle_q <= turn_advance ? turn_angle + turn_step_q : turn_angle;
      if (sw_rst) begin
        turn_ready_q <= 1'b0;
      end else if (start) begin
        turn_ready_q <= 1'b0;
        turn_step_q  <= {1'b0, shift} << scale_log2;
      end else if (prod_done) begin
        turn_ready_q <= 1'b1;
      end
    end
  end

  assign ready = turn_ready_q || prod_done;

  // CORDIC
  wire                           rot_valid;
  wire signed [DLN_SAMPLE_W-1:0] rot_i;
  wire signed [DLN_SAMPLE_W-1:0] rot_q;
  wire signed [     ANGLE_W-1:0] rot_rest;

  dln_cordic #(
      .WIDTH    (DLN_SAMPLE_W),
      .ANGLE_W  (ANGLE_W),
      .ITER     (TURN_ITER),
      .PER_STAGE(2),
      .VECTORING(0),
      .GAIN_COMP(1)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cell_valid),
      .in_x     (cell_data[11:0]),
      .in_y     (cell_data[23:12]),
      .in_angle (turn_angle),
      .out_valid(rot_valid),
      .out_x    (rot_i),
      .out_y    (rot_q),
      .out_angle(rot_rest)
  );

  assign turned = {rot_q, rot_i};

  wire unused_turn = &{1'b0, rot_valid, rot_rest};

endmodule
