module nsy_fsy_chk_rep
  import nsy_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         beat_en,
    input logic         dual,
    input logic         fly_rep_hold,
    input logic         fly_rep_degen,
    input logic         fly_rep_unpaired,
    input logic         fly_rep_reload,
    input logic         fly_rep_realign,
    input fsy_cpe_ref_t fsy_cpe_ref
);

  // withheld and realign reports carry no pilot
  a_hold_no_pilot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fly_rep_hold |=> !fsy_cpe_ref.pilot);

  a_degen_no_pilot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fly_rep_degen |=> !fsy_cpe_ref.pilot);

  a_unpaired_no_pilot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fly_rep_unpaired |=> !fsy_cpe_ref.pilot);

  a_reload_no_pilot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fly_rep_reload |=> !fsy_cpe_ref.pilot);

  a_realign_no_pilot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fly_rep_realign |=> fsy_cpe_ref.realign && !fsy_cpe_ref.pilot);

  // map boundaries only in dp modes
  a_map_dual :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && !dual |=> !fsy_cpe_ref.map);

endmodule

bind nsy_fsy_rep nsy_fsy_chk_rep u_nsy_fsy_chk_rep (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .beat_en        (beat_en),
    .dual           (dual),
    .fly_rep_hold   (fly_rep_hold),
    .fly_rep_degen  (fly_rep_degen),
    .fly_rep_unpaired(fly_rep_unpaired),
    .fly_rep_reload (fly_rep_reload),
    .fly_rep_realign(fly_rep_realign),
    .fsy_cpe_ref    (fsy_cpe_ref)
);
