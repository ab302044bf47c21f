module nsy_sincos
  import nsy_sine_pkg::*;
(
    input  logic        [ 9:0] rot_phase,
    output logic signed [11:0] rot_cos,
    output logic signed [11:0] rot_sin
);

  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned ROWS = 2 ** OFFSET_W;
  localparam logic signed [11:0] SINE_TOP = 12'(SINE_QUARTER[ROWS]);

  typedef logic [SINE_QUARTER_W-1:0] sine_rows_t[ROWS];

  // Read entries 0 to 255 only, with sin(pi/2) taken from the last entry
  // outside the lookup, so that the table maps to a 256-row ROM.
  function automatic sine_rows_t sine_rows();
    sine_rows_t rows;
    for (int unsigned row = 0; row < ROWS; row++) rows[row] = SINE_QUARTER[row];
    return rows;
  endfunction

  localparam sine_rows_t SINE_ROWS = sine_rows();

  logic [1:0] quadrant;
  logic [OFFSET_W-1:0] offset;
  logic signed [11:0] sine_near;
  logic signed [11:0] sine_far;

  assign quadrant = rot_phase[9:8];
  assign offset = rot_phase[7:0];
  assign sine_near = $signed({1'b0, SINE_ROWS[offset]});
  assign sine_far = (offset == '0) ? SINE_TOP : $signed({1'b0, SINE_ROWS[OFFSET_W'(0)-offset]});

  always_comb begin
    case (quadrant)
      2'd0: begin
        rot_cos = sine_far;
        rot_sin = sine_near;
      end
      2'd1: begin
        rot_cos = -sine_near;
        rot_sin = sine_far;
      end
      2'd2: begin
        rot_cos = -sine_far;
        rot_sin = -sine_near;
      end
      default: begin
        rot_cos = sine_near;
        rot_sin = -sine_far;
      end
    endcase
  end

endmodule
