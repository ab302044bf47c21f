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

  // best lane of a step, a tree so that the depth is three compares
  typedef struct packed {
    logic valid;
    logic [2:0] lane;
    logic [7:0] metric;
  } best_t;

  function automatic best_t best_pick(input best_t left, input best_t right);
    return (right.valid && (!left.valid || right.metric > left.metric)) ? right : left;
  endfunction

  function automatic best_t best_of8(input logic [7:0] valid, input logic [7:0][7:0] metric);
    best_t [7:0] leaf;
    best_t [3:0] pair;
    best_t [1:0] quad;
    for (int i = 0; i < 8; i++) begin
      leaf[i].valid  = valid[i];
      leaf[i].lane   = 3'(i);
      leaf[i].metric = metric[i];
    end
    for (int i = 0; i < 4; i++) begin
      pair[i] = best_pick(leaf[2*i], leaf[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      quad[i] = best_pick(pair[2*i], pair[2*i+1]);
    end
    return best_pick(quad[0], quad[1]);
  endfunction

endpackage
