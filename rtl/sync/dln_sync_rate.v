// Sample-clock estimate from the drift of the preamble starts over whole frames
module dln_sync_rate (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        start,
    input  wire        anchored,   // an earlier preamble start of this acquisition is held
    input  wire [31:0] span,       // samples from that start to the latest one
    input  wire [17:0] step,       // N + G
    input  wire [11:0] nsym,
    output wire        done,
    output wire [23:0] rate
);

  `include "dln_defs.vh"

  localparam [31:0] PRE_LEN = DLN_PRE_LEN;
  localparam integer STEP_W = 18;
  localparam integer NSYM_W = 12;
  localparam integer LEN_W = STEP_W + NSYM_W + 1;  // frame length
  localparam integer FRAMES_W = 8;
  localparam integer WORK_W = LEN_W + FRAMES_W + 1;
  localparam integer MAG_W = 16;
  localparam integer FRAC_W = 32;  // rate word is the ratio x 2^32
  localparam integer NUM_W = MAG_W + FRAC_W;
  localparam integer RATE_W = 24;
  localparam [5:0] STEPS = NUM_W[5:0];
  localparam [3:0] LEN_STEPS = NSYM_W[3:0];
  localparam [3:0] FRAME_STEPS = FRAMES_W[3:0];
  // An estimate beyond about 122 ppm says more about a poor detection than
  // about the clock, and one from a span below 2^18 samples can be off by
  // more than the rate loop's accuracy, so both are given as 0.
  localparam integer LIMIT_LOG2 = 19;
  localparam integer SPAN_MIN_LOG2 = 18;
  // On the long-echo profile the preamble peak can sit up to 9 samples late on
  // a later part of the echo in one frame and on the first path in another,
  // so a drift below 12 samples is given as 0 rather than as an error that
  // the loops must undo.
  localparam [MAG_W-1:0] DRIFT_MIN = 16'd12;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LENGTH = 3'd1;
  localparam [2:0] ST_ALIGN = 3'd2;
  localparam [2:0] ST_FRAMES = 3'd3;
  localparam [2:0] ST_DRIFT = 3'd4;
  localparam [2:0] ST_RATIO = 3'd5;

  reg [2:0] rate_state_q;
  reg [3:0] rate_count_q;
  reg [5:0] rate_step_q;
  reg [WORK_W-1:0] rate_len_q;  // frame length, then shifted for the frame count
  reg [NSYM_W-1:0] rate_nsym_q;
  reg [WORK_W-1:0] rate_left_q;  // span plus half a frame, less the counted frames
  reg [LEN_W-1:0] rate_half_q;  // half a frame
  reg [FRAMES_W-1:0] rate_frames_q;
  reg [NUM_W-1:0] rate_num_q;
  reg [31:0] rate_rem_q;
  reg [NUM_W-2:0] rate_quo_q;
  reg [31:0] rate_span_q;
  reg rate_neg_q;
  reg rate_done_q;
  reg [RATE_W-1:0] rate_word_q;

  // FRAME LENGTH, ONE SYMBOL-COUNT BIT PER CYCLE
  wire [WORK_W-1:0] step_ext = {{(WORK_W - STEP_W) {1'b0}}, step};
  wire [WORK_W-1:0] step_term = rate_nsym_q[NSYM_W-1] ? step_ext : {WORK_W{1'b0}};
  wire [WORK_W-1:0] len_next = (rate_len_q << 1) + step_term;
  wire [WORK_W-1:0] pre_len_ext = {{(WORK_W - 32) {1'b0}}, PRE_LEN};

  // FRAME COUNT, ROUNDED, ONE BIT PER CYCLE
  wire [WORK_W-1:0] span_ext = {{(WORK_W - 32) {1'b0}}, rate_span_q};
  wire [WORK_W-1:0] len_half = rate_len_q >> 1;
  wire [WORK_W-1:0] len_top = rate_len_q << FRAMES_W;
  wire frames_ge = rate_left_q >= rate_len_q;

  // DRIFT, THE REMAINDER LESS HALF A FRAME
  wire [WORK_W-1:0] half_ext = {{(WORK_W - LEN_W) {1'b0}}, rate_half_q};
  wire drift_neg = rate_left_q < half_ext;
  wire [WORK_W-1:0] drift_abs = drift_neg ? (half_ext - rate_left_q) : (rate_left_q - half_ext);
  wire drift_big = |drift_abs[WORK_W-1:MAG_W];

  // RATIO, ONE QUOTIENT BIT PER CYCLE
  wire [32:0] rem_shift = {rate_rem_q[31:0], rate_num_q[NUM_W-1]};
  wire rem_ge = rem_shift >= {1'b0, rate_span_q};
  wire [31:0] rem_diff = rem_shift[31:0] - rate_span_q;
  wire [NUM_W-1:0] quo_next = {rate_quo_q, rem_ge};
  wire quo_over = |quo_next[NUM_W-1:LIMIT_LOG2];
  wire [RATE_W-1:0] mag_sat = quo_over ? {RATE_W{1'b0}} :
      {{(RATE_W - LIMIT_LOG2) {1'b0}}, quo_next[LIMIT_LOG2-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_state_q  <= ST_IDLE;
      rate_count_q  <= 4'd0;
      rate_step_q   <= 6'd0;
      rate_len_q    <= {WORK_W{1'b0}};
      rate_nsym_q   <= {NSYM_W{1'b0}};
      rate_left_q   <= {WORK_W{1'b0}};
      rate_half_q   <= {LEN_W{1'b0}};
      rate_frames_q <= {FRAMES_W{1'b0}};
      rate_num_q    <= {NUM_W{1'b0}};
      rate_rem_q    <= 32'd0;
      rate_quo_q    <= {(NUM_W - 1) {1'b0}};
      rate_span_q   <= 32'd0;
      rate_neg_q    <= 1'b0;
      rate_done_q   <= 1'b0;
      rate_word_q   <= {RATE_W{1'b0}};
    end else if (clear) begin
      rate_state_q <= ST_IDLE;
      rate_done_q  <= 1'b0;
      rate_word_q  <= {RATE_W{1'b0}};
    end else begin
      rate_done_q <= 1'b0;
      case (rate_state_q)
        ST_IDLE: begin
          if (start) begin
            if (!anchored || span[31:SPAN_MIN_LOG2] == {(32 - SPAN_MIN_LOG2) {1'b0}}) begin
              rate_done_q <= 1'b1;
              rate_word_q <= {RATE_W{1'b0}};
            end else begin
              rate_state_q <= ST_LENGTH;
              rate_count_q <= LEN_STEPS;
              rate_nsym_q  <= nsym;
              rate_len_q   <= {WORK_W{1'b0}};
              rate_span_q  <= span;
            end
          end
        end
        ST_LENGTH: begin
          rate_nsym_q  <= {rate_nsym_q[NSYM_W-2:0], 1'b0};
          rate_count_q <= rate_count_q - 4'd1;
          if (rate_count_q == 4'd1) begin
            rate_state_q <= ST_ALIGN;
            rate_len_q   <= len_next + pre_len_ext;
          end else begin
            rate_len_q <= len_next;
          end
        end
        ST_ALIGN: begin
          rate_half_q   <= len_half[LEN_W-1:0];
          rate_left_q   <= span_ext + len_half;
          rate_frames_q <= {FRAMES_W{1'b0}};
          if (span_ext + len_half >= len_top) begin
            rate_state_q <= ST_IDLE;
            rate_done_q  <= 1'b1;
            rate_word_q  <= {RATE_W{1'b0}};
          end else begin
            rate_state_q <= ST_FRAMES;
            rate_count_q <= FRAME_STEPS;
            rate_len_q   <= rate_len_q << (FRAMES_W - 1);
          end
        end
        ST_FRAMES: begin
          if (frames_ge) begin
            rate_left_q <= rate_left_q - rate_len_q;
          end
          rate_frames_q <= {rate_frames_q[FRAMES_W-2:0], frames_ge};
          rate_len_q    <= rate_len_q >> 1;
          rate_count_q  <= rate_count_q - 4'd1;
          if (rate_count_q == 4'd1) begin
            rate_state_q <= ST_DRIFT;
          end
        end
        ST_DRIFT: begin
          if (rate_frames_q == {FRAMES_W{1'b0}} || drift_big || (drift_abs[MAG_W-1:0] < DRIFT_MIN)) begin
            rate_state_q <= ST_IDLE;
            rate_done_q  <= 1'b1;
            rate_word_q  <= {RATE_W{1'b0}};
          end else begin
            rate_state_q <= ST_RATIO;
            rate_step_q  <= STEPS;
            rate_num_q   <= {drift_abs[MAG_W-1:0], {FRAC_W{1'b0}}};
            rate_rem_q   <= 32'd0;
            rate_quo_q   <= {(NUM_W - 1) {1'b0}};
            rate_neg_q   <= drift_neg;
          end
        end
        ST_RATIO: begin
          rate_rem_q  <= rem_ge ? rem_diff : rem_shift[31:0];
          rate_quo_q  <= quo_next[NUM_W-2:0];
          rate_num_q  <= {rate_num_q[NUM_W-2:0], 1'b0};
          rate_step_q <= rate_step_q - 6'd1;
          if (rate_step_q == 6'd1) begin
            rate_state_q <= ST_IDLE;
            rate_done_q  <= 1'b1;
            rate_word_q  <= rate_neg_q ? (~mag_sat + {{(RATE_W - 1) {1'b0}}, 1'b1}) : mag_sat;
          end
        end
        default: begin
          rate_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign done = rate_done_q;
  assign rate = rate_word_q;

endmodule
