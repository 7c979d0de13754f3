// Serial restoring divider for the per-symbol pilot-grid setup
module dln_chest_div #(
    parameter integer NUM_W = 15,
    parameter integer DEN_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,
    input  wire             start,
    input  wire [NUM_W-1:0] numerator,
    input  wire [DEN_W-1:0] denominator,
    output wire             busy,
    output wire             done,
    output wire [NUM_W-1:0] quotient,
    output wire [DEN_W-1:0] remainder
);

  localparam integer COUNT_W = $clog2(NUM_W + 1);

  reg  [COUNT_W-1:0] div_count_q;
  reg                div_busy_q;
  reg                div_done_q;
  reg  [  NUM_W-1:0] div_num_q;
  reg  [  DEN_W-1:0] div_den_q;
  reg  [  NUM_W-1:0] div_quot_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [    DEN_W:0] div_rem_q;  // top bit is always clear after a step
  /* verilator lint_on UNUSEDSIGNAL */

  wire [    DEN_W:0] div_trial = {div_rem_q[DEN_W-1:0], div_num_q[NUM_W-1]};
  wire               div_fits = (div_trial >= {1'b0, div_den_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_count_q <= {COUNT_W{1'b0}};
      div_busy_q  <= 1'b0;
      div_done_q  <= 1'b0;
      div_num_q   <= {NUM_W{1'b0}};
      div_den_q   <= {DEN_W{1'b0}};
      div_quot_q  <= {NUM_W{1'b0}};
      div_rem_q   <= {(DEN_W + 1) {1'b0}};
    end else if (clr) begin
      div_busy_q <= 1'b0;
      div_done_q <= 1'b0;
    end else if (start) begin
      div_count_q <= NUM_W[COUNT_W-1:0];
      div_busy_q  <= 1'b1;
      div_done_q  <= 1'b0;
      div_num_q   <= numerator;
      div_den_q   <= denominator;
      div_quot_q  <= {NUM_W{1'b0}};
      div_rem_q   <= {(DEN_W + 1) {1'b0}};
    end else if (div_busy_q) begin
      div_num_q   <= div_num_q << 1;
      div_quot_q  <= {div_quot_q[NUM_W-2:0], div_fits};
      div_rem_q   <= div_fits ? (div_trial - {1'b0, div_den_q}) : div_trial;
      div_count_q <= div_count_q - 1'b1;
      if (div_count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
        div_busy_q <= 1'b0;
        div_done_q <= 1'b1;
      end
    end else begin
      div_done_q <= 1'b0;
    end
  end

  assign busy      = div_busy_q;
  assign done      = div_done_q;
  assign quotient  = div_quot_q;
  assign remainder = div_rem_q[DEN_W-1:0];

endmodule
