// Delay-line use and adoption-order checks for dln_gi, bound into every instance.
module dln_gi_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_rst,
    input logic        fe_valid,
    input logic        sync_tracking,
    input logic        sync_stop,
    input logic        gi_dl_en,
    input logic        fft_dl_ready,
    input logic        gi_peak,
    input logic        gi_frac_valid,
    input logic [ 3:0] gi_fft_log2,
    input logic [ 2:0] gi_guard_entry,
    input logic [14:0] gi_guard_len,
    input logic [ 2:0] gi_known,
    input logic [11:0] gi_nsym,
    input logic        gi_param_change
);

  localparam int SLOT = 6;  // shortest sample spacing
  localparam int SLOT_ACCESSES = 4;

  // AUXILIARY STATE
  logic [SLOT-1:0] access_history_q;
  logic            tracking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_history_q <= '0;
      tracking_q       <= 1'b0;
    end else begin
      access_history_q <= {access_history_q[SLOT-2:0], gi_dl_en};
      tracking_q       <= sync_tracking;
    end
  end

  // DELAY LINE
  a_no_access_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) gi_dl_en |-> !tracking_q);
  a_access_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) gi_dl_en |-> fft_dl_ready);
  a_slot_accesses :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      access_history_q
  ) <= SLOT_ACCESSES);

  // ADOPTION ORDER
  a_guard_needs_size :
  assert property (@(posedge clk) disable iff (!rst_n) gi_known[1] |-> gi_known[0]);
  a_count_needs_guard :
  assert property (@(posedge clk) disable iff (!rst_n) gi_known[2] |-> gi_known[1]);
  a_guard_after_size :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) $rose(
      gi_known[1]
  ) |-> $past(
      gi_known[0]
  ));
  a_count_after_guard :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) $rose(
      gi_known[2]
  ) |-> $past(
      gi_known[1]
  ));
  a_count_initial :
  assert property (@(posedge clk) disable iff (!rst_n) !gi_known[2] |-> gi_nsym == 12'd4095);
  a_stop_resets :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) sync_stop |=> gi_known[2:1] == 2'b00);

  // PARAMETER CHANGE
  wire [36:0] params = {gi_fft_log2, gi_guard_entry, gi_guard_len, gi_known, gi_nsym};
  a_change_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(params) |=> gi_param_change);
  a_change_real :
  assert property (@(posedge clk) disable iff (!rst_n) gi_param_change |-> $past(
      params
  ) != $past(
      params, 2
  ));

  // ESTIMATES
  a_frac_needs_guard :
  assert property (@(posedge clk) disable iff (!rst_n) gi_frac_valid |-> gi_known[1]);

  c_count_known :
  cover property (@(posedge clk) $rose(gi_known[2]));

endmodule

bind dln_gi dln_gi_sva u_gi_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .sw_rst         (sw_rst),
    .fe_valid       (fe_valid),
    .sync_tracking  (sync_tracking),
    .sync_stop      (sync_stop),
    .gi_dl_en       (gi_dl_en),
    .fft_dl_ready   (fft_dl_ready),
    .gi_peak        (gi_peak),
    .gi_frac_valid  (gi_frac_valid),
    .gi_fft_log2    (gi_fft_log2),
    .gi_guard_entry (gi_guard_entry),
    .gi_guard_len   (gi_guard_len),
    .gi_known       (gi_known),
    .gi_nsym        (gi_nsym),
    .gi_param_change(gi_param_change)
);
