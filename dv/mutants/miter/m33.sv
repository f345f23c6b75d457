  // A slot's range base is read once the slot holds a command, from the
  // cycle after intake, when the decoder's value has been loaded
  for (genvar s = 0; s < SLOTS; s++) begin : g_equiv_read
    assign equiv_read[s*ROOT_BITS+:ROOT_BITS] = {ROOT_BITS{valid_q[s] && !(take_q && (take_slot_q == SLOT_W'(s)))}};
  end
