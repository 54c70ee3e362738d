// Tone cell lock proof harness

module amq_rfi_cell_formal
  import amq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic free_all,
    input logic hold,
    input logic blind,
    input logic preset_load,
    input logic handover,
    input freq_t handover_freq,
    input logic duplicate,
    input logic pair_near,
    input logic pair_merged,
    input logic pair_coast,
    input logic pair_shared,
    input eq_t canceller_out,
    input eq_t slicer_error,
    input level_t level,
    input logic adapt_ok,
    input logic run_active
);

  eq_t                       estimate;
  freq_t                     freq_word;
  weight_t                   weight_re;
  weight_t                   weight_im;
  logic        [POWER_W-1:0] power;
  logic                      busy;
  logic                      pullin;
  logic                      track;
  logic                      freezing;
  logic                      lock;
  logic                      acquired;
  logic                      lost;
  logic                      clip;
  logic signed [SLOPE_W-1:0] slope_rate;
  logic                      slope_valid;
  logic        [POWER_W-1:0] threshold_last;
  logic                      reset_seen;
  logic                      held_last;
  logic        [DWELL_W-1:0] count_last;
  logic                      confirming_last;
  logic                      update_last;
  logic                      merged_last;
  logic        [       71:0] drift_last;
  logic                      unused_outputs;

  amq_rfi_cell u_cell (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .free_all     (free_all),
      .hold         (hold),
      .blind        (blind),
      .preset_load  (preset_load),
      .handover     (handover),
      .handover_freq(handover_freq),
      .duplicate    (duplicate),
      .pair_near    (pair_near),
      .pair_merged  (pair_merged),
      .pair_coast   (pair_coast),
      .pair_shared  (pair_shared),
      .canceller_out(canceller_out),
      .slicer_error (slicer_error),
      .level        (level),
      .adapt_ok     (adapt_ok),
      .run_active   (run_active),
      .estimate     (estimate),
      .freq_word    (freq_word),
      .weight_re    (weight_re),
      .weight_im    (weight_im),
      .power        (power),
      .busy         (busy),
      .pullin       (pullin),
      .freezing     (freezing),
      .track        (track),
      .lock         (lock),
      .acquired     (acquired),
      .lost         (lost),
      .clip         (clip),
      .slope_rate   (slope_rate),
      .slope_valid  (slope_valid)
  );

  assign unused_outputs = ^{estimate, freq_word, weight_re, weight_im, busy, pullin, freezing,
                            acquired, lost, clip, slope_rate, slope_valid};

  // Keep the threshold of the cycle in which lock was decided
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    threshold_last <= cfg.rfi_det_thr;
    held_last <= u_cell.held;
    count_last <= u_cell.u_lock.confirm_count;
    update_last <= u_cell.u_nco.correct || u_cell.u_nco.load || !rst_n;
    merged_last <= pair_near && pair_merged && track && rst_n;
    drift_last <= 72'(u_cell.u_nco.drift);
    confirming_last <= u_cell.u_lock.track_update && u_cell.u_lock.update_detected &&
        u_cell.tracking && !run_active;
  end

  // Check lock only in the tracking gear and at or above the detection threshold
  always_comb begin
    if (reset_seen && rst_n) begin
      assert (!lock || track);
      assert (!lock || (power >= threshold_last));

      // Lock needs the retention flag, which rises only after the dwell
      assert (!lock || u_cell.held);
      assert (!u_cell.u_lock.held_next || u_cell.held ||
              (u_cell.u_lock.confirm_count >= cfg.rfi_confirm));

      // The crossing gear runs only in tracking, and the drift moves only on a
      // PLL update or a handover, never while the cells are merged
      assert (!u_cell.crossing || track);
      assert (update_last || (72'(u_cell.u_nco.drift) == drift_last));
            assert (!merged_last || (72'(u_cell.u_nco.drift) == drift_last));

      // A coasting cell tracks and takes no PLL step
      assert (!u_cell.coasting || track);
      assert (!u_cell.coasting || !u_cell.u_nco.correct);


      // The dwell counts only tracking updates at or above the threshold
      assert (u_cell.u_lock.confirm_count == '0 || u_cell.u_lock.confirm_count == count_last ||
              (confirming_last && u_cell.u_lock.confirm_count == count_last + 1'b1));
    end
  end

endmodule
