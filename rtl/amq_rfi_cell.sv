// Tone cell

module amq_rfi_cell
  import amq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // The cell reads only the tone fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      free_all,
    input  logic                      hold,
    input  logic                      blind,
    input  logic                      preset_load,
    input  logic                      handover,
    input  freq_t                     handover_freq,
    input  logic                      duplicate,
    input  logic                      pair_near,
    input  logic                      pair_merged,
    input  logic                      pair_coast,
    input  logic                      pair_shared,
    input  eq_t                       canceller_out,
    input  eq_t                       slicer_error,
    input  level_t                    level,
    input  logic                      adapt_ok,
    input  logic                      run_active,
    output eq_t                       estimate,
    output freq_t                     freq_word,
    output weight_t                   weight_re,
    output weight_t                   weight_im,
    output logic        [POWER_W-1:0] power,
    output logic                      busy,
    output logic                      pullin,
    output logic                      freezing,
    output logic                      track,
    output logic                      lock,
    output logic                      acquired,
    output logic                      lost,
    output logic                      clip,
    output logic signed [SLOPE_W-1:0] slope_rate,
    output logic                      slope_valid
);

  typedef enum logic [1:0] {
    CELL_FREE   = 2'd0,
    CELL_WAIT   = 2'd1,
    CELL_PULLIN = 2'd2,
    CELL_TRACK  = 2'd3
  } cell_state_e;

  // Pipeline alignment against the FFE output and the broadcast
  localparam int FFE_OUT_LAT = FE_LAT + FFE_CURSOR + FFE_LAT;
  localparam int SINE_STAGES = 2;
  localparam int ESTIMATE_STAGES = SINE_STAGES + 2;
  localparam int REGRESSOR_DELAY = BCAST_LAT - FFE_OUT_LAT + ESTIMATE_STAGES - SINE_STAGES;

  // Number formats
  localparam int PHASE_W = 32;
  localparam int SINE_PHASE_W = 16;
  localparam int SINE_FRAC = SINE_W - 1;
  localparam int PRODUCT_FULL_W = WEIGHT_W + SINE_W;
  localparam int PRODUCT_FRAC = 14;
  localparam int PRODUCT_W = 4 + PRODUCT_FRAC;
  localparam int ESTIMATE_SUM_W = PRODUCT_W + 1;
  localparam int ESTIMATE_ROUND_W = ESTIMATE_SUM_W - (PRODUCT_FRAC - EQ_FRAC);
  localparam int GRADIENT_FULL_W = EQ_W + SINE_W;
  localparam int GRADIENT_FRAC = 14;
  localparam int GRADIENT_W = 4 + GRADIENT_FRAC;
  localparam int GRADIENT_DROP = EQ_FRAC + SINE_FRAC - GRADIENT_FRAC;
  localparam int WEIGHT_EXT = 12;
  localparam int ACC_W = WEIGHT_W + WEIGHT_EXT;
  localparam int ACC_FRAC = WEIGHT_FRAC + WEIGHT_EXT;
  localparam int RAW_PRODUCT_W = WEIGHT_W + GRADIENT_W;
  localparam int RAW_W = RAW_PRODUCT_W + 1;
  localparam int RAW_FRAC = WEIGHT_FRAC + GRADIENT_FRAC;
  localparam int DETECTOR_W = 29;
  localparam int DETECTOR_FRAC = 20;
  localparam int POWER_FRAC = 12;
  localparam int SQUARE_W = 2 * WEIGHT_W;
  localparam int POWER_SUM_W = SQUARE_W + 1;
  localparam int POWER_DROP = 2 * WEIGHT_FRAC - POWER_FRAC;
  localparam int POWER_INDEX_W = $clog2(POWER_W);

  // The detector is divided by the power of two just below |w|^2, floored at
  // 2^-8, so the loop gains hold for every tone level without a divider.
  localparam int NORM_FLOOR = 4;
  localparam int NORM_LEFT = DETECTOR_FRAC + POWER_FRAC - RAW_FRAC - NORM_FLOOR;
  localparam int NORM_W = RAW_W + NORM_LEFT;

  // Pull-in settles once the word moves less than 1/64 bin in 512 symbols
  localparam int SETTLE_WINDOW_W = 9;
  localparam freq_t SETTLE_DIST = freq_t'(1) << (ACQ_FREQ_SHIFT - 6);
  localparam freq_t STRAY_DIST = freq_t'(1) << ACQ_FREQ_SHIFT;
  localparam freq_t LOW_EDGE = freq_t'(1) << (ACQ_FREQ_SHIFT - 2);

  // Faint count of a pull-in, as wide as the release dwell
  localparam int FAINT_W = 16;

  // A pull-in counts faint symbols from its 512th symbol after the handover or a pause
  localparam int AGE_W = 9;

  localparam eq_t EQ_MAX = {1'b0, {(EQ_W - 1) {1'b1}}};
  localparam eq_t EQ_MIN = {1'b1, {(EQ_W - 1) {1'b0}}};
  localparam logic signed [DETECTOR_W-1:0] DETECTOR_MAX = {1'b0, {(DETECTOR_W - 1) {1'b1}}};
  localparam logic signed [DETECTOR_W-1:0] DETECTOR_MIN = {1'b1, {(DETECTOR_W - 1) {1'b0}}};

  cell_state_e                        state;
  cell_state_e                        state_next;
  logic                               running;
  logic                               tracking;
  logic                               flush;
  logic                               start_pullin;
  logic                               take_handover;
  logic                               crossing;
  logic                               coasting;
  logic        [         SHIFT_W-1:0] kp_shift;
  logic        [         SHIFT_W-1:0] ki_shift;

  logic        [    SINE_PHASE_W-1:0] phase;
  logic signed [          SINE_W-1:0] cosine;
  logic signed [          SINE_W-1:0] sine;
  logic        [     SINE_STAGES-1:0] sine_valid;
  logic                               nco_clip;

  logic signed [  PRODUCT_FULL_W-1:0] product_re_full;
  logic signed [  PRODUCT_FULL_W-1:0] product_im_full;
  logic signed [       PRODUCT_W-1:0] product_re;
  logic signed [       PRODUCT_W-1:0] product_im;
  logic                               product_valid;
  logic signed [  ESTIMATE_SUM_W-1:0] estimate_sum;
  logic signed [ESTIMATE_ROUND_W-1:0] estimate_round;
  logic                               estimate_high;
  logic                               estimate_low;
  logic                               estimate_enable;
  eq_t                                estimate_value;

  logic signed [          SINE_W-1:0] regressor_cos      [REGRESSOR_DELAY];
  logic signed [          SINE_W-1:0] regressor_sin      [REGRESSOR_DELAY];
  logic        [ REGRESSOR_DELAY-1:0] regressor_valid;

  eq_t                                error_source;
  logic                               from_error;
  logic                               tone_seen;
  logic                               turning;
  logic signed [            EQ_W+1:0] error_wide;
  logic signed [            EQ_W+1:0] safe_limit;
  logic                               decision_safe;
  logic                               gradient_take;
  logic signed [ GRADIENT_FULL_W-1:0] gradient_re_full;
  logic signed [ GRADIENT_FULL_W-1:0] gradient_im_full;
  logic signed [      GRADIENT_W-1:0] gradient_re;
  logic signed [      GRADIENT_W-1:0] gradient_im;
  logic                               gradient_valid;
  logic                               gradient_track;

  logic signed [           ACC_W-1:0] acc_re;
  logic signed [           ACC_W-1:0] acc_im;
  logic        [         SHIFT_W-1:0] weight_shift;
  logic signed [           ACC_W-1:0] acc_re_next;
  logic signed [           ACC_W-1:0] acc_im_next;
  logic                               acc_re_clip;
  logic                               acc_im_clip;

  logic signed [   RAW_PRODUCT_W-1:0] raw_re_term;
  logic signed [   RAW_PRODUCT_W-1:0] raw_im_term;
  logic signed [           RAW_W-1:0] detector_raw;
  logic                               detector_raw_valid;
  logic                               detector_raw_track;
  logic        [         POWER_W-1:0] detector_power;
  logic        [   POWER_INDEX_W-1:0] detector_exponent;
  logic        [   POWER_INDEX_W-1:0] norm_exponent;
  logic signed [          NORM_W-1:0] detector_norm;
  logic                               detector_norm_high;
  logic                               detector_norm_low;
  logic signed [      DETECTOR_W-1:0] detector;
  logic                               detector_valid;
  logic                               detector_track;

  logic signed [        SQUARE_W-1:0] square_re;
  logic signed [        SQUARE_W-1:0] square_im;
  logic        [     POWER_SUM_W-1:0] power_sum;
  logic        [         POWER_W-1:0] power_value;
  logic                               power_high;
  logic                               power_enable;
  logic                               power_track;
  logic        [         POWER_W-1:0] power_next;

  logic        [         DWELL_W-1:0] dwell_count;
  logic        [         DWELL_W-1:0] dwell_count_next;
  logic                               dwell_enable;
  logic                               faint;
  logic                               paused;
  logic                               pullin_expired;
  logic        [         FAINT_W-1:0] faint_count;
  logic                               faint_enable;
  logic                               empty;
  logic        [           AGE_W-1:0] pullin_age;
  logic                               mature;
  freq_t                              origin_freq;
  freq_t                              origin_distance;
  logic                               strayed;
  logic                               too_low;
  logic                               released;
  logic                               settle_boundary;
  logic                               settled;
  freq_t                              window_freq;
  logic                               window_broken;
  freq_t                              freq_distance;

  logic                               detected;
  // The retention flag is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               held;
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the leading power of two of |w|^2, at least the normalization floor
  function automatic logic [POWER_INDEX_W-1:0] leading_exponent(input logic [POWER_W-1:0] value);
    logic [POWER_INDEX_W-1:0] exponent;
    exponent = POWER_INDEX_W'(NORM_FLOOR);
    for (int k = NORM_FLOOR + 1; k < POWER_W; k++) begin
      if (value[k]) exponent = POWER_INDEX_W'(k);
    end
    return exponent;
  endfunction

  // Cell state
  assign take_handover = handover && !free_all;
  assign faint = (power < cfg.rfi_rel_thr) && !(pair_shared && tracking);
  assign detected = power >= cfg.rfi_det_thr;
  assign pullin_expired = (DWELL_W + 1)'(dwell_count) + 1'b1 >= (DWELL_W + 1)'(cfg.rfi_pullin_timeout);
  assign released = faint && (DWELL_W + 1)'(dwell_count) + 1'b1 >= (DWELL_W + 1)'(cfg.rfi_rel_dwell);
  assign empty = faint && mature && !paused &&
      (FAINT_W + 1)'(faint_count) + 1'b1 >= (FAINT_W + 1)'(cfg.rfi_rel_dwell);

  always_comb begin
    state_next   = state;
    flush        = 1'b0;
    start_pullin = 1'b0;
    case (state)
      CELL_FREE: begin
        if (take_handover) begin
          state_next   = hold ? CELL_WAIT : CELL_PULLIN;
          start_pullin = !hold;
        end
      end
      CELL_WAIT: begin
        if (free_all) begin
          state_next = CELL_FREE;
        end else if (!hold) begin
          state_next   = CELL_PULLIN;
          start_pullin = 1'b1;
        end
      end
      CELL_PULLIN: begin
        if (free_all || pullin_expired || strayed || too_low || duplicate || empty) begin
          state_next = CELL_FREE;
          flush      = 1'b1;
        end else if (hold) begin
          state_next = CELL_WAIT;
          flush      = 1'b1;
        end else if (preset_load) begin
          flush        = 1'b1;
          start_pullin = 1'b1;
        end else if (settled && detected) begin
          state_next = CELL_TRACK;
        end
      end
      default: begin
        if (free_all || released || too_low || duplicate) begin
          state_next = CELL_FREE;
          flush      = 1'b1;
        end else if (hold) begin
          state_next = CELL_WAIT;
          flush      = 1'b1;
        end else if (preset_load) begin
          state_next   = CELL_PULLIN;
          flush        = 1'b1;
          start_pullin = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state <= CELL_FREE;
    else state <= state_next;
  end

  assign running  = (state == CELL_PULLIN) || (state == CELL_TRACK);
  assign tracking = state == CELL_TRACK;

  // A pull-in waits with a zero weight while the front end flags a long run,
  // so the DC of the run is never taken for a tone. Its timeout keeps
  // counting, so a run flag that never clears cannot hold the cell.
  assign paused   = (state == CELL_PULLIN) && run_active;

  // A tracking cell near the other one narrows its PLL and turns its
  // frequency by the drift it learned, so the other tone's beat cannot pull it.
  // As close as duplicates, one weight follows both tones and the tracking
  // gear returns, so a cell on the other cell's tone joins it, unless the
  // two coast.
  assign crossing = pair_near && !pair_merged && tracking && !flush;

  // Cells that pass through each other coast on their measured slopes with
  // the PLL held, because closer than a quarter of the crossing distance the
  // narrow PLL reads the other tone's beat and the words merge. Within four
  // duplicate distances the weights share both tones and either may fall
  // below the release threshold for a while, so the release count holds.
  assign coasting = pair_coast && tracking && !flush;

  always_comb begin
    if (detector_track) begin
      kp_shift = cfg.pll_kp_track;
      ki_shift = cfg.pll_ki_track;
    end else begin
      kp_shift = cfg.pll_kp_pullin;
      ki_shift = cfg.pll_ki_pullin;
    end
  end

  // Oscillator and loop filter
  amq_rfi_nco #(
      .PHASE_W      (PHASE_W),
      .PHASE_OUT_W  (SINE_PHASE_W),
      .DETECTOR_W   (DETECTOR_W),
      .DETECTOR_FRAC(DETECTOR_FRAC)
  ) u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (running),
      .load          (state == CELL_FREE && take_handover),
      .load_freq     (handover_freq),
      .correct       (detector_valid && running && !flush && !paused && !coasting),
      .detector      (detector),
      .kp_shift      (kp_shift),
      .ki_shift      (ki_shift),
      .kp_shift_cross(cfg.pll_kp_cross),
      .ki_shift_cross(cfg.pll_ki_cross),
      .learn         (detector_track && tracking && (crossing || !pair_near)),
      .crossing      (crossing),
      .coast         (coasting),
      .measure       (tracking && !flush),
      .drift_shift   (cfg.rfi_drift_shift),
      .phase_out     (phase),
      .freq_word     (freq_word),
      .slope_rate    (slope_rate),
      .slope_valid   (slope_valid),
      .clip          (nco_clip)
  );

  // Cosine and sine, two stages ahead of the estimate
  amq_rfi_sine #(
      .PHASE_W(SINE_PHASE_W)
  ) u_sine (
      .clk   (clk),
      .enable(running),
      .phase (phase),
      .cosine(cosine),
      .sine  (sine)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) sine_valid <= '0;
    else if (flush && state_next != CELL_PULLIN) sine_valid <= '0;
    else if (running) sine_valid <= {sine_valid[SINE_STAGES-2:0], 1'b1};
  end

  // Estimate Re{w exp(j phi)}, a pipeline of two stages behind the sine
  assign product_re_full = weight_re * cosine;
  assign product_im_full = weight_im * sine;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_re    <= '0;
      product_im    <= '0;
      product_valid <= 1'b0;
    end else if (flush) begin
      product_re    <= '0;
      product_im    <= '0;
      product_valid <= 1'b0;
    end else if (running) begin
      product_valid <= sine_valid[SINE_STAGES-1];
      if (sine_valid[SINE_STAGES-1]) begin
        product_re <= PRODUCT_W'((product_re_full + (PRODUCT_FULL_W'(1) <<< (WEIGHT_FRAC + SINE_FRAC -
            PRODUCT_FRAC - 1))) >>> (WEIGHT_FRAC + SINE_FRAC - PRODUCT_FRAC));
        product_im <= PRODUCT_W'((product_im_full + (PRODUCT_FULL_W'(1) <<< (WEIGHT_FRAC + SINE_FRAC -
            PRODUCT_FRAC - 1))) >>> (WEIGHT_FRAC + SINE_FRAC - PRODUCT_FRAC));
      end
    end
  end

  assign estimate_sum = ESTIMATE_SUM_W'(product_re) - ESTIMATE_SUM_W'(product_im);
  assign estimate_round = ESTIMATE_ROUND_W'((estimate_sum + (ESTIMATE_SUM_W'(1) <<< (PRODUCT_FRAC -
      EQ_FRAC - 1))) >>> (PRODUCT_FRAC - EQ_FRAC));
  assign estimate_high = estimate_round > ESTIMATE_ROUND_W'(EQ_MAX);
  assign estimate_low = estimate_round < ESTIMATE_ROUND_W'(EQ_MIN);

  always_comb begin
    if (estimate_high) estimate_value = EQ_MAX;
    else if (estimate_low) estimate_value = EQ_MIN;
    else estimate_value = estimate_round[EQ_W-1:0];
  end

  assign estimate_enable = running && product_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) estimate <= '0;
    else if (flush) estimate <= '0;
    else if (estimate_enable) estimate <= estimate_value;
  end

  // Hold the cosine and sine until the error of the same symbol arrives
  always_ff @(posedge clk) begin
    if (!rst_n) regressor_valid <= '0;
    else if (flush && state_next != CELL_PULLIN) regressor_valid <= '0;
    else if (running)
      regressor_valid <= {regressor_valid[REGRESSOR_DELAY-2:0], sine_valid[SINE_STAGES-1]};
  end

  always_ff @(posedge clk) begin
    if (running) begin
      regressor_cos[0] <= cosine;
      regressor_sin[0] <= sine;
      for (int k = 1; k < REGRESSOR_DELAY; k++) begin
        regressor_cos[k] <= regressor_cos[k-1];
        regressor_sin[k] <= regressor_sin[k-1];
      end
    end
  end

  // Gradient err(n) exp(-j phi(n)). The tracking gear takes e(n), and v(n) where
  // |e| reaches a quarter level, because the decision may then be wrong and e
  // folds. This keeps a locked cell on its tone while a second tone is still
  // uncancelled. A pull-in outside BLIND does the same until |w|^2 first
  // reaches the detection threshold, and takes v(n) from there on, which stays
  // unbiased however many decisions the tones make wrong and holds none of the
  // products that wrong decisions fold into e(n).
  assign error_wide = (EQ_W + 2)'(slicer_error);
  assign safe_limit = $signed((EQ_W + 2)'(level >> 2));
  assign decision_safe = (error_wide < safe_limit) && (error_wide > -safe_limit);
  assign from_error = tracking || (!blind && !tone_seen);
  assign turning = (state == CELL_PULLIN) && !blind && !tone_seen && detected;

  always_ff @(posedge clk) begin
    if (!rst_n) tone_seen <= 1'b0;
    else if (start_pullin || flush) tone_seen <= 1'b0;
    else if (turning) tone_seen <= 1'b1;
  end
  assign error_source = (from_error && decision_safe) ? slicer_error : canceller_out;
  assign gradient_take = running && !flush && !paused && adapt_ok &&
      regressor_valid[REGRESSOR_DELAY-1];
  assign gradient_re_full = error_source * regressor_cos[REGRESSOR_DELAY-1];
  assign gradient_im_full = -(error_source * regressor_sin[REGRESSOR_DELAY-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) gradient_valid <= 1'b0;
    else if (running || gradient_valid) gradient_valid <= gradient_take;
  end

  always_ff @(posedge clk) begin
    if (gradient_take) begin
      gradient_re <= GRADIENT_W'((gradient_re_full + (GRADIENT_FULL_W'(1) <<< (GRADIENT_DROP - 1))) >>>
                                 GRADIENT_DROP);
      gradient_im <= GRADIENT_W'((gradient_im_full + (GRADIENT_FULL_W'(1) <<< (GRADIENT_DROP - 1))) >>>
                                 GRADIENT_DROP);
      gradient_track <= tracking;
    end
  end

  // Leaky weight update
  assign weight_shift = gradient_track ? cfg.mu_w_track : cfg.mu_w_pullin;

  amq_rfi_weight #(
      .ACC_W     (ACC_W),
      .GRADIENT_W(GRADIENT_W),
      .ALIGN     (ACC_FRAC - GRADIENT_FRAC)
  ) u_weight_re (
      .acc       (acc_re),
      .gradient  (gradient_re),
      .step_shift(weight_shift),
      .leak_shift(cfg.rfi_leak),
      .acc_next  (acc_re_next),
      .clip      (acc_re_clip)
  );

  amq_rfi_weight #(
      .ACC_W     (ACC_W),
      .GRADIENT_W(GRADIENT_W),
      .ALIGN     (ACC_FRAC - GRADIENT_FRAC)
  ) u_weight_im (
      .acc       (acc_im),
      .gradient  (gradient_im),
      .step_shift(weight_shift),
      .leak_shift(cfg.rfi_leak),
      .acc_next  (acc_im_next),
      .clip      (acc_im_clip)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_re <= '0;
      acc_im <= '0;
    end else if (flush || paused) begin
      acc_re <= '0;
      acc_im <= '0;
    end else if (gradient_valid && running) begin
      acc_re <= acc_re_next;
      acc_im <= acc_im_next;
    end
  end

  assign weight_re   = acc_re[ACC_W-1-:WEIGHT_W];
  assign weight_im   = acc_im[ACC_W-1-:WEIGHT_W];

  // Phase detector Im{g w*}, the error against the quadrature replica
  assign raw_re_term = weight_re * gradient_im;
  assign raw_im_term = weight_im * gradient_re;

  // Drop a detector still in these two stages when a pause or flush clears the
  // weight, so that it neither steers the PLL nor enters the lock average
  always_ff @(posedge clk) begin
    if (!rst_n) detector_raw_valid <= 1'b0;
    else if (flush || paused) detector_raw_valid <= 1'b0;
    else if (running || detector_raw_valid) detector_raw_valid <= gradient_valid && running;
  end

  always_ff @(posedge clk) begin
    if (gradient_valid && running) begin
      detector_raw <= RAW_W'(raw_re_term) - RAW_W'(raw_im_term);
      detector_power <= power_value;
      detector_raw_track <= gradient_track;
    end
  end

  // Normalize by the leading power of two of |w|^2 taken with the product
  assign detector_exponent = leading_exponent(detector_power);

  assign detector_norm = (NORM_W'(detector_raw) <<< NORM_LEFT) >>>
      (detector_exponent - POWER_INDEX_W'(NORM_FLOOR));
  assign detector_norm_high = detector_norm > NORM_W'(DETECTOR_MAX);
  assign detector_norm_low = detector_norm < NORM_W'(DETECTOR_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n) detector_valid <= 1'b0;
    else if (flush || paused) detector_valid <= 1'b0;
    else if (running || detector_valid) detector_valid <= detector_raw_valid && running;
  end

  always_ff @(posedge clk) begin
    if (detector_raw_valid && running) begin
      if (detector_norm_high) detector <= DETECTOR_MAX;
      else if (detector_norm_low) detector <= DETECTOR_MIN;
      else detector <= detector_norm[DETECTOR_W-1:0];
      detector_track <= detector_raw_track;
    end
  end

  // Weight power |w|^2, U4.12
  assign square_re   = weight_re * weight_re;
  assign square_im   = weight_im * weight_im;
  assign power_sum   = POWER_SUM_W'(unsigned'(square_re)) + POWER_SUM_W'(unsigned'(square_im));
  assign power_high  = (power_sum >> POWER_DROP) > POWER_SUM_W'({POWER_W{1'b1}});
  assign power_value = power_high ? {POWER_W{1'b1}} : POWER_W'(power_sum >> POWER_DROP);

  always_ff @(posedge clk) begin
    if (!rst_n) power_enable <= 1'b0;
    else power_enable <= gradient_valid && running && !flush;
  end

  always_ff @(posedge clk) begin
    if (gradient_valid && running) power_track <= gradient_track;
  end

  always_comb begin
    if (flush || paused) power_next = '0;
    else if (power_enable) power_next = power_value;
    else power_next = power;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) power <= '0;
    else if (flush || paused || power_enable) power <= power_next;
  end

  // Leading power of two of the held |w|^2, for the phase test of the lock
  assign norm_exponent = leading_exponent(power);

  // A pull-in that strays a bin from the word it was handed follows noise,
  // because the scan's word is within half a bin of a real tone
  always_ff @(posedge clk) begin
    if (state == CELL_FREE && take_handover) origin_freq <= handover_freq;
  end

  assign origin_distance = (freq_word >= origin_freq) ? freq_word - origin_freq :
      origin_freq - freq_word;
  assign strayed = origin_distance > STRAY_DIST;

  // The band below a quarter bin belongs to offset removal and the BLW loop,
  // whose residual wander would otherwise hold a cell there
  assign too_low = freq_word < LOW_EDGE;

  // Settle test in pull-in, release and timeout counts
  assign settle_boundary = (state == CELL_PULLIN) && !paused && (&dwell_count[SETTLE_WINDOW_W-1:0]);
  assign freq_distance = (freq_word >= window_freq) ? freq_word - window_freq : window_freq - freq_word;

  // A window that a run or the turn to v(n) has cut short only restarts the
  // comparison, so that the word and |w|^2 that end the pull-in rest on v(n)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled       <= 1'b0;
      window_freq   <= '0;
      window_broken <= 1'b0;
    end else if (start_pullin) begin
      settled       <= 1'b0;
      window_freq   <= (state == CELL_FREE) ? handover_freq : freq_word;
      window_broken <= 1'b0;
    end else if (paused || turning) begin
      settled       <= 1'b0;
      window_broken <= 1'b1;
    end else if (settle_boundary) begin
      settled       <= !window_broken && (freq_distance <= SETTLE_DIST);
      window_freq   <= freq_word;
      window_broken <= 1'b0;
    end
  end

  always_comb begin
    dwell_count_next = dwell_count;
    dwell_enable     = 1'b0;
    if (start_pullin || (state == CELL_PULLIN && state_next == CELL_TRACK)) begin
      dwell_count_next = '0;
      dwell_enable     = 1'b1;
    end else if (state == CELL_PULLIN) begin
      dwell_count_next = dwell_count + DWELL_W'(!(&dwell_count));
      dwell_enable     = 1'b1;
    end else if (state == CELL_TRACK && (faint || dwell_count != '0)) begin
      dwell_count_next = faint ? dwell_count + DWELL_W'(!(&dwell_count)) : '0;
      dwell_enable     = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) dwell_count <= '0;
    else if (dwell_enable) dwell_count <= dwell_count_next;
  end

  // Age the pull-in from its start or the end of a pause
  assign mature = &pullin_age;

  always_ff @(posedge clk) begin
    if (!rst_n) pullin_age <= '0;
    else if (start_pullin || paused) pullin_age <= '0;
    else if (state == CELL_PULLIN && !mature) pullin_age <= pullin_age + 1'b1;
  end

  // Count faint symbols of a mature pull-in, restarted by a pause
  assign faint_enable = (state == CELL_PULLIN) || (faint_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) faint_count <= '0;
    else if (faint_enable) begin
      if (state != CELL_PULLIN || start_pullin || paused || !faint) faint_count <= '0;
      else if (mature) faint_count <= faint_count + FAINT_W'(!(&faint_count));
    end
  end

  // Lock evidence from the tracking gear
  amq_rfi_lock #(
      .DETECTOR_W   (DETECTOR_W),
      .DETECTOR_FRAC(DETECTOR_FRAC),
      .POWER_INDEX_W(POWER_INDEX_W)
  ) u_lock (
      .clk          (clk),
      .rst_n        (rst_n),
      .det_thr      (cfg.rfi_det_thr),
      .phase_thr    (cfg.rfi_phase_thr),
      .confirm      (cfg.rfi_confirm),
      .start_pullin (start_pullin),
      .tracking     (tracking),
      .stay_track   (state_next == CELL_TRACK),
      .run_active   (run_active),
      .detector_take(detector_valid && running),
      .detector     (detector),
      .norm_exponent(norm_exponent),
      .power        (power),
      .power_next   (power_next),
      .track_update (power_enable && power_track && !flush),
      .held         (held),
      .lock         (lock),
      .acquired     (acquired),
      .lost         (lost)
  );

  // Status
  assign busy = state != CELL_FREE;
  assign pullin = state == CELL_PULLIN;
  assign freezing = pullin && (dwell_count < cfg.rfi_freeze);
  assign track = tracking;
  assign clip = (estimate_enable && !flush && (estimate_high || estimate_low)) ||
      (gradient_valid && running && !flush && (acc_re_clip || acc_im_clip)) ||
      (power_enable && power_high) || (detector_raw_valid && running &&
      (detector_norm_high || detector_norm_low)) || nco_clip;

endmodule
