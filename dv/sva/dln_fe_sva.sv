// Bound checker of dln_fe: input drops, output spacing, index order and headroom.
module dln_fe_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_rst,
    input logic        fifo_push,
    input logic        fifo_in_ready,
    input logic        fifo_out_valid,
    input logic        fifo_pop,
    input logic        launch,
    input logic [ 3:0] pending,
    input logic        fe_valid,
    input logic [31:0] fe_index,
    input logic        fe_ovf,
    input logic [15:0] rot_x,
    input logic [15:0] rot_y,
    input logic        out_take,
    input logic [17:0] interp_i,
    input logic [17:0] interp_q,
    input logic        name,
    input logic        walk,
    input logic        turn_armed,
    input logic        turn_now,
    input logic        rate_wait,
    input logic        rate_now
);

  // HEADROOM
  // The derotated samples (5 fractional bits) stay clear of the rotator's saturation, and
  // the interpolated sample (4 fractional bits) rounds into 12 bits without saturating.
  function automatic logic rotator_fits(input logic [15:0] value);
    return ($signed(value) < 16'sd32767) && ($signed(value) > -16'sd32768);
  endfunction

  function automatic logic output_fits(input logic [17:0] value);
    return ($signed(value) <= 18'sd32759) && ($signed(value) >= -18'sd32776);
  endfunction

  wire rotator_ok = rotator_fits(rot_x) && rotator_fits(rot_y);
  wire output_ok = output_fits(interp_i) && output_fits(interp_q);

  property p_rotator_unsaturated;
    @(posedge clk) disable iff (!rst_n) fifo_push |-> rotator_ok;
  endproperty
  a_rotator_unsaturated :
  assert property (p_rotator_unsaturated);

  property p_output_unclipped;
    @(posedge clk) disable iff (!rst_n) out_take |-> output_ok;
  endproperty
  a_output_unclipped :
  assert property (p_output_unclipped);

  // INPUT FIFO
  // A derotated sample that finds the FIFO full is flagged in the next cycle, and only such
  // a sample.
  property p_drop_flagged;
    @(posedge clk) disable iff (!rst_n) (fifo_push && !fifo_in_ready) |=> fe_ovf;
  endproperty
  a_drop_flagged :
  assert property (p_drop_flagged);

  property p_flag_means_drop;
    @(posedge clk) disable iff (!rst_n) fe_ovf |-> $past(
        fifo_push && !fifo_in_ready
    );
  endproperty
  a_flag_means_drop :
  assert property (p_flag_means_drop);

  property p_pop_needs_data;
    @(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_out_valid;
  endproperty
  a_pop_needs_data :
  assert property (p_pop_needs_data);

  // OUTPUT TIMING
  property p_launch_spacing;
    @(posedge clk) disable iff (!rst_n) launch |=> !launch [* 5];
  endproperty
  a_launch_spacing :
  assert property (p_launch_spacing);

  property p_valid_spacing;
    @(posedge clk) disable iff (!rst_n) fe_valid |=> !fe_valid [* 5];
  endproperty
  a_valid_spacing :
  assert property (p_valid_spacing);

  property p_pending_bound;
    @(posedge clk) disable iff (!rst_n) pending <= 4'd9;
  endproperty
  a_pending_bound :
  assert property (p_pending_bound);

  // SAMPLE INDEX
  property p_index_step;
    @(posedge clk) disable iff (!rst_n) (fe_valid && !sw_rst) |=> (sw_rst || fe_index == $past(
        fe_index
    ) + 32'd1);
  endproperty
  a_index_step :
  assert property (p_index_step);

  property p_index_restart;
    @(posedge clk) disable iff (!rst_n) sw_rst |=> (fe_index == 32'd0 && !fe_valid);
  endproperty
  a_index_restart :
  assert property (p_index_restart);

  // WORD UPDATES
  // The walk to the update sample ends, and the input sample K is turned, before output m
  // is launched, since that output already holds input K + 7. Each name is applied before
  // the next one.
  property p_turn_before_rate;
    @(posedge clk) disable iff (!rst_n) rate_now |-> !walk && !turn_armed;
  endproperty
  a_turn_before_rate :
  assert property (p_turn_before_rate);

  property p_name_after_update;
    @(posedge clk) disable iff (!rst_n) name |-> !rate_wait && !walk && !turn_armed;
  endproperty
  a_name_after_update :
  assert property (p_name_after_update);

  c_turn :
  cover property (@(posedge clk) disable iff (!rst_n) turn_now);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) fe_ovf);
  c_extra_output :
  cover property (@(posedge clk) disable iff (!rst_n) launch ##1 (pending == 4'd0));

endmodule

bind dln_fe dln_fe_sva u_fe_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .sw_rst        (sw_rst),
    .fifo_push     (fe_fifo_push),
    .fifo_in_ready (fe_fifo_in_ready),
    .fifo_out_valid(fe_fifo_out_valid),
    .fifo_pop      (fe_fifo_pop),
    .launch        (fe_launch),
    .pending       (fe_pending_q),
    .fe_valid      (fe_valid),
    .fe_index      (fe_index),
    .fe_ovf        (fe_ovf),
    .rot_x         (fe_rot_x),
    .rot_y         (fe_rot_y),
    .out_take      (fe_out_take),
    .interp_i      (fe_t_i_q),
    .interp_q      (fe_t_q_q),
    .name          (fe_name),
    .walk          (fe_walk_q),
    .turn_armed    (fe_turn_armed_q),
    .turn_now      (fe_turn_now),
    .rate_wait     (fe_rate_wait_q),
    .rate_now      (fe_rate_now)
);
