// Serial shift-add product, one multiplier bit a cycle
module dln_serial_product #(
    parameter integer MULTIPLIER_W = 16,
    parameter integer PRODUCT_W = 32,
    parameter integer SIGNED = 0
) (
    input wire clk,
    input wire rst_n,
    input wire clr,

    input  wire                    start,
    input  wire [   PRODUCT_W-1:0] multiplicand,
    input  wire [MULTIPLIER_W-1:0] multiplier,
    output wire                    busy,
    output wire                    done,
    output wire [   PRODUCT_W-1:0] product
);

  localparam integer COUNT_W = $clog2(MULTIPLIER_W + 1);
  localparam integer COUNT_LAST_I = MULTIPLIER_W - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = COUNT_LAST_I[COUNT_W-1:0];

  // CONTROL
  reg                busy_q;
  reg                done_q;
  reg  [COUNT_W-1:0] count_q;

  wire               count_end = (count_q == COUNT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
    end else if (clr) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
    end else if (start) begin
      busy_q  <= 1'b1;
      done_q  <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
    end else begin
      done_q <= busy_q && count_end;
      if (busy_q) begin
        busy_q  <= !count_end;
        count_q <= count_q + 1'b1;
      end
    end
  end

  // SHIFT AND ADD
  // A signed multiplier's top bit weighs -2^(MULTIPLIER_W-1), so the last
  // step subtracts.
  reg  [   PRODUCT_W-1:0] multiplicand_q;
  reg  [MULTIPLIER_W-1:0] multiplier_q;
  reg  [   PRODUCT_W-1:0] product_q;

  wire                    negate = (SIGNED != 0) && count_end;
  wire [   PRODUCT_W-1:0] addend = !multiplier_q[0] ? {PRODUCT_W{1'b0}} : negate ? -multiplicand_q : multiplicand_q;

  always @(posedge clk) begin
    if (start) begin
      multiplicand_q <= multiplicand;
      multiplier_q   <= multiplier;
      product_q      <= {PRODUCT_W{1'b0}};
    end else if (busy_q) begin
      multiplicand_q <= multiplicand_q << 1;
      multiplier_q   <= multiplier_q >> 1;
      product_q      <= product_q + addend;
    end
  end

  assign busy    = busy_q;
  assign done    = done_q;
  assign product = product_q;

endmodule
