  // the quotient of the two copies agrees from the first division on
  always @* if (watch_div_started_q) assert (apart_equal_div_quot_q);
