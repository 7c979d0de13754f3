// Handshake, queue and memory-port invariants of dln_chest
module dln_chest_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        sw_rst,
    input wire        pm_valid,
    input wire        pm_ready,
    input wire        ch_valid,
    input wire        ch_ready,
    input wire [11:0] ch_i,
    input wire [11:0] ch_q,
    input wire [ 7:0] ch_csi,
    input wire        ch_first,
    input wire        ch_last,
    input wire        ch_abort,
    input wire [32:0] ch_desc,
    input wire        chest_phase_q,
    input wire        f2_push,
    input wire        f2_anchor,
    input wire        queue_in_ready,
    input wire        anchor_in_ready,
    input wire        grid_rd,
    input wire        grid_wr
);

  // PROGRESS
  // A carrier that waits at the input while the output is neither offered
  // nor held must be taken within the bound. The longest legal wait is the
  // drain and setup between two symbols, well under 256 cycles.
  localparam integer PROGRESS_BOUND = 512;

  reg [9:0] wait_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles_q <= 10'd0;
    end else if (sw_rst || !pm_valid || pm_ready || ch_valid) begin
      wait_cycles_q <= 10'd0;
    end else if (wait_cycles_q != 10'h3FF) begin
      wait_cycles_q <= wait_cycles_q + 1'b1;
    end
  end

  // Disable clauses take the software reset at its sampled value, so that both simulators leave out
  // the cycle it acts in. One of them reads a plain clause after the clock edge, where that cycle is checked.
  a_input_progress :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
      wait_cycles_q < PROGRESS_BOUND[9:0]);

  // CELL STREAM
  // a software reset clears the stream at the edge it acts on (a_quiet_after_reset), so that cycle is left out
  a_cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
      ch_valid && !ch_ready |=> ch_valid && $stable(
      ch_i
  ) && $stable(
      ch_q
  ) && $stable(
      ch_csi
  ) && $stable(
      ch_first
  ) && $stable(
      ch_last
  ) && $stable(
      ch_abort
  ) && $stable(
      ch_desc
  ));

  a_abort_closes :
  assert property (@(posedge clk) disable iff (!rst_n) ch_valid && ch_abort |-> ch_last);

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rst |=> !ch_valid);

  // CARRIER STREAM
  a_no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rst |-> !pm_ready);

  // QUEUES
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_push |-> queue_in_ready && (!f2_anchor || anchor_in_ready));

  // GRID STORE PORT
  a_grid_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) grid_rd |-> !chest_phase_q && !grid_wr);

  a_grid_write_odd :
  assert property (@(posedge clk) disable iff (!rst_n) grid_wr |-> chest_phase_q);

  c_cell_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pm_valid && !pm_ready && chest_phase_q);

endmodule

bind dln_chest dln_chest_sva u_chest_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .sw_rst         (sw_rst),
    .pm_valid       (pm_valid),
    .pm_ready       (pm_ready),
    .ch_valid       (ch_valid),
    .ch_ready       (ch_ready),
    .ch_i           (ch_i),
    .ch_q           (ch_q),
    .ch_csi         (ch_csi),
    .ch_first       (ch_first),
    .ch_last        (ch_last),
    .ch_abort       (ch_abort),
    .ch_desc        (ch_desc),
    .chest_phase_q  (chest_phase_q),
    .f2_push        (f2_push),
    .f2_anchor      (f2_anchor),
    .queue_in_ready (queue_in_ready),
    .anchor_in_ready(anchor_in_ready),
    .grid_rd        (grid_rd),
    .grid_wr        (grid_wr)
);
