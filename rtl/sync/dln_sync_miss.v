// Hold and take-back of the windows behind a preamble off its expected start
module dln_sync_miss #(
    parameter integer SLOTS = 7,
    parameter integer SLOT_W = 3,
    parameter integer TAKE_N = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire        tracking,
    input wire        lose,          // tracking ends this cycle
    input wire        restart,       // tracking starts
    input wire [ 3:0] size_log2,
    input wire [31:0] sample_index,

    input wire        report,        // peak off its expected start, capture taken
    input wire [31:0] report_index,
    input wire        decode,
    input wire [31:0] decode_index,

    input wire              fill_end,   // last sample of a window
    input wire [SLOT_W-1:0] fill_slot,

    output wire             hold,
    output wire             discard,
    output reg  [SLOTS-1:0] take_mask
);

  // DECODE DEADLINE
  // The same bounds as a frame's verdict, counted from the preamble's start.
  localparam [31:0] DECODE_DUE_SHORT = 32'd4400;
  localparam [31:0] DECODE_DUE_16K = 32'd5600;
  localparam [31:0] DECODE_DUE_32K = 32'd11000;

  wire [31:0] decode_due = (size_log2 == 4'd15) ? DECODE_DUE_32K :
      (size_log2 == 4'd14) ? DECODE_DUE_16K : DECODE_DUE_SHORT;

  // RECENT WINDOWS
  // The last windows filled, newest first, with the index of their last sample.
  reg [TAKE_N-1:0] rc_valid_q;
  reg [SLOT_W-1:0] rc_slot_q[0:TAKE_N-1];
  reg [31:0] rc_end_q[0:TAKE_N-1];

  // HOLD AND TAKE-BACK
  reg mh_on_q;
  reg mh_discard_q;
  reg [31:0] mh_index_q;
  reg [31:0] mh_due_q;

  wire mh_hit = mh_on_q & decode & (decode_index == mh_index_q);
  wire mh_late = mh_on_q & ($signed(sample_index - mh_due_q) >= 0);

  // The windows whose last sample is at or after the preamble's start are
  // taken back by their slots. A slot freed since names either no symbol or
  // a later window, which is behind the preamble too.
  reg [TAKE_N-1:0] behind;
  integer i;

  always @(*) begin
    take_mask = {SLOTS{1'b0}};
    for (i = 0; i < TAKE_N; i = i + 1) begin
      behind[i] = rc_valid_q[i] && ($signed(rc_end_q[i] - report_index) >= 0);
      if (tracking && report && !lose && behind[i]) begin
        take_mask = take_mask | ({{(SLOTS - 1) {1'b0}}, 1'b1} << rc_slot_q[i]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid_q   <= {TAKE_N{1'b0}};
      mh_on_q      <= 1'b0;
      mh_discard_q <= 1'b0;
      mh_index_q   <= 32'd0;
      mh_due_q     <= 32'd0;
      for (i = 0; i < TAKE_N; i = i + 1) begin
        rc_slot_q[i] <= {SLOT_W{1'b0}};
        rc_end_q[i]  <= 32'd0;
      end
    end else if (clear || restart) begin
      rc_valid_q   <= {TAKE_N{1'b0}};
      mh_on_q      <= 1'b0;
      mh_discard_q <= 1'b0;
    end else begin
      // recent windows
      if (!tracking) begin
        rc_valid_q <= {TAKE_N{1'b0}};
      end else if (fill_end) begin
        rc_valid_q <= {rc_valid_q[TAKE_N-2:0], 1'b1};
        rc_slot_q[0] <= fill_slot;
        rc_end_q[0]  <= sample_index;
        for (i = 1; i < TAKE_N; i = i + 1) begin
          rc_slot_q[i] <= rc_slot_q[i-1];
          rc_end_q[i]  <= rc_end_q[i-1];
        end
      end

      // hold until the decode
      if (lose) begin
        mh_on_q      <= 1'b0;
        mh_discard_q <= mh_discard_q | mh_on_q;
      end else if (tracking && report) begin
        mh_on_q    <= 1'b1;
        mh_index_q <= report_index;
        mh_due_q   <= report_index + decode_due;
      end else if (mh_hit || mh_late) begin
        mh_on_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign hold    = mh_on_q;
  assign discard = mh_discard_q;

endmodule
