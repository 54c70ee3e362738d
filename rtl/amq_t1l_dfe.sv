// T1L decision feedback equalizer and slicer

module amq_t1l_dfe
  import amq_t1l_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           amq_t1l_sample_if.sink             sample,
           amq_t1l_eq_if.dfe                  equalized,
           amq_t1l_dec_if.source              decision,
           amq_t1l_ctrl_if.dfe                ctrl,
           amq_t1l_reg_if.dfe                 regbus,
    output logic                              dec_valid,
    output logic                  [      1:0] dec_symbol,
    output logic                  [MSE_W-1:0] mse
);

  localparam int PARTIAL_W = DFE_COEF_W + 4;
  localparam int Y_WIDE_W = PARTIAL_W + 2;
  localparam int ERROR_WIDE_W = EQ_W + 2;
  localparam int TAP_SELECT_W = $clog2(DFE_TAPS);
  localparam int SCALED_W = LEVEL_W + 1 - SCALE_MIN;
  localparam int SETTLE_FRAMES = 3;
  localparam int SETTLE_W = $clog2(SETTLE_FRAMES + 1);

  // Decisions are made in slot 7, shown at the ports from slot 7 of the next
  // frame and broadcast from slot 0 after that
  localparam slot_t SLOT_PORT = 3'd6;
  localparam slot_t SLOT_DECIDE = 3'd7;

  // The tail section takes the decision that leaves the last tap
  localparam int TAIL_INPUT = DFE_TAPS - 1;

  logic                           decide;
  logic                           f_ready;
  symbol_t                        decided           [DFE_TAPS+1];
  logic                           decided_valid;
  logic                           port_valid;
  logic                           broadcast;
  eq_t                            error_held;
  level_t                         level_held;

  logic signed [   PARTIAL_W-1:0] partial;
  dfe_coef_t                      tap_first;
  dfe_coef_t                      coef              [  DFE_TAPS];
  dfe_coef_t                      preset_coef       [  DFE_TAPS];
  logic                           taps_clip;
  logic signed [     SCALE_W-1:0] load_shift;
  logic        [    DFE_TAPS-1:0] preset_clip;
  logic signed [    SCALED_W-1:0] level_scaled;
  logic                           level_clip;
  logic                           level_update_clip;
  level_t                         preset_level;
  logic                           load_clip;
  level_t                         level;

  logic signed [TAIL_STATE_W-1:0] tail_state;
  logic signed [TAIL_STATE_W-1:0] tail_regressor;
  eq_t                            tail_estimate;
  tail_gain_t                     tail_gain;
  logic                           tail_saturated;
  logic                           tail_clip;

  logic signed [   PARTIAL_W-1:0] first_term;
  eq_t                            tail_term;
  logic signed [    Y_WIDE_W-1:0] y_wide;
  eq_t                            y;
  logic                           y_clip;
  logic signed [          EQ_W:0] y_twice;
  logic signed [          EQ_W:0] threshold;
  symbol_t                        symbol_next;
  logic signed [ERROR_WIDE_W-1:0] error_wide;
  eq_t                            error_next;
  logic                           error_clip;
  logic                           out_clip;

  logic                           squash;
  logic        [    SETTLE_W-1:0] settle;
  logic                           pending;
  logic                           coef_update;
  logic                           level_update;
  logic                           tap_write_dfe;
  logic                           tap_write_tail;
  logic                           tap_write_level;
  gear_e                          gear;
  shift_t                         mu_taps;
  shift_t                         mu_level;
  shift_t                         mu_tail;

  mse_t                           mse_value;
  logic                           activity_low;

  // Multiply by 2^-shift, rounding half up
  function automatic logic signed [SCALED_W-1:0] scale(input logic signed [SCALED_W-1:0] value,
                                                       input logic signed [SCALE_W-1:0] shift);
    if (shift > 0) scale = (value + (SCALED_W'(1) <<< (shift - 1))) >>> shift;
    else scale = value <<< (-shift);
  endfunction

  assign decide = sample.aligned && (sample.slot == SLOT_DECIDE);
  assign gear   = ctrl.gear;

  // Note a fresh FFE output for the decision of this frame. Losing alignment
  // empties the pipeline, because a decision from before a frame error would
  // reach the ports and the broadcast at the wrong latency after realignment.
  always_ff @(posedge clk) begin
    if (!rst_n) f_ready <= 1'b0;
    else if (!sample.aligned) f_ready <= 1'b0;
    else if (sample.slot == SLOT_PORT) f_ready <= equalized.f_valid;
  end

  // Drop the held decision on a flush, and one made in the flush cycle, so that no decision
  // from before a restart reaches the MSE or the broadcast after the re-initialization
  always_ff @(posedge clk) begin
    if (!rst_n) decided_valid <= 1'b0;
    else if (!sample.aligned || ctrl.flush) decided_valid <= 1'b0;
    else if (decide) decided_valid <= f_ready;
  end

  // Decode software tap writes
  assign tap_write_dfe = regbus.tap_write && (regbus.tap_index >= TAP_INDEX_W'(TAP_DFE_BASE)) &&
      (regbus.tap_index < TAP_INDEX_W'(TAP_DFE_BASE + DFE_TAPS));
  assign tap_write_tail = regbus.tap_write && (regbus.tap_index == TAP_INDEX_W'(TAP_DFE_TAIL));
  assign tap_write_level = regbus.tap_write && (regbus.tap_index == TAP_INDEX_W'(TAP_LEVEL));

  // Pick the steps of the gear
  assign mu_taps = (gear == GEAR_TRACK) ? regbus.cfg.mu_dfe_track : regbus.cfg.mu_dfe_train;
  assign mu_level = (gear == GEAR_TRACK) ? regbus.cfg.mu_level_track : regbus.cfg.mu_level_train;
  assign mu_tail = (gear == GEAR_TRACK) ? regbus.cfg.mu_tail_dfe_track :
      regbus.cfg.mu_tail_dfe_train;

  // Measure the far-end level that a preset load will scale to
  amq_t1l_dfe_scale u_scale (
      .clk    (clk),
      .rst_n  (rst_n),
      .x_valid(sample.x_valid),
      .x_c    (sample.x_c),
      .shift  (load_shift)
  );

  // Scale the preset row, DFE tap k + 1 at index k
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_preset
    logic signed [SCALED_W-1:0] scaled;

    assign scaled = scale(
        SCALED_W'(amq_t1l_preset_pkg::PRESETS[ctrl.preset_class].dfe[k]), load_shift
    );

    amq_sat #(
        .IN_W (SCALED_W),
        .OUT_W(DFE_COEF_W)
    ) u_sat (
        .value  (scaled),
        .result (preset_coef[k]),
        .clipped(preset_clip[k])
    );
  end

  assign level_scaled = scale(
      SCALED_W'({1'b0, amq_t1l_preset_pkg::PRESETS[ctrl.preset_class].level}), load_shift
  );
  assign level_clip = level_scaled > SCALED_W'({1'b0, {LEVEL_W{1'b1}}});
  assign preset_level = level_clip ? '1 : level_scaled[LEVEL_W-1:0];

  amq_t1l_dfe_taps #(
      .PARTIAL_W(PARTIAL_W)
  ) u_taps (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (sample.slot),
      .aligned    (sample.aligned),
      .decided    (decided),
      .load       (ctrl.preset_load),
      .load_value (preset_coef),
      .write      (tap_write_dfe),
      .write_tap  (TAP_SELECT_W'(regbus.tap_index - TAP_INDEX_W'(TAP_DFE_BASE))),
      .write_value(dfe_coef_t'(regbus.tap_data)),
      .update     (coef_update),
      .error      (error_held),
      .mu         (mu_taps),
      .partial    (partial),
      .tap_first  (tap_first),
      .coef       (coef),
      .clipped    (taps_clip)
  );

  amq_t1l_dfe_level u_level (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl.flush),
      .load       (ctrl.preset_load),
      .load_value (preset_level),
      .write      (tap_write_level),
      .write_value(level_t'(regbus.tap_data)),
      .update     (level_update),
      .symbol     (decided[0]),
      .error      (error_held),
      .mu         (mu_level),
      .level      (level),
      .clipped    (level_update_clip)
  );

  amq_tail #(
      .OUT_W   (EQ_W),
      .OUT_FRAC(EQ_FRAC)
  ) u_tail (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctrl.preset_load),
      .advance   (decide),
      .symbol    (decided[TAIL_INPUT]),
      .pole_shift(regbus.cfg.tail_pole_dfe),
      .state     (tail_state),
      .update    (coef_update && regbus.cfg.tail_en),
      .error     (error_held),
      .regressor (tail_regressor),
      .mu        (mu_tail),
      .gain_write(tap_write_tail),
      .gain_value(tail_gain_t'(regbus.tap_data)),
      .estimate  (tail_estimate),
      .gain      (tail_gain),
      .saturated (tail_saturated)
  );

  // Form y = f - dfe - tail, tap 1 now that the previous decision is known
  always_comb begin
    case (decided[0])
      SYM_POS: first_term = PARTIAL_W'(tap_first);
      SYM_NEG: first_term = -PARTIAL_W'(tap_first);
      default: first_term = '0;
    endcase
  end

  assign tail_term = regbus.cfg.tail_en ? tail_estimate : '0;
  assign y_wide = Y_WIDE_W'(equalized.f) - Y_WIDE_W'(partial) - Y_WIDE_W'(first_term) -
      Y_WIDE_W'(tail_term);

  amq_sat #(
      .IN_W (Y_WIDE_W),
      .OUT_W(EQ_W)
  ) u_y_sat (
      .value  (y_wide),
      .result (y),
      .clipped(y_clip)
  );

  // Slice at +-A/2 by comparing 2y with A, exactly
  assign y_twice   = {y, 1'b0};
  assign threshold = $signed({1'b0, level});

  always_comb begin
    if (y_twice > threshold) symbol_next = SYM_POS;
    else if (y_twice < -threshold) symbol_next = SYM_NEG;
    else symbol_next = SYM_ZERO;
  end

  // Take the error against the level of the decision
  always_comb begin
    case (symbol_next)
      SYM_POS: error_wide = ERROR_WIDE_W'(y) - ERROR_WIDE_W'({1'b0, level});
      SYM_NEG: error_wide = ERROR_WIDE_W'(y) + ERROR_WIDE_W'({1'b0, level});
      default: error_wide = ERROR_WIDE_W'(y);
    endcase
  end

  amq_sat #(
      .IN_W (ERROR_WIDE_W),
      .OUT_W(EQ_W)
  ) u_error_sat (
      .value  (error_wide),
      .result (error_next),
      .clipped(error_clip)
  );

  // Shift the decision history and hold the error of the newest decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k <= DFE_TAPS; k++) decided[k] <= SYM_ZERO;
      error_held     <= '0;
      level_held     <= '0;
      tail_regressor <= '0;
    end else if (decide) begin
      decided[0] <= symbol_next;
      for (int k = 1; k <= DFE_TAPS; k++) decided[k] <= decided[k-1];
      error_held     <= error_next;
      level_held     <= level;
      tail_regressor <= tail_state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_clip <= 1'b0;
    else out_clip <= decide && f_ready && (y_clip || error_clip);
  end

  // Drop an update in flight on a load, flush, freeze, write or stop
  assign squash = ctrl.preset_load || ctrl.flush || regbus.cfg.freeze || regbus.update_stop ||
      !ctrl.adapt_dfe || regbus.tap_write;

  // Count the frames since the last squash, as the FFE does
  always_ff @(posedge clk) begin
    if (!rst_n) settle <= '0;
    else if (squash) settle <= '0;
    else if ((sample.slot == '0) && (settle != SETTLE_W'(SETTLE_FRAMES))) settle <= settle + 1'b1;
  end

  // Mark a strobe frame in slot 0 and update in its slot 7
  always_ff @(posedge clk) begin
    if (!rst_n) pending <= 1'b0;
    else if (squash) pending <= 1'b0;
    else if (sample.slot == '0) pending <= ctrl.strobe && (settle == SETTLE_W'(SETTLE_FRAMES));
    else if (decide) pending <= 1'b0;
  end

  assign coef_update  = decide && pending && decided_valid && !squash;
  assign level_update = coef_update && (decided[0] != SYM_ZERO);

  always_ff @(posedge clk) begin
    if (!rst_n) tail_clip <= 1'b0;
    else tail_clip <= regbus.cfg.tail_en && tail_saturated;
  end

  amq_t1l_dfe_mse u_mse (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (ctrl.flush || ctrl.preset_load),
      .sample_valid(sample.aligned && (sample.slot == '0) && decided_valid),
      .error       (error_held),
      .level       (level_held),
      .shift       (regbus.cfg.mse_shift),
      .mse         (mse_value)
  );

  amq_t1l_dfe_activity u_activity (
      .clk    (clk),
      .rst_n  (rst_n),
      .decided(decide && f_ready),
      .symbol (symbol_next),
      .window (regbus.cfg.activity_window),
      .minimum(regbus.cfg.activity_min),
      .low    (activity_low)
  );

  // Show the decision at the ports for one cycle in slot 7
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_valid <= 1'b0;
      dec_symbol <= SYM_ZERO;
    end else begin
      port_valid <= sample.aligned && (sample.slot == SLOT_PORT) && decided_valid && ctrl.dec_enable;
      if (sample.aligned && (sample.slot == SLOT_PORT) && decided_valid && ctrl.dec_enable) begin
        dec_symbol <= decided[0];
      end
    end
  end

  // Drop the strobes in a cycle that loses alignment, as every stage stops there
  assign dec_valid = port_valid && sample.aligned;

  assign mse = mse_value;

  // Broadcast the decision in slot 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      broadcast             <= 1'b0;
      decision.symbol       <= SYM_ZERO;
      decision.error        <= '0;
      decision.level        <= '0;
      decision.mse          <= '1;
      decision.activity_low <= 1'b1;
    end else begin
      broadcast <= decide && decided_valid && !ctrl.flush;
      if (decide && decided_valid) begin
        decision.symbol       <= decided[0];
        decision.error        <= error_held;
        decision.level        <= level_held;
        decision.mse          <= mse_value;
        decision.activity_low <= activity_low;
      end
    end
  end

  assign decision.valid = broadcast && sample.aligned && !ctrl.flush;

  // Read back the taps, tail gain, level and MSE
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_coef
    assign regbus.dfe_coef[k] = coef[k];
  end

  assign regbus.dfe_tail_gain = tail_gain;
  assign regbus.level = level;
  assign regbus.mse = mse_value;
  always_ff @(posedge clk) begin
    if (!rst_n) load_clip <= 1'b0;
    else load_clip <= ctrl.preset_load && (level_clip || (preset_clip != '0));
  end

  assign regbus.sat_dfe = {tail_clip, taps_clip || level_update_clip || load_clip, out_clip};

endmodule
