// Naming of the front-end update sample in the gap after each tracked window.
module dln_sync_gap #(
    parameter integer LEN_W = 18
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             tracking,
    input  wire             sample_valid,
    input  wire             window_inside,    // the sample lies in the current window
    input  wire [     31:0] window_offset,
    input  wire [     31:0] window_start,
    input  wire [LEN_W-1:0] fft_len,
    input  wire [LEN_W-1:0] guard_len,
    input  wire             frame_last,       // the current window is the frame's last
    input  wire             advance,          // the grid places the next window
    input  wire [LEN_W-1:0] shift_now,        // advance plus backoff of the current window
    input  wire [LEN_W-1:0] shift_request,
    input  wire [     15:0] move_request,
    input  wire             rate_ready,
    output reg              named,            // the next window's position is fixed
    output reg  [LEN_W-1:0] named_shift,
    output reg  [     15:0] named_move,
    output reg              named_rate,       // named with the clock estimate in the rate word
    output reg              update,
    output reg  [     15:0] update_sample
);

  // shared include file defines more than this unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "dln_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [LEN_W-1:0] NAME_LEAD = 18'd64;  // samples before the window's end
  localparam [31:0] PRE_LEN = DLN_PRE_LEN;

  // NAMING POINT
  // The grid passes every sample in tracking, so the name needs that exact sample. A lock
  // later in the window leaves its gap unnamed, because the front end could not reach it.
  wire [31:0] lead_offset = {{(32 - LEN_W) {1'b0}}, fft_len - NAME_LEAD};
  wire        name_due = tracking & sample_valid & window_inside & ~named & ~advance &
      (window_offset == lead_offset);

  // UPDATE SAMPLE
  // m = e + floor(L / 2), with e the first sample after the window, or after the
  // preamble at a frame start, and L = G + W - W' + v the gap's length.
  reg         calc_q;
  reg         first_q;
  wire [LEN_W+1:0] gap_len = {2'b00, guard_len} + {2'b00, shift_now} - {2'b00, named_shift} +
      {{(LEN_W - 14) {named_move[15]}}, named_move};
  wire [LEN_W+1:0] gap_half = $signed(gap_len) >>> 1;
  wire [31:0] gap_start = window_start + {{(32 - LEN_W) {1'b0}}, fft_len} +
      (first_q ? PRE_LEN : 32'd0);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] gap_middle = gap_start + {{(32 - LEN_W - 2) {gap_half[LEN_W+1]}}, gap_half};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named         <= 1'b0;
      named_shift   <= {LEN_W{1'b0}};
      named_move    <= 16'd0;
      named_rate    <= 1'b0;
      calc_q        <= 1'b0;
      first_q       <= 1'b0;
      update        <= 1'b0;
      update_sample <= 16'd0;
    end else if (clear || !tracking) begin
      named  <= 1'b0;
      calc_q <= 1'b0;
      update <= 1'b0;
    end else begin
      calc_q <= name_due;
      update <= calc_q;
      if (name_due) begin
        named       <= 1'b1;
        named_shift <= shift_request;
        named_move  <= frame_last ? move_request : 16'd0;
        named_rate  <= rate_ready;
        first_q     <= frame_last;
      end else if (advance) begin
        named <= 1'b0;
      end
      if (calc_q) begin
        update_sample <= gap_middle[15:0];
      end
    end
  end

endmodule
