  // LEMMA
  // The copies may differ in the permutation mask only while no sequence has run since
  // reset, so the register that the mask meets is still zero.
  wire lemma_mask = (gold.gen_mask_q == gate.gen_mask_q) || ((gold.gen_lfsr_q == 0) && !gold.gen_run_q);
