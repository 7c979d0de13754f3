// Saturating 32-bit event counter, cleared by a register write
module dln_csr_counter #(
    parameter integer INC_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [INC_W-1:0] increment,
    output wire [     31:0] count
);

  localparam integer COUNT_W = 32;

  reg  [COUNT_W-1:0] cnt_value_q;
  wire [  COUNT_W:0] cnt_sum;

  assign cnt_sum = {1'b0, cnt_value_q} + {{(COUNT_W + 1 - INC_W) {1'b0}}, increment};

  // CLEAR BEFORE INCREMENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_value_q <= {COUNT_W{1'b0}};
    end else if (clear) begin
      cnt_value_q <= {COUNT_W{1'b0}};
    end else if (cnt_sum[COUNT_W]) begin
      cnt_value_q <= {COUNT_W{1'b1}};
    end else begin
      cnt_value_q <= cnt_sum[COUNT_W-1:0];
    end
  end

  assign count = cnt_value_q;

endmodule
