// Serial divider that turns timing drift over a span of samples into a rate word
module dln_sync_rate (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        start,
    input  wire        resolved,  // peak jitter small enough for the drift
    input  wire [19:0] drift,  // samples, signed
    input  wire [31:0] span,   // samples
    output wire        done,
    output wire [23:0] rate
);

  localparam integer MAG_W = 16;
  localparam integer FRAC_W = 32;  // rate word is the ratio x 2^32
  localparam integer NUM_W = MAG_W + FRAC_W;
  localparam integer RATE_W = 24;
  localparam [5:0] STEPS = NUM_W[5:0];
  // An estimate beyond about 122 ppm, or from a drift within the few samples of
  // peak jitter, says more about the noise than the offset and is given as 0.
  localparam integer LIMIT_LOG2 = 19;
  localparam [MAG_W-1:0] DRIFT_MIN = 4;

  // MAGNITUDE AND SIGN
  wire drift_neg = drift[19];
  wire [19:0] drift_abs = drift_neg ? (~drift + 20'd1) : drift;
  wire [MAG_W-1:0] drift_mag = (|drift_abs[19:MAG_W]) ? {MAG_W{1'b1}} : drift_abs[MAG_W-1:0];

  // RESTORING DIVISION, ONE QUOTIENT BIT PER CYCLE
  reg rate_busy_q;
  reg [5:0] rate_step_q;
  reg [NUM_W-1:0] rate_num_q;
  reg [31:0] rate_rem_q;
  reg [NUM_W-2:0] rate_quo_q;
  reg [31:0] rate_span_q;
  reg rate_neg_q;
  reg rate_done_q;
  reg [RATE_W-1:0] rate_word_q;

  wire [32:0] rem_shift = {rate_rem_q[31:0], rate_num_q[NUM_W-1]};
  wire rem_ge = rem_shift >= {1'b0, rate_span_q};
  wire [31:0] rem_diff = rem_shift[31:0] - rate_span_q;
  wire [NUM_W-1:0] quo_next = {rate_quo_q, rem_ge};
  wire quo_over = |quo_next[NUM_W-1:LIMIT_LOG2];
  wire [RATE_W-1:0] mag_sat = quo_over ? {RATE_W{1'b0}} :
      {{(RATE_W - LIMIT_LOG2) {1'b0}}, quo_next[LIMIT_LOG2-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_busy_q <= 1'b0;
      rate_step_q <= 6'd0;
      rate_num_q  <= {NUM_W{1'b0}};
      rate_rem_q  <= 32'd0;
      rate_quo_q  <= {(NUM_W - 1) {1'b0}};
      rate_span_q <= 32'd0;
      rate_neg_q  <= 1'b0;
      rate_done_q <= 1'b0;
      rate_word_q <= {RATE_W{1'b0}};
    end else if (clear) begin
      rate_busy_q <= 1'b0;
      rate_step_q <= 6'd0;
      rate_done_q <= 1'b0;
      rate_word_q <= {RATE_W{1'b0}};
    end else begin
      rate_done_q <= 1'b0;
      if (start) begin
        if (span == 32'd0 || drift_mag < DRIFT_MIN || !resolved) begin
          rate_done_q <= 1'b1;
          rate_word_q <= {RATE_W{1'b0}};
        end else begin
          rate_busy_q <= 1'b1;
          rate_step_q <= STEPS;
          rate_num_q  <= {drift_mag, {FRAC_W{1'b0}}};
          rate_rem_q  <= 32'd0;
          rate_quo_q  <= {(NUM_W - 1) {1'b0}};
          rate_span_q <= span;
          rate_neg_q  <= drift_neg;
        end
      end else if (rate_busy_q) begin
        rate_rem_q  <= rem_ge ? rem_diff : rem_shift[31:0];
        rate_quo_q  <= quo_next[NUM_W-2:0];
        rate_num_q  <= {rate_num_q[NUM_W-2:0], 1'b0};
        rate_step_q <= rate_step_q - 6'd1;
        if (rate_step_q == 6'd1) begin
          rate_busy_q <= 1'b0;
          rate_done_q <= 1'b1;
          rate_word_q <= rate_neg_q ? (~mag_sat + {{(RATE_W - 1) {1'b0}}, 1'b1}) : mag_sat;
        end
      end
    end
  end

  assign done = rate_done_q;
  assign rate = rate_word_q;

endmodule
