  // The cut equalizer keeps one rule of its own: it advances only in the odd phase, because
  // dln_chest_eq drives adv as the phase and its acceptance.
  always @* begin
    if (gold.u_eq.adv) assume (gold.u_eq.phase);
  end
