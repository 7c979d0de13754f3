  // LEMMA
  // The copies may differ in the bit count only outside the decode, because every decode
  // follows a pick, which clears the count, and in reset, where the count clears at once but
  // the state only at the next edge.
  wire lemma_bit_count = (gold.bit_count_q == gate.bit_count_q) || (gold.sig_state_q != 4'd4) ||
      !rst_n_env;
