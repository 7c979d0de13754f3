// Bound checker of dln_pre: capture ownership, slot resources and the metric queue.
module dln_pre_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        restart,
    input logic        fe_valid,
    input logic [ 5:1] slot_phase,
    input logic        capturing,
    input logic        cap_ready,
    input logic        cap_read,
    input logic [10:0] cap_read_count,
    input logic [31:0] sample_index,
    input logic [31:0] cap_index,
    input logic [10:0] lc,
    input logic [ 3:0] bank_we,
    input logic        det_peak,
    input logic        pre_peak,
    input logic        pre_busy_miss,
    input logic        sig_cap_release,
    input logic        queue_pop,
    input logic        queue_valid,
    input logic        queue_push,
    input logic        queue_ready,
    input logic        share_busy,
    input logic        slow_start,
    input logic        slow_running
);

  // SLOT RESOURCES
  property p_slot_spacing;
    @(posedge clk) disable iff (!rst_n) fe_valid |-> !(|slot_phase);
  endproperty
  a_slot_spacing :
  assert property (p_slot_spacing);

  // CAPTURE OWNERSHIP
  // The banks are written by the capture, then held ready until sig releases them.
  property p_one_owner;
    @(posedge clk) disable iff (!rst_n) !(capturing && cap_ready);
  endproperty
  a_one_owner :
  assert property (p_one_owner);

  property p_ready_from_capture;
    @(posedge clk) disable iff (!rst_n) $rose(
        cap_ready
    ) |-> $past(
        capturing
    );
  endproperty
  a_ready_from_capture :
  assert property (p_ready_from_capture);

  property p_ready_held;
    @(posedge clk) disable iff (!rst_n) $fell(
        cap_ready
    ) |-> $past(
        sig_cap_release || restart
    );
  endproperty
  a_ready_held :
  assert property (p_ready_held);

  property p_capture_starts_free;
    @(posedge clk) disable iff (!rst_n) $rose(
        capturing
    ) |-> $past(
        det_peak && !cap_ready
    );
  endproperty
  a_capture_starts_free :
  assert property (p_capture_starts_free);

  property p_bank_writes_own;
    @(posedge clk) disable iff (!rst_n) (|bank_we) |-> capturing;
  endproperty
  a_bank_writes_own :
  assert property (p_bank_writes_own);

  // every capture read is still inside the delay line and already written
  property p_read_in_window;
    @(posedge clk) disable iff (!rst_n)
      cap_read |-> ((sample_index - (cap_index + lc + cap_read_count)) <= 32'd2048 &&
                    (sample_index - (cap_index + lc + cap_read_count)) >= 32'd1);
  endproperty
  a_read_in_window :
  assert property (p_read_in_window);

  // PEAK REPORTS
  property p_miss_with_peak;
    @(posedge clk) disable iff (!rst_n) pre_busy_miss |-> pre_peak;
  endproperty
  a_miss_with_peak :
  assert property (p_miss_with_peak);

  // METRIC QUEUE
  property p_pop_has_data;
    @(posedge clk) disable iff (!rst_n) queue_pop |-> queue_valid;
  endproperty
  a_pop_has_data :
  assert property (p_pop_has_data);

  property p_push_has_room;
    @(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready;
  endproperty
  a_push_has_room :
  assert property (p_push_has_room);

  // the detector's shift and arming are registered from the count of the step before
  property p_pop_spacing;
    @(posedge clk) disable iff (!rst_n) (queue_pop || restart) |=> !queue_pop;
  endproperty
  a_pop_spacing :
  assert property (p_pop_spacing);

  // each step compares the branches with the products of the step before, finished
  property p_share_ready;
    @(posedge clk) disable iff (!rst_n) queue_pop |-> !share_busy;
  endproperty
  a_share_ready :
  assert property (p_share_ready);

  // the quiet stretch before a slow window is longer than the window itself
  property p_slow_not_restarted;
    @(posedge clk) disable iff (!rst_n) (queue_pop && slow_start) |-> !slow_running;
  endproperty
  a_slow_not_restarted :
  assert property (p_slow_not_restarted);

  c_busy_miss :
  cover property (@(posedge clk) disable iff (!rst_n) pre_busy_miss);
  c_restart_in_capture :
  cover property (@(posedge clk) disable iff (!rst_n) restart && capturing);

endmodule

bind dln_pre dln_pre_sva u_pre_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .restart        (pre_restart),
    .fe_valid       (fe_valid),
    .slot_phase     (pre_ph_q[5:1]),
    .capturing      (pre_capturing_q),
    .cap_ready      (pre_cap_ready),
    .cap_read       (pre_cap_read),
    .cap_read_count (pre_cap_rd_q),
    .sample_index   (pre_n_s0),
    .cap_index      (pre_cap_index),
    .lc             (pre_lc_q),
    .bank_we        (pre_bank_we),
    .det_peak       (pre_det_peak),
    .pre_peak       (pre_peak),
    .pre_busy_miss  (pre_busy_miss),
    .sig_cap_release(sig_cap_release),
    .queue_pop      (u_detect.det_queue_pop),
    .queue_valid    (u_detect.det_queue_valid),
    .queue_push     (u_detect.det_queue_push),
    .queue_ready    (u_detect.det_queue_in_ready),
    .share_busy     (u_detect.det_share_busy || (u_detect.det_pop_d != 2'b00)),
    .slow_start     (u_detect.det_slow_start),
    .slow_running   (u_detect.det_slow_q != 0)
);
