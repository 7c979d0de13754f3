// Bound checker of dln_fe: input drops, output spacing and index order.
module dln_fe_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_rst,
    input logic        in_valid,
    input logic        fifo_in_ready,
    input logic        fifo_out_valid,
    input logic        fifo_pop,
    input logic        launch,
    input logic [ 3:0] pending,
    input logic        fe_valid,
    input logic [31:0] fe_index,
    input logic        fe_ovf
);

  // INPUT FIFO
  // A sample that finds the FIFO full is flagged in the next cycle, and only such a sample.
  property p_drop_flagged;
    @(posedge clk) disable iff (!rst_n) (in_valid && !sw_rst && !fifo_in_ready) |=> fe_ovf;
  endproperty
  a_drop_flagged :
  assert property (p_drop_flagged);

  property p_flag_means_drop;
    @(posedge clk) disable iff (!rst_n) fe_ovf |-> $past(
        in_valid && !sw_rst && !fifo_in_ready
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

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) fe_ovf);
  c_extra_output :
  cover property (@(posedge clk) disable iff (!rst_n) launch ##1 (pending == 4'd0));

endmodule

bind dln_fe dln_fe_sva u_fe_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .sw_rst        (sw_rst),
    .in_valid      (in_valid),
    .fifo_in_ready (fe_fifo_in_ready),
    .fifo_out_valid(fe_fifo_out_valid),
    .fifo_pop      (fe_fifo_pop),
    .launch        (fe_launch),
    .pending       (fe_pending_q),
    .fe_valid      (fe_valid),
    .fe_index      (fe_index),
    .fe_ovf        (fe_ovf)
);
