  // LEMMA
  // The copies may differ in the pass metric only while the engine is idle, because every
  // start writes it before the first pass setup reads it.
  wire lemma_pass_metric = (gold.eng_metric_q == gate.eng_metric_q) || (gold.eng_state_q == 3'd0);
