package nsy_fsy_pkg;

  typedef enum logic [1:0] {
    WIN_NONE  = 2'd0,
    WIN_HIT   = 2'd1,
    WIN_MISS  = 2'd2,
    WIN_BLIND = 2'd3
  } win_outcome_e;


  // candidate details kept with a window best
  typedef struct packed {
    logic [1:0] qa;
    logic sel_y;
    logic b_found;
    logic [2:0] b_offset;
    logic [1:0] qb;
    logic degen;
  } cand_info_t;

endpackage
