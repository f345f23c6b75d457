  // The replay index is read only while a replay has words left or pending
  assign equiv_read = {LEVEL_W{(replay_left_q != '0) || (replay_pend_q != '0)}};
