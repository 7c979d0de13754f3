  // Lemma, proved with the rest: the mutant never holds a slope, and while the product
  // holds the slope of a gap, the next anchor stays at the head of its queue and the slope
  // register, refreshed every even cycle from that anchor and the previous one, still
  // holds the same slope.
  always @* begin
    if (!init) begin
      assert (!gate.b0_delta_valid_q);
      assert (gold.u_anchors.fifo_count_q <= 7'd64);
      assert (gold.u_anchors.fifo_wr_ptr_q == gold.u_anchors.fifo_rd_ptr_q + gold.u_anchors.fifo_count_q[5:0]);
    end
    if (!init && gold.b0_delta_valid_q) begin
      assert (gold.anchor_valid);
      assert (gold.b0_delta_i_p == gold.slope_product_i);
      assert (gold.b0_delta_q_p == gold.slope_product_q);
      assert (gold.b0_delta_i_q == gold.b0_delta_i_p[5+:30]);
      assert (gold.b0_delta_q_q == gold.b0_delta_q_p[5+:30]);
    end
  end
