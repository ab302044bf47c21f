module nsy_beats_probe
  import nsy_pkg::*;
(
    input  logic            [      7:0] sel,
    input  smp_beat_t                   smp,
    input  t2_beat_t                    t2,
    input  sym_beat_t                   sym,
    input  frm_beat_t                   frm,
    input  llr_beat_t                   llr,
    input  fade_t                       fade,
    input  logic            [TAG_W-1:0] tag,
    input  eq_map_t                     eq_map,
    input  cfe_eq_phase_t               cfe_phase,
    input  cpe_eq_phase_t               cpe_phase,
    input  fsy_cpe_amb_t                amb,
    input  fsy_cpe_timing_t             timing,
    output logic            [     31:0] smp_value,
    output logic            [     31:0] t2_value,
    output logic            [     31:0] sym_value,
    output logic            [     31:0] frm_value,
    output logic            [     31:0] llr_value,
    output logic            [     31:0] misc_value,
    output logic                        in_fade,
    output logic            [     31:0] widths    [12]
);

  assign in_fade = tag_in_fade(fade, tag);

  assign widths[0] = $bits(smp_beat_t);
  assign widths[1] = $bits(t2_beat_t);
  assign widths[2] = $bits(sym_beat_t);
  assign widths[3] = $bits(frm_beat_t);
  assign widths[4] = $bits(llr_beat_t);
  assign widths[5] = $bits(fade_t);
  assign widths[6] = $bits(eq_map_t);
  assign widths[7] = $bits(cfe_eq_phase_t);
  assign widths[8] = $bits(cpe_eq_phase_t);
  assign widths[9] = $bits(fsy_cpe_amb_t);
  assign widths[10] = $bits(fsy_cpe_timing_t);
  assign widths[11] = $bits(smp_side_t) + ($bits(sym_side_t) << 8) + ($bits(frm_side_t) << 16);

  // field order follows the model field dumps
  always_comb begin
    smp_value = '0;
    if (sel == 0) smp_value = 32'(smp.side.fade);
    if (sel == 1) smp_value = 32'(smp.side.marker);
    if (sel == 2) smp_value = 32'(smp.side.tag);
    if (sel == 3) smp_value = 32'(smp.side.didx);
    for (int i = 0; i < SMP_PER_BEAT; i++) begin
      if (sel == 8'(4 + 2 * i)) smp_value = 32'(smp.x[i].re);
      if (sel == 8'(5 + 2 * i)) smp_value = 32'(smp.x[i].im);
      if (sel == 8'(36 + 2 * i)) smp_value = 32'(smp.y[i].re);
      if (sel == 8'(37 + 2 * i)) smp_value = 32'(smp.y[i].im);
    end
  end

  always_comb begin
    t2_value = '0;
    if (sel == 0) t2_value = 32'(t2.side.fade);
    if (sel == 1) t2_value = 32'(t2.side.marker);
    if (sel == 2) t2_value = 32'(t2.side.slip);
    if (sel == 3) t2_value = 32'(t2.side.erase);
    if (sel == 4) t2_value = 32'(t2.side.tag);
    if (sel == 5) t2_value = 32'(t2.side.didx);
    if (sel == 6) t2_value = 32'(t2.side.sidx);
    if (sel == 7) t2_value = 32'(t2.side.mu);
    for (int i = 0; i < T2_PER_BEAT; i++) begin
      if (sel == 8'(8 + 2 * i)) t2_value = 32'(t2.x[i].re);
      if (sel == 8'(9 + 2 * i)) t2_value = 32'(t2.x[i].im);
      if (sel == 8'(40 + 2 * i)) t2_value = 32'(t2.y[i].re);
      if (sel == 8'(41 + 2 * i)) t2_value = 32'(t2.y[i].im);
    end
  end

  always_comb begin
    sym_value = '0;
    if (sel == 0) sym_value = 32'(sym.side.fade);
    if (sel == 1) sym_value = 32'(sym.side.marker);
    if (sel == 2) sym_value = 32'(sym.side.slip);
    if (sel == 3) sym_value = 32'(sym.side.erase);
    if (sel == 4) sym_value = 32'(sym.side.tag);
    if (sel == 5) sym_value = 32'(sym.side.didx);
    if (sel == 6) sym_value = 32'(sym.side.sidx);
    if (sel == 7) sym_value = 32'(sym.side.mu);
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (sel == 8'(8 + 2 * i)) sym_value = 32'(sym.x[i].re);
      if (sel == 8'(9 + 2 * i)) sym_value = 32'(sym.x[i].im);
      if (sel == 8'(24 + 2 * i)) sym_value = 32'(sym.y[i].re);
      if (sel == 8'(25 + 2 * i)) sym_value = 32'(sym.y[i].im);
    end
  end

  always_comb begin
    frm_value = '0;
    if (sel == 0) frm_value = 32'(frm.frm.tentative);
    if (sel == 1) frm_value = 32'(frm.frm.fnum);
    if (sel == 2) frm_value = 32'(frm.frm.pos);
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (sel == 8'(3 + i)) frm_value = 32'(frm.frm.cls[i]);
    end
    if (sel == 11) frm_value = 32'(frm.sym.side.fade);
    if (sel == 12) frm_value = 32'(frm.sym.side.marker);
    if (sel == 13) frm_value = 32'(frm.sym.side.slip);
    if (sel == 14) frm_value = 32'(frm.sym.side.erase);
    if (sel == 15) frm_value = 32'(frm.sym.side.tag);
    if (sel == 16) frm_value = 32'(frm.sym.side.didx);
    if (sel == 17) frm_value = 32'(frm.sym.side.sidx);
    if (sel == 18) frm_value = 32'(frm.sym.side.mu);
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (sel == 8'(19 + 2 * i)) frm_value = 32'(frm.sym.x[i].re);
      if (sel == 8'(20 + 2 * i)) frm_value = 32'(frm.sym.x[i].im);
      if (sel == 8'(35 + 2 * i)) frm_value = 32'(frm.sym.y[i].re);
      if (sel == 8'(36 + 2 * i)) frm_value = 32'(frm.sym.y[i].im);
    end
  end

  always_comb begin
    llr_value = '0;
    if (sel == 0) llr_value = 32'(llr.last);
    if (sel == 1) llr_value = 32'(llr.fnum);
    if (sel == 2) llr_value = 32'(llr.erasure);
    if (sel == 3) llr_value = 32'(llr.cw_start);
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      if (sel == 8'(4 + i)) llr_value = 32'(signed'(llr.llr[i]));
    end
  end

  always_comb begin
    misc_value = '0;
    case (sel)
      0: misc_value = 32'(fade.active);
      1: misc_value = 32'(fade.onset);
      2: misc_value = 32'(fade.ended);
      3: misc_value = 32'(fade.finish);
      4: misc_value = 32'(eq_map.valid);
      5: misc_value = 32'(eq_map.swap);
      6: misc_value = 32'(eq_map.delay_x);
      7: misc_value = 32'(eq_map.delay_y);
      8: misc_value = 32'(cfe_phase.valid);
      9: misc_value = 32'(cfe_phase.phase);
      10: misc_value = 32'(cpe_phase.valid);
      11: misc_value = 32'(cpe_phase.phase[0]);
      12: misc_value = 32'(cpe_phase.phase[1]);
      13: misc_value = 32'(amb.valid);
      14: misc_value = 32'(amb.quadrant[0]);
      15: misc_value = 32'(amb.quadrant[1]);
      16: misc_value = 32'(timing.locked);
      17: misc_value = 32'(timing.fnum);
      18: misc_value = 32'(timing.pos);
      19: misc_value = 32'(cfe_phase.step);
      default: misc_value = '0;
    endcase
  end

endmodule
