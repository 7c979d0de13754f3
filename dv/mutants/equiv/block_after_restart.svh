  // Lemma, proved with the rest: the copies differ only in the hold-off flag set at a
  // restart, and only while every search step since has been inside the first preamble
  // length of the index, which is before the search can arm.
  always @* begin
    if (rst_n_env && (gold.det_block_q != gate.det_block_q)) begin
      assert (!gold.det_block_q);
      assert (gold.det_block_index_q == 32'd0);
      assert (gold.det_state_q == 1'b0);
      if (step_seen) begin
        assert (step_last < 32'd2048);
        assert ({19'd0, gold.det_count_q} <= step_last + 32'd1);
      end else begin
        assert (gold.det_count_q == 13'd0);
      end
    end
  end
