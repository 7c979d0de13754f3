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
    input logic        gi_param_change,

    // correlator internals
    input logic               corr_clear,
    input logic        [ 5:0] corr_mul_slots,
    input logic signed [39:0] corr_sum_re,
    input logic signed [39:0] corr_sum_im,
    input logic signed [39:0] corr_sum_diff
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
  // Disable clauses take the software reset and the correlator clear at their sampled values, so that both
  // simulators leave out the cycle they act in. One of them reads a plain clause after the clock edge.
  a_guard_needs_size :
  assert property (@(posedge clk) disable iff (!rst_n) gi_known[1] |-> gi_known[0]);
  a_count_needs_guard :
  assert property (@(posedge clk) disable iff (!rst_n) gi_known[2] |-> gi_known[1]);
  a_guard_after_size :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) $rose(
      gi_known[1]
  ) |-> $past(
      gi_known[0]
  ));
  a_count_after_guard :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) $rose(
      gi_known[2]
  ) |-> $past(
      gi_known[1]
  ));
  a_count_initial :
  assert property (@(posedge clk) disable iff (!rst_n) !gi_known[2] |-> gi_nsym == 12'd4095);
  a_stop_resets :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) sync_stop |=> gi_known[2:1] == 2'b00);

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

  // CORRELATOR
  // Six multiplier slots per sample fit the shortest spacing only if samples
  // never overlap in them, and the window energy |S| is normalised by is a
  // sum of squares that bounds both parts of S.
  wire signed [40:0] corr_energy = corr_sum_diff + 2 * corr_sum_re;
  wire signed [40:0] corr_half = corr_energy >>> 1;
  a_multiplier_slots :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(corr_mul_slots));
  a_energy_positive :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(corr_clear)) corr_energy >= 0);
  a_correlation_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(corr_clear))
      (corr_sum_re <= corr_half + 1) && (-corr_sum_re <= corr_half + 1) &&
      (corr_sum_im <= corr_half + 1) && (-corr_sum_im <= corr_half + 1));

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
    .gi_param_change(gi_param_change),
    .corr_clear     (u_corr.corr_clear),
    .corr_mul_slots (u_corr.slot_q[11:6]),
    .corr_sum_re    (u_corr.sum_re_q),
    .corr_sum_im    (u_corr.sum_im_q),
    .corr_sum_diff  (u_corr.sum_diff_q)
);
