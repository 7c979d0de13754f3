  // LEMMA
  // The copies may differ in the wait flag only in the cycle after a software reset, in
  // which the search is idle and no work buffer is offered.
  wire lemma_wait_flag = (gold.srch_wait_low_q == gate.srch_wait_low_q) ||
      ((gold.srch_state_q == 4'd0) && sw_rst_last);
