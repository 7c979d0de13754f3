// Frame records in tracking: confirmed frame starts, held-symbol verdicts and bank adoption
module dln_sync_frame (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire        tracking,
    input wire        counting,      // confirmations are counted
    input wire        lose,          // tracking ends this cycle
    input wire        frame_start,   // a frame starts in tracking
    input wire [31:0] frame_expect,  // its expected preamble start, waiting moves included
    input wire [15:0] move_step,     // timing move decided, still to be made
    input wire [15:0] tolerance,
    input wire [ 3:0] size_log2,
    input wire [31:0] sample_index,

    input wire        pre_peak,
    input wire [31:0] pre_peak_index,
    input wire        pre_busy_miss,
    input wire        decode,          // registered decode result; lose takes priority
    input wire [31:0] decode_index,
    input wire        acq_adopt,       // accepted decode outside tracking
    input wire [ 1:0] bank_busy,

    output wire       cur_bank,    // bank of the windows placed now
    output wire [1:0] open,        // frame of the bank is held
    output wire [1:0] discard,     // frame of the bank ended tracking
    output wire       adopt,
    output wire       adopt_bank,
    output wire       confirm,
    output wire       pre_miss
);

  `include "dln_defs.vh"

  // DEADLINES
  // A peak is reported at most the preamble length and the detection latency
  // after its start. A decode ends within the specification's bound after the
  // later of the capture and the end of the running symbol transform, which
  // at 16K and 32K is the previous symbol's.
  localparam [31:0] PEAK_DUE = DLN_PRE_LEN + 640;
  localparam [31:0] DECODE_DUE_SHORT = 32'd4400;
  localparam [31:0] DECODE_DUE_16K = 32'd5600;
  localparam [31:0] DECODE_DUE_32K = 32'd11000;

  wire [31:0] tol_ext = {16'd0, tolerance};
  wire [31:0] step_ext = {{16{move_step[15]}}, move_step};
  wire step_any = |move_step;
  wire [31:0] decode_due = (size_log2 == 4'd15) ? DECODE_DUE_32K :
      (size_log2 == 4'd14) ? DECODE_DUE_16K : DECODE_DUE_SHORT;

  // RECORDS, ONE PER BANK
  reg cur_bank_q;
  reg [1:0] rec_open_q;
  reg [1:0] rec_conf_q;  // frame start confirmed
  reg [1:0] rec_peak_q;  // capture taken, decode awaited
  reg [1:0] rec_verdict_q;
  reg [1:0] rec_adopted_q;
  reg [1:0] rec_discard_q;
  reg [31:0] rec_lo_q[0:1];  // window start
  reg [31:0] rec_hi_q[0:1];  // window end, which the deadlines count from
  reg [31:0] rec_index_q[0:1];  // start of the captured preamble
  reg acq_pending_q;
  reg adopt_q;
  reg adopt_bank_q;
  reg confirm_q;
  reg miss_q;

  wire new_bank = ~cur_bank_q;

  // EVENTS PER RECORD
  reg [1:0] in_window;
  reg [1:0] peak_late;
  reg [1:0] decode_late;
  reg [1:0] decode_hit;
  reg [1:0] adopt_ready;
  integer b;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      in_window[b] = ($signed(pre_peak_index - rec_lo_q[b]) >= 0) &&
          ($signed(rec_hi_q[b] - pre_peak_index) >= 0);
      peak_late[b] = $signed(sample_index - rec_hi_q[b] - PEAK_DUE) >= 0;
      decode_late[b] = $signed(sample_index - rec_hi_q[b] - decode_due) >= 0;
      decode_hit[b] = decode && (decode_index == rec_index_q[b]);
      adopt_ready[b] = rec_open_q[b] && rec_conf_q[b] && !rec_adopted_q[b] && !bank_busy[b];
    end
  end

  // the older frame adopts first
  wire adopt_old = adopt_ready[~cur_bank_q];
  wire adopt_new = adopt_ready[cur_bank_q] && !adopt_old;
  wire acq_go = acq_pending_q && !tracking && !bank_busy[new_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_bank_q    <= 1'b0;
      rec_open_q    <= 2'b00;
      rec_conf_q    <= 2'b00;
      rec_peak_q    <= 2'b00;
      rec_verdict_q <= 2'b00;
      rec_adopted_q <= 2'b00;
      rec_discard_q <= 2'b00;
      acq_pending_q <= 1'b0;
      adopt_q       <= 1'b0;
      adopt_bank_q  <= 1'b0;
      confirm_q     <= 1'b0;
      miss_q        <= 1'b0;
      for (b = 0; b < 2; b = b + 1) begin
        rec_lo_q[b]    <= 32'd0;
        rec_hi_q[b]    <= 32'd0;
        rec_index_q[b] <= 32'd0;
      end
    end else if (clear) begin
      cur_bank_q    <= 1'b0;
      rec_open_q    <= 2'b00;
      rec_discard_q <= 2'b00;
      acq_pending_q <= 1'b0;
      adopt_q       <= 1'b0;
      confirm_q     <= 1'b0;
      miss_q        <= 1'b0;
    end else begin
      adopt_q   <= 1'b0;
      confirm_q <= 1'b0;
      miss_q    <= 1'b0;

      // acquisition adoption into the bank not used last
      if (tracking) begin
        acq_pending_q <= 1'b0;
      end else if (acq_go) begin
        acq_pending_q <= 1'b0;
        adopt_q       <= 1'b1;
        adopt_bank_q  <= new_bank;
        cur_bank_q    <= new_bank;
      end else if (acq_adopt) begin
        acq_pending_q <= 1'b1;
      end

      // A move decided while a frame is open shifts its window and deadlines
      // as the arrival sees them, although the grid takes it only at a later
      // frame start.
      if (step_any) begin
        for (b = 0; b < 2; b = b + 1) begin
          if (rec_open_q[b]) begin
            rec_lo_q[b] <= rec_lo_q[b] + step_ext;
            rec_hi_q[b] <= rec_hi_q[b] + step_ext;
          end
        end
      end

      // confirmation, verdict and adoption
      for (b = 0; b < 2; b = b + 1) begin
        if (rec_open_q[b] && !rec_conf_q[b]) begin
          if (pre_peak && in_window[b]) begin
            rec_conf_q[b]  <= 1'b1;
            rec_index_q[b] <= pre_peak_index;
            confirm_q      <= counting;
            if (pre_busy_miss) begin
              rec_verdict_q[b] <= 1'b1;
            end else begin
              rec_peak_q[b] <= 1'b1;
            end
          end else if (peak_late[b]) begin
            rec_conf_q[b]    <= 1'b1;
            rec_verdict_q[b] <= 1'b1;
            confirm_q        <= counting;
            miss_q           <= counting;
          end
        end
        if (rec_open_q[b] && rec_peak_q[b] && !rec_verdict_q[b] && (decode_hit[b] || decode_late[b])) begin
          rec_verdict_q[b] <= 1'b1;
        end
        if (rec_open_q[b] && rec_verdict_q[b] && rec_adopted_q[b]) begin
          rec_open_q[b] <= 1'b0;
        end
      end
      if (adopt_old || adopt_new) begin
        adopt_q <= 1'b1;
        adopt_bank_q <= adopt_old ? ~cur_bank_q : cur_bank_q;
        rec_adopted_q[adopt_old?~cur_bank_q : cur_bank_q] <= 1'b1;
      end

      // a new frame takes the record of the bank its predecessor did not use
      if (frame_start) begin
        cur_bank_q              <= new_bank;
        rec_open_q[new_bank]    <= 1'b1;
        rec_conf_q[new_bank]    <= 1'b0;
        rec_peak_q[new_bank]    <= 1'b0;
        rec_verdict_q[new_bank] <= 1'b0;
        rec_adopted_q[new_bank] <= 1'b0;
        rec_discard_q[new_bank] <= 1'b0;
        rec_lo_q[new_bank]      <= frame_expect - tol_ext;
        rec_hi_q[new_bank]      <= frame_expect + tol_ext;
      end

      // held frames are discarded when tracking ends
      if (lose) begin
        rec_open_q    <= 2'b00;
        rec_discard_q <= rec_discard_q | rec_open_q;
      end
    end
  end

  assign cur_bank   = cur_bank_q;
  assign open       = rec_open_q;
  assign discard    = rec_discard_q;
  assign adopt      = adopt_q;
  assign adopt_bank = adopt_bank_q;
  assign confirm    = confirm_q;
  assign pre_miss   = miss_q;

endmodule
