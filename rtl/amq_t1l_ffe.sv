// T1L feed-forward equalizer

module amq_t1l_ffe
  import amq_t1l_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          amq_t1l_sample_if.sink sample,
          amq_t1l_eq_if.ffe      equalized,
          amq_t1l_dec_if.sink    decision,
          amq_t1l_ctrl_if.ffe    ctrl,
          amq_t1l_reg_if.ffe     regbus
);

  localparam int HISTORY_DEPTH = FFE_TAPS + 2;
  localparam int FILL_W = $clog2(FFE_TAPS + 1);
  localparam int TAP_SELECT_W = $clog2(FFE_TAPS);
  localparam int ACC_EXTRA = FFE_ACC_W - FFE_COEF_W;

  sample_t                        history          [HISTORY_DEPTH];
  logic        [      FILL_W-1:0] fill;
  logic                           history_full;

  logic signed [   FFE_ACC_W-1:0] coef_acc         [     FFE_TAPS];
  ffe_coef_t                      coef             [     FFE_TAPS];
  logic                           tap_write_hit;
  logic        [TAP_SELECT_W-1:0] tap_write_select;
  logic                           squash;
  logic        [    FFE_TAPS-1:0] coef_update;
  logic signed [   FFE_ACC_W-1:0] coef_update_acc  [     FFE_TAPS];
  logic                           coef_clip;
  logic                           f_clip;
  logic signed [     SCALE_W-1:0] measured_scale;
  logic signed [     SCALE_W-1:0] load_scale;
  shift_t                         mu_train;
  shift_t                         mu_track;

  // Shorten a step shift by 2s, kept within the range of the shift
  function automatic shift_t scaled_shift(input shift_t mu, input logic signed [SCALE_W-1:0] scale);
    logic signed [SHIFT_W+1:0] value;
    value = $signed({2'b00, mu}) - ((SHIFT_W + 2)'(scale) <<< 1);
    if (value < 0) return '0;
    if (value > $signed({2'b00, {SHIFT_W{1'b1}}})) return '1;
    return value[SHIFT_W-1:0];
  endfunction

  // Shift the sample history once per symbol
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < HISTORY_DEPTH; k++) history[k] <= '0;
    end else if (sample.x_valid) begin
      history[0] <= sample.x_c;
      for (int k = 1; k < HISTORY_DEPTH; k++) history[k] <= history[k-1];
    end
  end

  // Count samples since the slot counter was last aligned
  always_ff @(posedge clk) begin
    if (!rst_n) fill <= '0;
    else if (!sample.aligned) fill <= '0;
    else if (sample.x_valid && !history_full) fill <= fill + 1'b1;
  end

  assign history_full = fill == FILL_W'(FFE_TAPS);

  // Decode software tap writes
  assign tap_write_hit = regbus.tap_write && (regbus.tap_index >= TAP_INDEX_W'(TAP_FFE_BASE)) &&
      (regbus.tap_index < TAP_INDEX_W'(TAP_FFE_BASE + FFE_TAPS));
  assign tap_write_select = TAP_SELECT_W'(regbus.tap_index - TAP_INDEX_W'(TAP_FFE_BASE));

  // Drop every update in flight. Any accepted tap write counts, because a
  // DFE tap or the level changes the error as well.
  assign squash = ctrl.preset_load || ctrl.flush || regbus.cfg.freeze || regbus.update_stop ||
      !ctrl.adapt_ffe || regbus.tap_write || !sample.aligned;

  // Hold the coefficients, the preset load before a write before an update
  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_coef
    always_ff @(posedge clk) begin
      if (!rst_n) coef_acc[k] <= '0;
      else if (ctrl.preset_load) begin
        coef_acc[k] <= {amq_t1l_preset_pkg::PRESETS[ctrl.preset_class].ffe[k], ACC_EXTRA'(0)};
      end else if (tap_write_hit && (tap_write_select == TAP_SELECT_W'(k))) begin
        coef_acc[k] <= {regbus.tap_data, ACC_EXTRA'(0)};
      end else if (coef_update[k]) begin
        coef_acc[k] <= coef_update_acc[k];
      end
    end

    assign coef[k] = coef_acc[k][FFE_ACC_W-1-:FFE_COEF_W];
    assign equalized.coef[k] = coef[k];
    assign regbus.ffe_coef[k] = coef[k];
  end

  // Measure the far-end level as the DFE does for its preset load, and keep the scale
  // of the last load
  amq_t1l_dfe_scale u_scale (
      .clk    (clk),
      .rst_n  (rst_n),
      .x_valid(sample.x_valid),
      .x_c    (sample.x_c),
      .shift  (measured_scale)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) load_scale <= '0;
    else if (ctrl.preset_load) load_scale <= measured_scale;
  end

  // Shorten the steps by twice the scale. A far end 2^-s below the presets' level
  // shrinks both e and x by 2^-s, so e x and with it the update rate fall by 4^-s.
  assign mu_train = scaled_shift(regbus.cfg.mu_ffe_train, load_scale);
  assign mu_track = scaled_shift(regbus.cfg.mu_ffe_track, load_scale);

  amq_t1l_ffe_filter u_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (sample.slot),
      .aligned     (sample.aligned),
      .history_full(history_full),
      .history     (history[0:FFE_TAPS-1]),
      .coef        (coef),
      .f_valid     (equalized.f_valid),
      .f           (equalized.f),
      .clipped     (f_clip)
  );

  amq_t1l_ffe_lms #(
      .HISTORY_DEPTH(HISTORY_DEPTH)
  ) u_lms (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (sample.slot),
      .history    (history),
      .error_valid(decision.valid),
      .error      (decision.error),
      .strobe     (ctrl.strobe),
      .gear       (ctrl.gear),
      .mu_train   (mu_train),
      .mu_track   (mu_track),
      .squash     (squash),
      .restart    (ctrl.preset_load || ctrl.flush),
      .acc        (coef_acc),
      .update     (coef_update),
      .update_acc (coef_update_acc),
      .clipped    (coef_clip)
  );

  assign regbus.sat_ffe = {coef_clip, f_clip};

endmodule
