package nsy_pol_pkg;
  import nsy_pkg::*;
  import nsy_pol_lut_pkg::*;

  localparam int unsigned WGT_W = 16;
  localparam int unsigned WGT_SHIFT = 15;

  typedef logic signed [WGT_W-1:0] wgt_t;

  // table sine of a 16-bit phase, rounded to 1024 steps per turn
  function automatic wgt_t pol_sin(input logic [PHASE_W-1:0] phase);
    logic [9:0] index;
    logic [8:0] folded;
    logic [POL_QSIN_W-1:0] magnitude;
    index = 10'((phase + PHASE_W'(32)) >> 6);
    folded = index[8] ? 9'(256) - 9'(index[7:0]) : 9'(index[7:0]);
    magnitude = POL_QSIN[folded];
    return index[9] ? -wgt_t'(magnitude) : wgt_t'(magnitude);
  endfunction

  function automatic wgt_t pol_cos(input logic [PHASE_W-1:0] phase);
    return pol_sin(phase + PHASE_W'(16384));
  endfunction

endpackage
