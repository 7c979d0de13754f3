// Pilot-based MER: error-to-reference ratio per pair, block mean and the loss count
module dln_trk_mer #(
    parameter integer WIDE_W = 42
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,
    input wire clr,  // tracking ended

    input wire [31:0] mer_ctrl,

    input wire              eval_valid,
    input wire [WIDE_W-1:0] eval_error,
    input wire [WIDE_W-1:0] eval_quarter_error,
    input wire [WIDE_W-1:0] eval_reference,
    input wire              eval_warm,

    output reg  [15:0] trk_mer,
    output reg         trk_mer_valid,
    output reg         trk_mer_loss,
    output reg         mer_pair_done,  // the pair's ratio is known
    output reg         mer_pair_good,  // and the loops may use the pair
    output reg         mer_pair_rate   // or the rate loop alone may
);

  localparam integer QUOT_W = 17;  // the ratio is at most 1
  localparam [4:0] QUOT_STEPS = 5'd17;
  localparam [3:0] AVERAGE_MAX = 4'd8;
  localparam [QUOT_W-1:0] GATE_LIMIT = 17'd32768;  // quarter error ratio of 1/2

  wire [ 3:0] ctrl_average = (mer_ctrl[3:0] > AVERAGE_MAX) ? AVERAGE_MAX : mer_ctrl[3:0];
  wire [15:0] ctrl_threshold = mer_ctrl[23:8];
  wire [ 7:0] ctrl_count = mer_ctrl[31:24];
  wire unused_ctrl = &{1'b0, mer_ctrl[7:4]};

  // SERIAL DIVIDER
  // floor(2^16 * error / reference), one quotient bit per cycle, first for
  // the MER and then for the quarter error that gates the loops
  reg               div_run_q;
  reg               div_gate_q;  // second pass
  reg  [WIDE_W-1:0] gate_error_q;
  reg               gate_warm_q;
  reg  [       4:0] div_step_q;
  reg  [  WIDE_W:0] div_rem_q;
  reg  [WIDE_W-1:0] div_den_q;
  reg  [QUOT_W-1:0] div_quot_q;
  reg               div_done_q;

  wire [  WIDE_W:0] div_trial = (div_step_q == 5'd0) ? div_rem_q : {div_rem_q[WIDE_W-1:0], 1'b0};
  wire              div_fits = div_trial >= {1'b0, div_den_q};
  wire [QUOT_W-1:0] div_quot_next = {div_quot_q[QUOT_W-2:0], div_fits};
  wire              div_last = div_run_q && (div_step_q == QUOT_STEPS - 5'd1);

  // BLOCK MEAN AND LOSS COUNT
  reg  [      23:0] block_sum_q;
  reg  [       8:0] block_count_q;
  reg  [       7:0] loss_run_q;

  wire [      15:0] ratio_sat = div_quot_q[16] ? 16'hFFFF : div_quot_q[15:0];
  wire [      23:0] block_sum_next = block_sum_q + {8'd0, ratio_sat};
  wire [       8:0] block_count_next = block_count_q + 9'd1;
  wire              block_full = block_count_next == (9'd1 << ctrl_average);
  wire              ratio_high = div_quot_q > {1'b0, ctrl_threshold};
  wire              gate_high = (ctrl_count != 8'd0) ? ratio_high : (div_quot_q >= GATE_LIMIT);
  wire              empty_pair = eval_valid && (eval_reference == {WIDE_W{1'b0}});
  wire              ratio_done = div_done_q && !div_gate_q;
  wire              gate_done = div_done_q && div_gate_q;
  wire [       7:0] loss_run_next = !ratio_high ? 8'd0 :
                                    (loss_run_q == 8'hFF) ? 8'hFF : loss_run_q + 8'd1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      23:0] block_mean = block_sum_next >> ctrl_average;  // at most 16 bits
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_run_q     <= 1'b0;
      div_gate_q    <= 1'b0;
      div_step_q    <= 5'd0;
      div_done_q    <= 1'b0;
      block_sum_q   <= 24'd0;
      block_count_q <= 9'd0;
      loss_run_q    <= 8'd0;
      trk_mer       <= 16'd0;
      trk_mer_valid <= 1'b0;
      trk_mer_loss  <= 1'b0;
      mer_pair_done <= 1'b0;
      mer_pair_good <= 1'b0;
      mer_pair_rate <= 1'b0;
      gate_warm_q   <= 1'b0;
    end else if (sw_rst || clr) begin
      div_run_q     <= 1'b0;
      div_gate_q    <= 1'b0;
      div_step_q    <= 5'd0;
      div_done_q    <= 1'b0;
      block_sum_q   <= 24'd0;
      block_count_q <= 9'd0;
      loss_run_q    <= 8'd0;
      trk_mer_valid <= 1'b0;
      trk_mer_loss  <= 1'b0;
      mer_pair_done <= 1'b0;
      mer_pair_good <= 1'b0;
      mer_pair_rate <= 1'b0;
      gate_warm_q   <= 1'b0;
    end else begin
      trk_mer_loss <= 1'b0;
      div_done_q   <= div_last;

      // A pair whose quarter ratio is above the loss threshold, or half
      // or more with the loss check off, leaves the words alone, because a
      // fade or a carrier jump would walk them off and acquisition does not
      // measure the rate again at 1K and 2K. A warm pair still moves the rate
      // word, because a clock offset that acquisition left at 0 spreads the
      // phase inside each quarter and so raises the ratio itself.
      mer_pair_done <= gate_done || empty_pair;
      mer_pair_good <= gate_done && !gate_high;
      mer_pair_rate <= gate_done && gate_warm_q;
      if (eval_valid) begin
        gate_warm_q <= eval_warm;
      end
      if (eval_valid && (eval_reference != {WIDE_W{1'b0}})) begin
        div_run_q  <= 1'b1;
        div_gate_q <= 1'b0;
        div_step_q <= 5'd0;
      end else if (ratio_done) begin
        div_run_q  <= 1'b1;
        div_gate_q <= 1'b1;
        div_step_q <= 5'd0;
      end else if (div_last) begin
        div_run_q <= 1'b0;
      end else if (div_run_q) begin
        div_step_q <= div_step_q + 5'd1;
      end

      if (ratio_done) begin
        if (block_full) begin
          block_sum_q   <= 24'd0;
          block_count_q <= 9'd0;
          trk_mer       <= block_mean[15:0];
          trk_mer_valid <= 1'b1;
        end else begin
          block_sum_q   <= block_sum_next;
          block_count_q <= block_count_next;
        end
      end

      // The loss count takes the quarter ratio, so the phase slope that the
      // rate loop is pulling in does not end tracking. Warm pairs leave it.
      if (gate_done && !gate_warm_q) begin
        loss_run_q   <= loss_run_next;
        trk_mer_loss <= (ctrl_count != 8'd0) && (loss_run_next == ctrl_count);
      end
    end
  end

  always @(posedge clk) begin
    if (eval_valid) begin
      div_rem_q    <= {1'b0, eval_error};
      div_den_q    <= eval_reference;
      div_quot_q   <= {QUOT_W{1'b0}};
      gate_error_q <= eval_quarter_error;
    end else if (ratio_done) begin
      div_rem_q  <= {1'b0, gate_error_q};
      div_quot_q <= {QUOT_W{1'b0}};
    end else if (div_run_q) begin
      div_rem_q  <= div_fits ? (div_trial - {1'b0, div_den_q}) : div_trial;
      div_quot_q <= div_quot_next;
    end
  end

endmodule
