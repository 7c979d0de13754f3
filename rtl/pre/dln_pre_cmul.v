// Complex product a * conj(b) on one multiplier over four cycles.
module dln_pre_cmul #(
    parameter integer A_W = 12,
    parameter integer B_W = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clr,
    input  wire                    start,
    input  wire signed [  A_W-1:0] a_re,
    input  wire signed [  A_W-1:0] a_im,
    input  wire signed [  B_W-1:0] b_re,
    input  wire signed [  B_W-1:0] b_im,
    output reg signed  [A_W+B_W:0] re,
    output reg signed  [A_W+B_W:0] im
);

  localparam integer P_W = A_W + B_W;
  localparam integer STEPS = 4;

  // STEP SEQUENCE
  reg [STEPS:1] cmul_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmul_step_q <= {STEPS{1'b0}};
    end else if (clr) begin
      cmul_step_q <= {STEPS{1'b0}};
    end else begin
      cmul_step_q <= {cmul_step_q[STEPS-1:1], start};
    end
  end

  // OPERANDS
  reg signed [A_W-1:0] cmul_ar_q;
  reg signed [A_W-1:0] cmul_ai_q;
  reg signed [B_W-1:0] cmul_br_q;
  reg signed [B_W-1:0] cmul_bi_q;

  always @(posedge clk) begin
    if (start) begin
      cmul_ar_q <= a_re;
      cmul_ai_q <= a_im;
      cmul_br_q <= b_re;
      cmul_bi_q <= b_im;
    end
  end

  reg signed [A_W-1:0] cmul_mul_a;
  reg signed [B_W-1:0] cmul_mul_b;

  always @* begin
    case (1'b1)
      cmul_step_q[1]: begin
        cmul_mul_a = cmul_ar_q;
        cmul_mul_b = cmul_br_q;
      end
      cmul_step_q[2]: begin
        cmul_mul_a = cmul_ai_q;
        cmul_mul_b = cmul_bi_q;
      end
      cmul_step_q[3]: begin
        cmul_mul_a = cmul_ai_q;
        cmul_mul_b = cmul_br_q;
      end
      default: begin  // step 4
        cmul_mul_a = cmul_ar_q;
        cmul_mul_b = cmul_bi_q;
      end
    endcase
  end

  // MULTIPLY AND ACCUMULATE
  wire signed [P_W-1:0] cmul_prod = cmul_mul_a * cmul_mul_b;
  reg signed  [P_W-1:0] cmul_part_q;

  always @(posedge clk) begin
    if (cmul_step_q[1] || cmul_step_q[3]) begin
      cmul_part_q <= cmul_prod;
    end
    if (cmul_step_q[2]) begin
      re <= $signed({cmul_part_q[P_W-1], cmul_part_q}) + $signed({cmul_prod[P_W-1], cmul_prod});
    end
    if (cmul_step_q[4]) begin
      im <= $signed({cmul_part_q[P_W-1], cmul_part_q}) - $signed({cmul_prod[P_W-1], cmul_prod});
    end
  end

endmodule
