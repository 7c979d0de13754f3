// Preamble arrival against the timing grid: miss check and averaged move
module dln_sync_arrival (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        pre_peak,
    input  wire [31:0] pre_peak_index,
    input  wire        pre_busy,        // the peak found the capture banks busy
    input  wire        decode,
    input  wire [31:0] decode_index,
    input  wire        decode_ok,       // strong, with the current size
    input  wire        seed,            // lock, the accepted preamble is measured
    input  wire [31:0] seed_index,
    input  wire [31:0] expect_cur,      // expected start of the current frame
    input  wire [31:0] expect_prev,
    input  wire [15:0] tolerance,
    input  wire [ 7:0] seed_tolerance,
    input  wire [ 3:0] avg_shift,       // average over 2^avg_shift preambles
    input  wire        new_frame,       // the grid moves at this frame start
    input  wire [15:0] move_taken,      // by this much of the pending move
    output wire        miss,
    output wire [15:0] move,            // whole samples, signed
    output wire [15:0] step             // decided last cycle, not yet made
);

  localparam integer DIST_W = 18;
  localparam integer ACC_W = 34;  // error sum over up to 2^15 frames

  // DISTANCE TO THE NEARER EXPECTED START
  // A preamble peak in the seed cycle is the fresher measurement and wins.
  // The expected starts are taken with the moves still waiting for a frame
  // start, which the grid does not hold yet. A move decided within the two
  // cycles after the peak is taken off when the measurement is stored.
  reg               arr_valid1_q;
  reg               arr_seed1_q;
  reg  [      31:0] arr_cur_q;
  reg  [      31:0] arr_prev_q;
  reg               arr_valid2_q;
  reg               arr_seed2_q;
  reg  [DIST_W-1:0] arr_err_q;
  reg  [DIST_W-2:0] arr_mag_q;
  reg  [      15:0] arr_late_q;  // move decided in the peak cycle
  wire [DIST_W-1:0] err_next;
  wire [DIST_W-2:0] mag_next;
  reg  [      15:0] arr_move_q;  // decided, not yet made at a frame start
  reg  [      15:0] arr_step_q;  // decided in the previous cycle
  wire              arr_meas = pre_peak | seed;
  wire [      31:0] arr_meas_index = pre_peak ? pre_peak_index : seed_index;
  wire [      31:0] arr_wait_ext = {{16{arr_move_q[15]}}, arr_move_q};

  dln_sync_nearest #(
      .DIST_W(DIST_W)
  ) u_nearest (
      .diff_a(arr_cur_q),
      .diff_b(arr_prev_q),
      .distance(err_next),
      .mag   (mag_next)
  );

  // BLOCK AVERAGE
  // The seed and the first preamble measured in tracking are blocks of one.
  // The window left by the symbol peaks can be a sample or two late, and
  // before the rate loop has pulled in the timing drifts with the clock
  // offset, so a frame left waiting for a whole block would carry that
  // error. The symbol peaks kept the grid within the lock tolerance, so a
  // seed beyond it is a stale or poor decode and is dropped without ending
  // tracking.
  reg [ACC_W-1:0] arr_acc_q;
  reg [15:0] arr_frames_q;
  reg arr_primed_q;  // a preamble in tracking has completed a block

  // DECODE CONFIRMATION
  // A peak is measured at once but joins a block only when its capture decodes
  // strong with the current size, so a false peak that took the capture moves
  // nothing. Only one capture is decoded at a time, so one measurement waits.
  // A move made at a frame start while it waits was already in its reference,
  // and only a move decided meanwhile is taken off it.
  reg               pd_busy1_q;
  reg               pd_busy2_q;
  reg               pd_valid_q;
  reg  [      31:0] pd_peak_q;  // start of the measured peak
  reg  [      31:0] pd_index_q;
  reg  [DIST_W-1:0] pd_err_q;

  wire [15:0] arr_limit = arr_seed2_q ? {8'd0, seed_tolerance} : tolerance;
  wire arr_over = arr_valid2_q & ({1'b0, arr_mag_q} > {{(DIST_W - 16) {1'b0}}, arr_limit});
  wire [DIST_W-1:0] step_ext = {{(DIST_W - 16) {arr_step_q[15]}}, arr_step_q};
  wire [DIST_W-1:0] late_ext = {{(DIST_W - 16) {arr_late_q[15]}}, arr_late_q};
  wire [DIST_W-1:0] pd_err_now = pd_err_q - step_ext;
  wire              pd_hit = pd_valid_q & decode & (decode_index == pd_index_q);
  wire              pd_take = pd_hit & decode_ok;
  wire              pd_store = arr_valid2_q & ~arr_seed2_q & ~pd_busy2_q;
  wire arr_miss = arr_over & ~arr_seed2_q;
  wire seed_take = arr_valid2_q & arr_seed2_q & ~arr_over;
  wire arr_take = seed_take | pd_take;
  wire [DIST_W-1:0] take_err = seed_take ? arr_err_q : pd_err_now;
  wire [3:0] block_shift = arr_primed_q ? avg_shift : 4'd0;
  wire [ACC_W-1:0] acc_sum = arr_acc_q + {{(ACC_W - DIST_W) {take_err[DIST_W-1]}}, take_err};
  wire [15:0] frames_next = arr_frames_q + 16'd1;
  wire [15:0] frames_goal = 16'd1 << block_shift;
  wire block_done = arr_take & (frames_next == frames_goal);
  wire [ ACC_W-1:0] acc_round = (block_shift == 4'd0) ? {ACC_W{1'b0}} :
      ({{(ACC_W - 1) {1'b0}}, 1'b1} << (block_shift - 4'd1));
  // the average is bounded by the tolerance, so its low half is the move
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] acc_avg = $signed(acc_sum + acc_round) >>> block_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] move_step = block_done ? acc_avg[15:0] : 16'd0;
  wire [15:0] move_base = new_frame ? (arr_move_q - move_taken) : arr_move_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid1_q <= 1'b0;
      arr_seed1_q  <= 1'b0;
      arr_cur_q    <= 32'd0;
      arr_prev_q   <= 32'd0;
      arr_valid2_q <= 1'b0;
      arr_seed2_q  <= 1'b0;
      arr_err_q    <= {DIST_W{1'b0}};
      arr_mag_q    <= {(DIST_W - 1) {1'b0}};
      arr_late_q   <= 16'd0;
      arr_acc_q    <= {ACC_W{1'b0}};
      arr_frames_q <= 16'd0;
      arr_move_q   <= 16'd0;
      arr_step_q   <= 16'd0;
      arr_primed_q <= 1'b0;
      pd_busy1_q   <= 1'b0;
      pd_busy2_q   <= 1'b0;
      pd_valid_q   <= 1'b0;
      pd_peak_q    <= 32'd0;
      pd_index_q   <= 32'd0;
      pd_err_q     <= {DIST_W{1'b0}};
    end else if (clear) begin
      arr_valid1_q <= 1'b0;
      arr_seed1_q  <= 1'b0;
      arr_valid2_q <= 1'b0;
      arr_seed2_q  <= 1'b0;
      arr_acc_q    <= {ACC_W{1'b0}};
      arr_frames_q <= 16'd0;
      arr_move_q   <= 16'd0;
      arr_step_q   <= 16'd0;
      arr_primed_q <= 1'b0;
      pd_busy1_q   <= 1'b0;
      pd_busy2_q   <= 1'b0;
      pd_valid_q   <= 1'b0;
    end else begin
      arr_valid1_q <= arr_meas;
      pd_busy1_q   <= pre_peak & pre_busy;
      pd_busy2_q   <= pd_busy1_q;
      arr_seed1_q  <= seed & ~pre_peak;
      if (pre_peak) begin
        pd_peak_q <= pre_peak_index;
      end
      if (arr_meas) begin
        arr_cur_q  <= arr_meas_index - expect_cur - arr_wait_ext;
        arr_prev_q <= arr_meas_index - expect_prev - arr_wait_ext;
      end
      arr_valid2_q <= arr_valid1_q;
      arr_seed2_q  <= arr_seed1_q;
      if (arr_valid1_q) begin
        arr_err_q  <= err_next;
        arr_mag_q  <= mag_next;
        arr_late_q <= arr_step_q;
      end
      if (block_done) begin
        arr_acc_q    <= {ACC_W{1'b0}};
        arr_frames_q <= 16'd0;
        arr_primed_q <= arr_primed_q | ~arr_seed2_q;
      end else if (arr_take) begin
        arr_acc_q    <= acc_sum;
        arr_frames_q <= frames_next;
      end
      arr_move_q <= move_base + move_step;
      arr_step_q <= move_step;

      // measurement waiting for its decode
      if (pd_store) begin
        pd_valid_q <= ~arr_over;
        pd_index_q <= pd_peak_q;
        pd_err_q   <= arr_err_q - late_ext - step_ext;
      end else begin
        if (pd_hit) begin
          pd_valid_q <= 1'b0;
        end
        pd_err_q <= pd_err_now;
      end
    end
  end

  assign miss = arr_miss;
  assign move = arr_move_q;
  assign step = arr_step_q;

endmodule
