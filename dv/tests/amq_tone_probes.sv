// Tone test probes

// Copy of each tone cell's outputs for the tone tests
module amq_tone_probe
  import amq_pkg::*;
(
    input logic                  clk,
    input eq_t                   estimate,
    input freq_t                 freq_word,
    input weight_t               weight_re,
    input weight_t               weight_im,
    input logic    [POWER_W-1:0] power,
    input logic                  busy,
    input logic                  pullin,
    input logic                  track,
    input logic                  lock
);

  int slot;

  initial slot = amq_tests_tone_pkg::register_cell($sformatf("%m"));

  always @(negedge clk) begin
    amq_tests_tone_pkg::capture_cell(slot, estimate, freq_word, weight_re, weight_im, power, busy,
                                     pullin, track, lock);
  end

endmodule

// Copy of the decision broadcast for the scan model
module amq_broadcast_probe
  import amq_pkg::*;
(
    input logic   clk,
    input logic   valid,
    input eq_t    slicer_in,
    input eq_t    error,
    input logic   erase,
    input logic   usable,
    input level_t level
);

  always @(negedge clk) begin
    amq_tests_tone_pkg::capture_broadcast(valid, slicer_in, error, erase, usable, level);
  end

endmodule

// Copy of the scan's feed and handover
module amq_scan_probe
  import amq_pkg::*;
(
    input logic              clk,
    input logic              feed,
    input logic              busy,
    input logic              handover,
    input logic  [CELLS-1:0] handover_target,
    input freq_t             handover_freq,
    input logic  [CELLS-1:0] cell_free
);

  always @(negedge clk) begin
    amq_tests_tone_pkg::capture_scan(feed, busy, handover, handover_target[1] ? 1 : 0,
                                     handover_freq, cell_free);
  end

endmodule

bind amq_dfe amq_broadcast_probe u_broadcast_probe (
    .clk      (clk),
    .valid    (dec.valid),
    .slicer_in(dec.slicer_in),
    .error    (dec.error),
    .erase    (dec.erase),
    .usable   (dec.adapt_ok),
    .level    (dec.level)
);

bind amq_acq amq_scan_probe u_scan_probe (
    .clk            (clk),
    .feed           (feed),
    .busy           (regbus.acq_busy),
    .handover       (cells.handover),
    .handover_target(CELLS'(1) << cells.handover_cell),
    .handover_freq  (cells.handover_freq),
    .cell_free      (cells.cell_free)
);

bind amq_rfi_cell amq_tone_probe u_tone_probe (
    .clk      (clk),
    .estimate (estimate),
    .freq_word(freq_word),
    .weight_re(weight_re),
    .weight_im(weight_im),
    .power    (power),
    .busy     (busy),
    .pullin   (pullin),
    .track    (track),
    .lock     (lock)
);

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
