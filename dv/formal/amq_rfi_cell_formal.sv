// Tone cell lock proof harness

module amq_rfi_cell_formal
  import amq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic free_all,
    input logic hold,
    input logic preset_load,
    input logic handover,
    input freq_t handover_freq,
    input logic duplicate,
    input eq_t canceller_out,
    input eq_t slicer_error,
    input level_t level,
    input logic adapt_ok
);

  eq_t                   estimate;
  freq_t                 freq_word;
  weight_t               weight_re;
  weight_t               weight_im;
  logic    [POWER_W-1:0] power;
  logic                  busy;
  logic                  pullin;
  logic                  track;
  logic                  retained;
  logic                  lock;
  logic                  acquired;
  logic                  lost;
  logic                  clip;
  logic    [POWER_W-1:0] threshold_last;
  logic                  reset_seen;
  logic                  unused_outputs;

  amq_rfi_cell u_cell (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .free_all     (free_all),
      .hold         (hold),
      .preset_load  (preset_load),
      .handover     (handover),
      .handover_freq(handover_freq),
      .duplicate    (duplicate),
      .canceller_out(canceller_out),
      .slicer_error (slicer_error),
      .level        (level),
      .adapt_ok     (adapt_ok),
      .estimate     (estimate),
      .freq_word    (freq_word),
      .weight_re    (weight_re),
      .weight_im    (weight_im),
      .power        (power),
      .busy         (busy),
      .pullin       (pullin),
      .track        (track),
      .retained     (retained),
      .lock         (lock),
      .acquired     (acquired),
      .lost         (lost),
      .clip         (clip)
  );

  assign unused_outputs = ^{estimate, freq_word, weight_re, weight_im, busy, pullin, retained,
                            acquired, lost, clip};

  // Keep the threshold of the cycle in which lock was decided
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    threshold_last <= cfg.rfi_det_thr;
  end

  // Check lock only in the tracking gear and at or above the detection threshold
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!lock || track);
      assert (!lock || (power >= threshold_last));
    end
  end

endmodule
