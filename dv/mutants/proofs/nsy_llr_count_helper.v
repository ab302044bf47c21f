  // the placement count and the terms it feeds agree wherever they are used
  always @* begin
    if (watch_frame_place_valid_l3) assert (apart_equal_frame_place_count_l3);
    if (watch_overflow_q) assert (apart_equal_dropped_q && apart_equal_rest_q);
  end
