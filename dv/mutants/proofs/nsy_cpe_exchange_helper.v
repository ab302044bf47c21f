  // the exchange mark of the two copies agrees on every beat that nsy_fsy takes
  always @* if (watch_cpe_fsy_valid) assert (apart_equal_cpe_fsy_exchange);
