// Pilot mapper readout: read pipe, turn, stream FIFO and the check for a readout that misses its swap
module dln_pmap_read #(
    parameter integer PIPE_LEN = 3,
    parameter integer TURN_ITER = 12,
    parameter integer TURN_LAT = 8,
    parameter integer META_W = 23,
    parameter integer OUT_DEPTH = 8,
    parameter integer OUT_COUNT_W = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   sw_rst,
    input  wire                   fft_work_abort,
    // carriers issued by the sequencer
    input  wire                   car_issue,
    input  wire [     META_W-1:0] car_meta,
    input  wire [           14:0] car_addr,
    output wire                   rd_en,
    output reg  [           14:0] rd_addr,
    input  wire [           23:0] fft_rd_data,
    // turn of the symbol
    input  wire                   turn_start,
    input  wire [           14:0] turn_shift,
    input  wire [            3:0] turn_log2,
    input  wire [           14:0] turn_first,
    output wire                   turn_ready,
    output wire                   pipe_empty,
    output reg  [OUT_COUNT_W-1:0] pipe_count,       // carriers issued and not yet in the FIFO
    output wire                   pipe_push,
    output wire                   pipe_push_data,
    input  wire                   abort_push,
    input  wire                   abort_first,
    output wire                   out_in_ready,
    output wire                   out_valid,
    output wire [OUT_COUNT_W-1:0] out_count,
    // carrier stream
    output wire                   pm_valid,
    input  wire                   pm_ready,
    output wire [           23:0] pm_cell,
    output wire [            2:0] pm_type,
    output wire                   pm_ref,
    output wire [            1:0] pm_boost,
    output wire [           14:0] pm_carrier,
    output wire                   pm_first,
    output wire                   pm_last,
    output wire                   pm_abort,
    // late readout
    input  wire                   check_run,
    input  wire                   check_start,
    input  wire [            3:0] check_log2,
    input  wire [           14:0] check_carriers,
    input  wire [           14:0] check_read,
    input  wire [           11:0] check_sym,
    input  wire                   sync_fill_valid,
    input  wire [           14:0] sync_fill_addr,
    output reg                    late,
    output reg  [           11:0] late_sym
);

  `include "dln_defs.vh"

  localparam integer OUT_W = 48;
  localparam [17:0] LATE_MARGIN = 18'd1024;  // cycles of pipeline and queue drain

  // Cells leave the read at stage PIPE_LEN - 1 and the turn TURN_LAT stages later.
  localparam integer FULL_LEN = PIPE_LEN + TURN_LAT;

  // READ PIPE
  // A read issued just before an abort is not sent to the buffer being taken.
  reg                rd_en_q;
  reg [FULL_LEN-1:0] pipe_valid_q;
  reg [  META_W-1:0] pipe_meta_q  [0:FULL_LEN-1];

  assign rd_en          = rd_en_q && !fft_work_abort;
  assign pipe_empty     = (pipe_valid_q == {FULL_LEN{1'b0}});
  assign pipe_push      = pipe_valid_q[FULL_LEN-1] && !fft_work_abort;
  assign pipe_push_data = (pipe_meta_q[FULL_LEN-1][2:0] == DLN_CT_DATA);

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= {FULL_LEN{1'b0}};
      pipe_count   <= {OUT_COUNT_W{1'b0}};
      rd_en_q      <= 1'b0;
      rd_addr      <= 15'd0;
      for (stage = 0; stage < FULL_LEN; stage = stage + 1) begin
        pipe_meta_q[stage] <= {META_W{1'b0}};
      end
    end else if (sw_rst || fft_work_abort) begin
      pipe_valid_q <= {FULL_LEN{1'b0}};
      pipe_count   <= {OUT_COUNT_W{1'b0}};
      rd_en_q      <= 1'b0;
    end else begin
      pipe_count     <= pipe_count + {{(OUT_COUNT_W - 1) {1'b0}}, car_issue} -
                        {{(OUT_COUNT_W - 1) {1'b0}}, pipe_push};
      rd_en_q <= car_issue;
      rd_addr <= car_addr;
      pipe_valid_q <= {pipe_valid_q[FULL_LEN-2:0], car_issue};
      pipe_meta_q[0] <= car_meta;
      for (stage = 1; stage < FULL_LEN; stage = stage + 1) begin
        pipe_meta_q[stage] <= pipe_meta_q[stage-1];
      end
    end
  end

  // TURN
  wire [23:0] turned_cell;

  dln_pmap_turn #(
      .TURN_ITER(TURN_ITER)
  ) u_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .sw_rst    (sw_rst),
      .start     (turn_start),
      .shift     (turn_shift),
      .log2      (turn_log2),
      .first     (turn_first),
      .ready     (turn_ready),
      .cell_valid(pipe_valid_q[PIPE_LEN-1]),
      .cell_data (fft_rd_data),
      .turned    (turned_cell)
  );

  // OUTPUT FIFO
  // An abort after the first read ends the stream with a beat that has no
  // carrier. It is also the first beat when nothing of the symbol was pushed.
  wire [OUT_W-1:0] out_in_data = abort_push ?
      {1'b1, 1'b1, abort_first, 15'd0, 2'd0, 1'b0, DLN_CT_DATA, 24'd0} :
      {1'b0, pipe_meta_q[FULL_LEN-1], turned_cell};
  wire [OUT_W-1:0] out_data;

  dln_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (sw_rst),
      .in_valid  (pipe_push || abort_push),
      .in_ready  (out_in_ready),
      .in_data   (out_in_data),
      .out_valid (out_valid),
      .out_ready (pm_ready),
      .out_data  (out_data),
      .next_valid(),
      .next_data (),
      .count     (out_count)
  );

  assign pm_valid   = out_valid;
  assign pm_abort   = out_data[47];
  assign pm_last    = out_data[46];
  assign pm_first   = out_data[45];
  assign pm_carrier = out_data[44:30];
  assign pm_boost   = out_data[29:28];
  assign pm_ref     = out_data[27];
  assign pm_type    = out_data[26:24];
  assign pm_cell    = out_data[23:0];

  // LATE READOUT
  // Six cycles per fill sample left against two per carrier left, plus the
  // margin; one pulse per symbol.
  reg fill_seen_q;
  reg [15:0] fill_left_q;
  reg late_sent_q;

  wire [15:0] fill_size = 16'd1 << check_log2;
  wire [15:0] fill_left = fill_size - 16'd1 - {1'b0, sync_fill_addr};
  wire [18:0] fill_cycles = {1'b0, fill_left_q, 2'b00} + {2'b00, fill_left_q, 1'b0};
  wire [14:0] carriers_left = check_carriers - check_read;
  wire [17:0] read_cycles = {2'b00, carriers_left, 1'b0} + LATE_MARGIN;
  wire late_now = check_run && fill_seen_q && !late_sent_q && (fill_cycles < {1'b0, read_cycles});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_seen_q <= 1'b0;
      fill_left_q <= 16'd0;
      late_sent_q <= 1'b0;
      late        <= 1'b0;
      late_sym    <= 12'd0;
    end else if (sw_rst) begin
      fill_seen_q <= 1'b0;
      late_sent_q <= 1'b0;
      late        <= 1'b0;
    end else begin
      fill_seen_q <= sync_fill_valid;
      if (sync_fill_valid) begin
        fill_left_q <= fill_left;
      end
      late <= late_now;
      if (late_now) begin
        late_sym    <= check_sym;
        late_sent_q <= 1'b1;
      end else if (check_start) begin
        late_sent_q <= 1'b0;
      end
    end
  end

endmodule
