  // The entry-write count of a completion is read only in the cycle after
  // the completion, when a route command's flag is set and the count has
  // been loaded with it
  assign equiv_read = {TEL_WRITES_W{|route_q}};
