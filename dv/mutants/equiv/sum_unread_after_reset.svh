  // LEMMA
  // The copies may differ in the running sum only in reset and in the software reset that
  // follows it, which clears the sum while no phase of the detector can take it.
  wire lemma_running_sum = (gold.pre_sc_im_q == gate.pre_sc_im_q) ||
      ((reset_last || !rst_n_env) && (gold.pre_ph_q == 0));
