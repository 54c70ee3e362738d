// Tone cell invariants

module amq_rfi_checker
  import amq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lock,
    input logic                  track,
    input logic                  retained,
    input logic                  busy,
    input logic                  acquired,
    input logic                  lost,
    input logic                  handover,
    input logic                  free_all,
    input logic    [POWER_W-1:0] power,
    input logic    [POWER_W-1:0] det_thr,
    input eq_t                   estimate,
    input weight_t               weight_re,
    input weight_t               weight_im,
    input freq_t                 freq_word,
    input logic    [       15:0] phase,
    input logic    [DWELL_W-1:0] confirm_count,
    input logic    [DWELL_W-1:0] confirm,
    input logic                  pullin,
    input logic                  run_active,
    input logic                  freezing,
    input logic                  crossing,
    input logic                  coasting,
    input logic                  pll_update,
    input logic                  merged,
    input logic                  drift_update,
    input logic    [       71:0] drift
);

  // Lock only in the tracking gear, only with |w|^2 at or above the threshold
  a_lock_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) lock |-> track && retained);

  a_lock_above_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) lock |-> power >= $past(det_thr));

  // The retention flag rises only after the confirmation dwell
  a_retain_after_dwell :
  assert property (@(posedge clk) disable iff (!rst_n) retained && !$past(
      retained
  ) |-> $past(
      confirm_count >= confirm
  ));

  // A paused pull-in keeps its weight once the updates in flight have landed
  a_pause_holds_weight :
  assert property (@(posedge clk) disable iff (!rst_n) (pullin && run_active) [* 4] |=>
      (weight_re == '0 && weight_im == '0) || ($stable(weight_re) && $stable(weight_im)));

  // Only a cell in pull-in freezes the equalizer
  a_freeze_in_pullin :
  assert property (@(posedge clk) disable iff (!rst_n) freezing |-> pullin);

  // A free cell contributes zero and holds still
  a_free_contributes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy |-> estimate == '0 && weight_re == '0 && weight_im == '0 && !lock);

  a_free_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && $past(
      !busy
  ) |-> $stable(
      freq_word
  ) && $stable(
      phase
  ) && $stable(
      power
  ));

  // A cell leaves the free state only through a handover
  a_busy_by_handover :
  assert property (@(posedge clk) disable iff (!rst_n) busy && $past(
      !busy
  ) |-> $past(
      handover && !free_all
  ));

  // The crossing gear runs only in tracking
  a_cross_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) crossing |-> track);

  // The drift moves only on a PLL update or a handover, and never while merged
  a_drift_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) !drift_update |=> $stable(drift));

  a_merged_keeps_drift :
  assert property (@(posedge clk) disable iff (!rst_n) merged && track |=> $stable(drift));

  // A coasting cell tracks and its PLL takes no step
  a_coast_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) coasting |-> track);

  a_coast_holds_pll :
  assert property (@(posedge clk) disable iff (!rst_n) coasting |-> !pll_update);

  // Events mark the edges of the reported lock
  a_acquired_edge :
  assert property (@(posedge clk) disable iff (!rst_n) acquired == (lock && !$past(lock)));

  a_lost_edge :
  assert property (@(posedge clk) disable iff (!rst_n) lost == (!lock && $past(lock)));

endmodule

bind amq_rfi_cell amq_rfi_checker u_rfi_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .lock         (lock),
    .track        (track),
    .retained     (held),
    .busy         (busy),
    .acquired     (acquired),
    .lost         (lost),
    .handover     (handover),
    .free_all     (free_all),
    .power        (power),
    .det_thr      (cfg.rfi_det_thr),
    .estimate     (estimate),
    .weight_re    (weight_re),
    .weight_im    (weight_im),
    .freq_word    (freq_word),
    .phase        (phase),
    .confirm_count(u_lock.confirm_count),
    .confirm      (cfg.rfi_confirm),
    .pullin       (pullin),
    .run_active   (run_active),
    .freezing     (freezing),
    .crossing     (crossing),
    .coasting     (coasting),
    .pll_update   (u_nco.correct),
    .merged       (pair_near && pair_merged),
    .drift_update (u_nco.correct || u_nco.load),
    .drift        (72'(u_nco.drift))
);
