// Tone acquisition invariants

module amq_acq_checker
  import amq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              handover,
    input logic  [CELLS-1:0] handover_target,
    input freq_t             handover_freq,
    input logic  [CELLS-1:0] cell_free,
    input logic  [CELLS-1:0] cell_pullin,
    input logic              blind,
    input logic  [CELLS-1:0] cell_busy,
    input logic  [CELLS-1:0] cell_track,
    input logic              run_active,
    input logic              acq_en,
    input logic              busy,
    input logic              feed,
    input logic              sample_valid
);

  localparam int SCAN_SYMBOLS = (ACQ_BINS / ACQ_LANES) * ACQ_DWELL;

  // Hand only to a free cell, only a bin other than 0, on the bin grid
  a_handover_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    handover |-> (handover_target & cell_free) != '0);

  a_handover_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
    handover |-> handover_freq != '0 && handover_freq[ACQ_FREQ_SHIFT-1:0] == '0);

  // At most one handover per scan
  a_one_per_scan :
  assert property (@(posedge clk) disable iff (!rst_n) handover |=> !handover [* SCAN_SYMBOLS - 1]);

  // No sample enters while a cell pulls in or outside a scan
  a_paused_on_pullin :
  assert property (@(posedge clk) disable iff (!rst_n) (|cell_pullin) |-> !feed);

  // In BLIND every pull-in pauses the scan, since it runs beside the path
  a_paused_on_blind_pullin :
  assert property (@(posedge clk) disable iff (!rst_n) blind && |(cell_busy & ~cell_track) |-> !feed);

  a_paused_on_run :
  assert property (@(posedge clk) disable iff (!rst_n) run_active |-> !feed);

  a_feed_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) feed |-> busy);

  // Disabled scan goes idle
  a_disabled_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !acq_en |=> !busy && !sample_valid);

endmodule

bind amq_acq amq_acq_checker u_acq_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .handover       (cells.handover),
    .handover_target(CELLS'(1) << cells.handover_cell),
    .handover_freq  (cells.handover_freq),
    .cell_free      (cells.cell_free),
    .cell_pullin    (ctrl.cell_pullin),
    .blind          (ctrl.state == ST_BLIND),
    .cell_busy      (regbus.tone_busy),
    .cell_track     (regbus.tone_track),
    .run_active     (ctrl.run_active),
    .acq_en         (regbus.cfg.acq_en),
    .busy           (regbus.acq_busy),
    .feed           (feed),
    .sample_valid   (sample_valid)
);
