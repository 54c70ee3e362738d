// T1L echo canceller

module amq_t1l_ec
  import amq_t1l_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          amq_t1l_sample_if.sink sample,
          amq_t1l_echo_if.ec     echo,
          amq_t1l_eq_if.ec       equalized,
          amq_t1l_dec_if.sink    decision,
          amq_t1l_ctrl_if.ec     ctrl,
          amq_t1l_reg_if.ec      regbus
);

  localparam int GROUPS = EC_TAPS / EC_LANES;
  localparam int PARTIAL_W = EC_COEF_W + $clog2(GROUPS);
  localparam int ACC_FRAC = EC_COEF_FRAC + EC_ACC_W - EC_COEF_W;
  localparam int STEP_W = EC_ACC_W + 1;
  localparam int SUM_W = EC_COEF_W + $clog2(EC_TAPS) + 1;
  localparam int ROUND_SHIFT = EC_COEF_FRAC - SAMPLE_FRAC;
  localparam int SIGN_DEPTH = EC_TAPS + 2;
  localparam int TAIL_SLOT = 1;

  logic                           run;
  logic                           frame_start;
  logic                           squash;
  logic                           adapt_ok;
  logic                           start_ok;
  logic                           eye_open;
  logic                           coef_update;
  logic                           update_armed;
  logic                           error_stale;
  logic                           gear_dd;
  logic                           dd_now;

  // histories
  symbol_t                        delayed_in;
  symbol_t                        delayed          [ EC_TAPS+1];
  symbol_t                        sign_history     [SIGN_DEPTH];
  logic signed [TAIL_STATE_W-1:0] sign_tail;

  // step
  shift_t                         mu;
  shift_t                         mu_limited;
  logic        [      STEP_W-1:0] half_step;
  logic signed [    EC_ACC_W-1:0] error_scaled;
  logic signed [      STEP_W-1:0] error_rounded;
  logic signed [      STEP_W-1:0] step_now;
  logic signed [      STEP_W-1:0] step_held;

  // lanes
  symbol_t                        filter_symbol    [  EC_LANES];
  symbol_t                        update_symbol    [  EC_LANES];
  ec_coef_t                       coef_read        [  EC_LANES];
  logic signed [   PARTIAL_W-1:0] partial          [  EC_LANES];
  logic        [    EC_LANES-1:0] lane_clipped;
  ec_coef_t                       lane_coef        [  EC_LANES] [GROUPS];
  logic                           tap_write_ec;
  logic                           lane_write;

  // tail
  logic                           tail_advance;
  logic                           tail_update;
  logic                           tail_write;
  logic signed [TAIL_STATE_W-1:0] tail_state;
  logic signed [TAIL_STATE_W-1:0] tail_state_prev;
  logic signed [TAIL_STATE_W-1:0] tail_regressor;
  eq_t                            tail_error;
  eq_t                            tail_estimate;
  tail_gain_t                     tail_gain;
  logic                           tail_saturated;

  // estimate
  ec_coef_t                       newest_coef;
  logic signed [       SUM_W-1:0] newest_term;
  logic signed [       SUM_W-1:0] estimate_sum;
  logic signed [       SUM_W-1:0] estimate_rounded;
  sample_t                        estimate_next;
  logic                           estimate_clipped;

  assign run = sample.aligned;
  assign frame_start = run && sample.slot == '0;

  // Symbol history and its bulk delay
  amq_t1l_ec_history u_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame_start (frame_start),
      .tx_symbol   (sample.tx_symbol),
      .tx_active   (sample.tx_active),
      .delay       (regbus.cfg.ec_delay),
      .delayed_in  (delayed_in),
      .delayed     (delayed),
      .history_full(ctrl.history_full)
  );

  // Symbols filtered by the FFE for the decision-directed gear
  amq_t1l_ec_regressor u_regressor (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .slot          (sample.slot),
      .delayed       (delayed[0:FFE_TAPS-1]),
      .ffe_coef      (equalized.coef),
      .pole_shift    (regbus.cfg.tail_pole_ec),
      .sign_history  (sign_history),
      .tail_regressor(sign_tail)
  );

  // Decide the update of this frame in slot 0 and drop the rest of it on any squash
  assign tap_write_ec = regbus.tap_write && (regbus.tap_index < TAP_INDEX_W'(TAP_EC_BASE + EC_TAPS)
                                             || regbus.tap_index == TAP_INDEX_W'(TAP_EC_TAIL));
  assign squash = ctrl.flush || ctrl.ec_clear || tap_write_ec || regbus.update_stop ||
      sample.frame_error || !run;
  assign adapt_ok = ctrl.adapt_ec && sample.tx_active && regbus.cfg.ec_en && !regbus.cfg.freeze;
  // The decision-directed gear takes a broadcast only while its MSE is below MSE_EC. A preset
  // retry keeps the flag but closes the eye, and errors of wrong decisions would undo the taps.
  assign eye_open = decision.valid && (decision.mse < regbus.cfg.mse_ec);
  assign start_ok = (ctrl.strobe || ctrl.ec_every) && (ctrl.ec_dd ? eye_open : !error_stale);
  assign coef_update = adapt_ok && !squash && (frame_start ? start_ok : update_armed);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_armed <= 1'b0;
    end else begin
      update_armed <= coef_update;
    end
  end

  // The direct gear takes x_c of the previous frame, which has been in flight since it was
  // registered in slot 2, so a squash or freeze from that slot on drops its update too
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_stale <= 1'b1;
    end else if (squash || regbus.cfg.freeze) begin
      error_stale <= 1'b1;
    end else if (sample.slot == slot_t'(2)) begin
      error_stale <= 1'b0;
    end
  end

  // Select the error and its step in slot 0
  assign dd_now = frame_start ? ctrl.ec_dd : gear_dd;

  always_comb begin
    if (!ctrl.ec_dd) begin
      mu = regbus.cfg.mu_ec_direct;
      error_scaled = EC_ACC_W'(sample.x_c) <<< (ACC_FRAC - SAMPLE_FRAC);
    end else begin
      mu = (ctrl.state == ST_TRACK) ? regbus.cfg.mu_ec_track : regbus.cfg.mu_ec_dd;
      error_scaled = EC_ACC_W'(decision.error) <<< (ACC_FRAC - EQ_FRAC);
    end
  end

  // Round half up. A shift past the accumulator width gives 0 like the shift itself, and
  // limiting it keeps the sum inside STEP_W bits.
  assign mu_limited = (mu > shift_t'(EC_ACC_W)) ? shift_t'(EC_ACC_W) : mu;
  assign half_step = (STEP_W'(1) << mu_limited) >> 1;
  assign error_rounded = (STEP_W'(error_scaled) + $signed(half_step)) >>> mu_limited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear_dd   <= 1'b0;
      step_held <= '0;
    end else if (frame_start) begin
      gear_dd   <= ctrl.ec_dd;
      step_held <= error_rounded;
    end
  end

  assign step_now = frame_start ? error_rounded : step_held;

  // Regressors of every lane, tap 8 s + l in slot s
  for (genvar l = 0; l < EC_LANES; l++) begin : g_lane
    // In slot 0 the history has not shifted yet, so tap k reads entry k - 2, not k - 1
    localparam int FIRST_INDEX = (l >= 2) ? l - 2 : 0;

    always_comb begin
      if (l == 0) begin
        filter_symbol[l] = SYM_ZERO;
      end else if (l == 1) begin
        filter_symbol[l] = delayed_in;
      end else begin
        filter_symbol[l] = delayed[FIRST_INDEX];
      end
      update_symbol[l] = dd_now ? sign_history[l+1] : delayed[l];
      for (int s = 1; s < GROUPS; s++) begin
        if (sample.slot == slot_t'(s)) begin
          filter_symbol[l] = delayed[EC_LANES*s+l-1];
          update_symbol[l] = dd_now ? sign_history[EC_LANES*s+l+2] : delayed[EC_LANES*s+l+1];
        end
      end
    end

    amq_t1l_ec_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .run          (run),
        .slot         (sample.slot),
        .filter_symbol(filter_symbol[l]),
        .coef_read    (coef_read[l]),
        .partial      (partial[l]),
        .update       (coef_update),
        .update_symbol(update_symbol[l]),
        .step         (step_now),
        .clipped      (lane_clipped[l]),
        .clear        (ctrl.ec_clear),
        .write        (lane_write && regbus.tap_index[$clog2(EC_LANES)-1:0] == l),
        .write_slot   (regbus.tap_index[$clog2(EC_TAPS)-1-:SLOT_W]),
        .write_value  (regbus.tap_data),
        .coef         (lane_coef[l])
    );

    for (genvar s = 0; s < GROUPS; s++) begin : g_readback
      assign regbus.ec_coef[EC_LANES*s+l] = lane_coef[l][s];
    end
  end

  assign lane_write = regbus.tap_write && regbus.tap_index < TAP_INDEX_W'(TAP_EC_BASE + EC_TAPS);

  // Tail section on the symbols leaving the last tap
  assign tail_advance = run && sample.slot == slot_t'(SLOT_LAST);
  assign tail_update = coef_update && sample.slot == slot_t'(TAIL_SLOT) && regbus.cfg.tail_en;
  assign tail_write = regbus.tap_write && regbus.tap_index == TAP_INDEX_W'(TAP_EC_TAIL);
  assign tail_error = dd_now ? decision.error : EQ_W'(sample.x_c) <<< (EQ_FRAC - SAMPLE_FRAC);
  assign tail_regressor = dd_now ? sign_tail : tail_state_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_state_prev <= '0;
    end else if (tail_advance) begin
      tail_state_prev <= tail_state;
    end
  end

  amq_tail #(
      .OUT_W   (EQ_W),
      .OUT_FRAC(EQ_FRAC)
  ) u_tail (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .advance   (tail_advance),
      .symbol    (delayed[EC_TAPS-1]),
      .pole_shift(regbus.cfg.tail_pole_ec),
      .state     (tail_state),
      .update    (tail_update),
      .error     (tail_error),
      .regressor (tail_regressor),
      .mu        (regbus.cfg.mu_tail_ec),
      .gain_write(ctrl.ec_clear || tail_write),
      .gain_value(ctrl.ec_clear ? '0 : regbus.tap_data),
      .estimate  (tail_estimate),
      .gain      (tail_gain),
      .saturated (tail_saturated)
  );

  // Add the newest tap and the tail to the lane sums in slot 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_coef <= '0;
    end else if (frame_start) begin
      newest_coef <= coef_read[0];
    end
  end

  always_comb begin
    case (delayed_in)
      SYM_POS: newest_term = SUM_W'(newest_coef);
      SYM_NEG: newest_term = -SUM_W'(newest_coef);
      default: newest_term = '0;
    endcase
    estimate_sum = newest_term;
    for (int l = 0; l < EC_LANES; l++) begin
      estimate_sum = estimate_sum + SUM_W'(partial[l]);
    end
    if (regbus.cfg.tail_en) begin
      estimate_sum = estimate_sum + SUM_W'(tail_estimate);
    end
  end

  assign estimate_rounded = (estimate_sum + SUM_W'(2 ** (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;

  amq_sat #(
      .IN_W (SUM_W),
      .OUT_W(SAMPLE_W)
  ) u_estimate_sat (
      .value  (estimate_rounded),
      .result (estimate_next),
      .clipped(estimate_clipped)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      echo.estimate <= '0;
    end else if (frame_start) begin
      echo.estimate <= regbus.cfg.ec_en ? estimate_next : '0;
    end
  end

  // Readback and saturation flags
  assign regbus.ec_tail_gain = tail_gain;
  assign regbus.sat_ec[0] = (|lane_clipped) || (frame_start && regbus.cfg.ec_en && estimate_clipped);
  assign regbus.sat_ec[1] = tail_saturated;

endmodule
