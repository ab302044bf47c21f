module nsy_sincos
  import nsy_sine_pkg::*;
(
    input  logic        [ 9:0] rot_phase,
    output logic signed [11:0] rot_cos,
    output logic signed [11:0] rot_sin
);

  localparam int unsigned OFFSET_W = 8;
  localparam logic signed [11:0] SINE_TOP = 12'(SINE_QUARTER[SINE_QUARTER_LEN-1]);

  logic [1:0] quadrant;
  logic [OFFSET_W-1:0] offset;
  logic signed [11:0] sine_near;
  logic signed [11:0] sine_far;

  assign quadrant = rot_phase[9:8];
  assign offset = rot_phase[7:0];
  // an 8-bit index reaches entries 0 to 255 only
  /* verilator lint_off WIDTHEXPAND */
  assign sine_near = $signed({1'b0, SINE_QUARTER[offset]});

  // Take sin(pi/2) from the last entry outside the lookup, so that every read
  // has an 8-bit index and the table maps to 256 rows.
  assign sine_far = (offset == '0) ? SINE_TOP : $signed({1'b0, SINE_QUARTER[OFFSET_W'(0)-offset]});
  /* verilator lint_on WIDTHEXPAND */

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
