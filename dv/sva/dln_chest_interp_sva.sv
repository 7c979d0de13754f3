// Queue and segment invariants of dln_chest_interp
module dln_chest_interp_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       phase,
    input wire       adv,
    input wire       b0_go,
    input wire       queue_anchor,
    input wire       queue_full,
    input wire       anchor_valid,
    input wire       after_valid,
    input wire       cubic_go,
    input wire [6:0] span_index,
    input wire       grid_wr
);

  // without the next anchor only a full queue may move on
  a_next_anchor_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      b0_go && !queue_anchor |-> anchor_valid || queue_full);

  // a full queue never waits for an anchor, since none can still arrive
  a_full_queue_moves :
  assert property (@(posedge clk) disable iff (!rst_n) adv && queue_full |-> b0_go);

  // a cubic segment is short enough that its fourth anchor fits the queue
  a_cubic_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      b0_go && cubic_go |-> after_valid && (span_index <= 7'd31));

  a_advance_odd :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> phase);

  a_grid_write_odd :
  assert property (@(posedge clk) disable iff (!rst_n) grid_wr |-> phase);

  c_cubic_segment :
  cover property (@(posedge clk) disable iff (!rst_n) b0_go && cubic_go);

endmodule

bind dln_chest_interp dln_chest_interp_sva u_interp_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (phase),
    .adv         (adv),
    .b0_go       (b0_go),
    .queue_anchor(queue_anchor),
    .queue_full  (queue_full),
    .anchor_valid(anchor_valid),
    .after_valid (after_valid),
    .cubic_go    (cubic_go),
    .span_index  (span_index),
    .grid_wr     (grid_wr)
);
