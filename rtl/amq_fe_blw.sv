// Baseline wander estimator

module amq_fe_blw
  import amq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init,
    // sequencer
    input  state_e                     state,
    input  logic                       strobe,
    input  logic                       blw_run,
    // decision broadcast
    input  logic                       symbol_valid,
    input  logic                       symbol_adapt_ok,
    input  symbol_t                    symbol,
    input  eq_t                        error,
    input  level_t                     level,
    // configuration
    input  logic        [ SHIFT_W-1:0] corner_a,
    input  logic        [ SHIFT_W-1:0] corner_b,
    input  logic        [ SHIFT_W-1:0] mu_gain_fast,
    input  logic        [ SHIFT_W-1:0] mu_gain_slow,
    input  logic        [ SHIFT_W-1:0] mu_trim,
    // rounded estimate and status
    output sample_t                    term,
    output logic                       fast,
    output logic                       saturated,
    output logic        [BLW_READ_W-1:0] gain_read,
    output logic        [BLW_READ_W-1:0] trim_read
);

  localparam int GAIN_ALIGN = BLW_GAIN_FRAC - EQ_FRAC;
  localparam int TRIM_ALIGN = BLW_TRIM_FRAC - EQ_FRAC;
  localparam int GAIN_SCALED_W = EQ_W + GAIN_ALIGN + 1;
  localparam int TRIM_SCALED_W = EQ_W + TRIM_ALIGN + 1;
  localparam int GAIN_SUM_W = GAIN_SCALED_W + 1;
  localparam int TRIM_SUM_W = TRIM_SCALED_W + 1;

  // Product operands and the common unit 2^-21 of the estimate
  localparam int GAIN_USED_FRAC = 11;
  localparam int STATE_USED_FRAC = 10;
  localparam int PRODUCT_FRAC = GAIN_USED_FRAC + STATE_USED_FRAC;
  localparam int GAIN_USED_W = BLW_GAIN_W - (BLW_GAIN_FRAC - GAIN_USED_FRAC);
  localparam int STATE_USED_W = BLW_STATE_W - (BLW_STATE_FRAC - STATE_USED_FRAC);
  localparam int PRODUCT_W = GAIN_USED_W + STATE_USED_W;
  localparam int TRIM_USED_W = BLW_TRIM_W - (BLW_TRIM_FRAC - PRODUCT_FRAC);
  localparam int DIFFERENCE_W = PRODUCT_W + 1;
  localparam int TERM_SHIFT = PRODUCT_FRAC - SAMPLE_FRAC;

  localparam logic signed [BLW_GAIN_W-1:0] GAIN_MAX = {1'b0, {(BLW_GAIN_W - 1) {1'b1}}};
  localparam logic signed [BLW_GAIN_W-1:0] GAIN_MIN = {1'b1, {(BLW_GAIN_W - 1) {1'b0}}};
  localparam logic signed [BLW_TRIM_W-1:0] TRIM_MAX = {1'b0, {(BLW_TRIM_W - 1) {1'b1}}};
  localparam logic signed [BLW_TRIM_W-1:0] TRIM_MIN = {1'b1, {(BLW_TRIM_W - 1) {1'b0}}};
  localparam sample_t TERM_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam sample_t TERM_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Follow the level error of the outer decisions
  localparam int BIAS_W = EQ_W + BLW_BIAS_SHIFT + 1;

  logic signed [BIAS_W-1:0] bias;
  logic signed [BIAS_W-1:0] bias_input;
  logic signed [BIAS_W-1:0] bias_next;
  logic signed [EQ_W:0] bias_mean;
  logic bias_move;

  assign bias_move = symbol_valid && symbol_adapt_ok && blw_run && (symbol != SYM_ZERO);
  assign bias_input = symbol[1] ? -BIAS_W'(error) : BIAS_W'(error);
  assign bias_next = bias + bias_input - (bias >>> BLW_BIAS_SHIFT);
  assign bias_mean = (EQ_W + 1)'(bias >>> BLW_BIAS_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n || init) bias <= '0;
    else if (bias_move) bias <= bias_next;
  end

  // Flag a likely wrong decision. Such a decision enters the low-pass as 0,
  // because the wrong decisions under an uncancelled tone would otherwise leave
  // a line near DC in the error, which acquisition takes for a tone in bin 1.
  // The outer decisions are judged after removing the level error, so that a
  // far-end amplitude step keeps its right decisions in the prediction.
  logic signed [EQ_W+1:0] error_centred;
  logic [EQ_W+1:0] centred_magnitude;
  logic [EQ_W-1:0] error_magnitude;
  logic error_large;
  logic decision_doubtful;

  always_comb begin
    case (symbol)
      SYM_POS: error_centred = (EQ_W + 2)'(error) - (EQ_W + 2)'(bias_mean);
      SYM_NEG: error_centred = (EQ_W + 2)'(error) + (EQ_W + 2)'(bias_mean);
      default: error_centred = (EQ_W + 2)'(error);
    endcase
  end

  assign centred_magnitude = error_centred[EQ_W+1] ? -error_centred : error_centred;
  assign decision_doubtful = ({centred_magnitude, 2'b00}) >= (EQ_W + 4)'(level);
  assign error_magnitude = error[EQ_W-1] ? EQ_W'(-error) : EQ_W'(error);
  assign error_large = ({2'b00, error_magnitude} << 2) >= (EQ_W + 2)'(level);

  // Low-pass the decisions at the corner
  logic signed [BLW_STATE_W-1:0] lowpass;
  logic signed [BLW_STATE_W:0] lowpass_target;
  logic signed [BLW_STATE_W:0] lowpass_gap;
  logic signed [BLW_STATE_W:0] lowpass_shifted_a;
  logic signed [BLW_STATE_W:0] lowpass_shifted_b;
  logic signed [BLW_STATE_W:0] lowpass_term_a;
  logic signed [BLW_STATE_W:0] lowpass_term_b;
  logic signed [BLW_STATE_W-1:0] lowpass_next;
  logic lowpass_move;

  assign lowpass_move = symbol_valid && blw_run;
  assign lowpass_target = decision_doubtful ? '0 : (BLW_STATE_W + 1)'(symbol) <<< BLW_STATE_FRAC;
  assign lowpass_gap = lowpass_target - (BLW_STATE_W + 1)'(lowpass);
  assign lowpass_shifted_a = lowpass_gap >>> corner_a;
  assign lowpass_shifted_b = lowpass_gap >>> corner_b;
  assign lowpass_term_a = (corner_a == '0) ? '0 : lowpass_shifted_a;
  assign lowpass_term_b = (corner_b == '0) ? '0 : lowpass_shifted_b;

  // With both shifts at 1 or more the state stays within one LSB of [-1, 1],
  // far inside its range, so the sum needs no saturation.
  assign lowpass_next = BLW_STATE_W'((BLW_STATE_W + 1)'(lowpass) + lowpass_term_a + lowpass_term_b);

  always_ff @(posedge clk) begin
    if (!rst_n || init) lowpass <= '0;
    else if (lowpass_move) lowpass <= lowpass_next;
  end

  // Pick the gear and take the error. The prediction and its gain wait for
  // TRAIN, because a prediction from the wrong decisions of BLIND would feed
  // back on those decisions.
  logic acquisition;
  logic predict;
  logic take;
  logic [SHIFT_W-1:0] gain_shift;

  assign acquisition = (state == ST_BLIND) || (state == ST_TRAIN);
  assign predict = (state == ST_TRAIN) || (state == ST_TRACK);
  assign fast = blw_run && acquisition;
  assign take = symbol_valid && symbol_adapt_ok && blw_run && (fast || strobe);

  // Count the symbols from one strobe to the next
  logic [BLW_GAP_W-1:0] gap;
  logic [BLW_GAP_W-1:0] gap_next;
  logic [SHIFT_W-1:0] gap_log;
  logic [SHIFT_W-1:0] gap_log_next;

  assign gap_next = strobe ? BLW_GAP_W'(1) : ((gap == '1) ? gap : gap + 1'b1);

  always_comb begin
    gap_log_next = '0;
    for (int i = 1; i < BLW_GAP_W; i++) begin
      if (gap_next[i]) gap_log_next = SHIFT_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      gap <= BLW_GAP_W'(1);
      gap_log <= '0;
    end else if (symbol_valid) begin
      gap <= gap_next;
      gap_log <= gap_log_next;
    end
  end

  // Scale the slow gain step by the strobe spacing, rounded down to a power
  // of two, so that the gain loop keeps its bandwidth in symbols.
  logic [SHIFT_W-1:0] slow_shift;

  assign slow_shift = (mu_gain_slow > gap_log) ? mu_gain_slow - gap_log : '0;
  assign gain_shift = fast ? mu_gain_fast : slow_shift;

  // Stage 1: capture the error, the gain shift and the sign of the state
  logic take_q;
  eq_t error_q;
  logic [SHIFT_W-1:0] gain_shift_q;
  logic [SHIFT_W-1:0] trim_shift_q;
  logic lowpass_negative_q;
  logic gain_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n || init) take_q <= 1'b0;
    else take_q <= take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= '0;
      gain_shift_q <= '0;
      trim_shift_q <= '0;
      lowpass_negative_q <= 1'b0;
      gain_hold_q <= 1'b1;
    end else if (take) begin
      error_q <= error;
      gain_shift_q <= gain_shift;
      trim_shift_q <= mu_trim;
      lowpass_negative_q <= lowpass[BLW_STATE_W-1];
      gain_hold_q <= (lowpass == '0) || !predict || error_large;
    end
  end

  // Stage 2: scale and round both steps to nearest, halves up. A floored step
  // would let a large shift walk the trim on the sign of the error alone.
  logic signed [GAIN_SCALED_W-1:0] gain_scaled;
  logic signed [GAIN_SCALED_W-1:0] gain_half;
  logic signed [GAIN_SCALED_W-1:0] gain_step;
  logic signed [TRIM_SCALED_W-1:0] trim_scaled;
  logic signed [TRIM_SCALED_W-1:0] trim_half;
  logic signed [TRIM_SCALED_W-1:0] trim_step;

  assign gain_scaled = GAIN_SCALED_W'(error_q) <<< GAIN_ALIGN;
  assign gain_half = (GAIN_SCALED_W'(1) <<< gain_shift_q) >>> 1;
  assign gain_step = (gain_scaled + gain_half) >>> gain_shift_q;
  assign trim_scaled = TRIM_SCALED_W'(error_q) <<< TRIM_ALIGN;
  assign trim_half = (TRIM_SCALED_W'(1) <<< trim_shift_q) >>> 1;
  assign trim_step = (trim_scaled + trim_half) >>> trim_shift_q;

  // Orient the gain step against the sign of the state
  logic take_qq;
  logic signed [GAIN_SCALED_W-1:0] gain_step_q;
  logic signed [TRIM_SCALED_W-1:0] trim_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n || init) take_qq <= 1'b0;
    else take_qq <= take_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_step_q <= '0;
      trim_step_q <= '0;
    end else if (take_q) begin
      if (gain_hold_q) gain_step_q <= '0;
      else if (lowpass_negative_q) gain_step_q <= gain_step;
      else gain_step_q <= -gain_step;
      trim_step_q <= trim_step;
    end
  end

  // Stage 3: accumulate with saturation, in the FFE engine's write cycle
  logic blw_update;
  logic signed [BLW_GAIN_W-1:0] gain;
  logic signed [BLW_TRIM_W-1:0] trim;
  logic signed [GAIN_SUM_W-1:0] gain_sum;
  logic signed [TRIM_SUM_W-1:0] trim_sum;
  logic gain_high;
  logic gain_low;
  logic trim_high;
  logic trim_low;

  assign blw_update = take_qq;
  assign gain_sum = GAIN_SUM_W'(gain) + GAIN_SUM_W'(gain_step_q);
  assign trim_sum = TRIM_SUM_W'(trim) + TRIM_SUM_W'(trim_step_q);
  assign gain_high = gain_sum > GAIN_SUM_W'(GAIN_MAX);
  assign gain_low = gain_sum < GAIN_SUM_W'(GAIN_MIN);
  assign trim_high = trim_sum > TRIM_SUM_W'(TRIM_MAX);
  assign trim_low = trim_sum < TRIM_SUM_W'(TRIM_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n || init) gain <= BLW_GAIN_INIT;
    else if (blw_update) begin
      if (gain_high) gain <= GAIN_MAX;
      else if (gain_low) gain <= GAIN_MIN;
      else gain <= BLW_GAIN_W'(gain_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) trim <= '0;
    else if (blw_update) begin
      if (trim_high) trim <= TRIM_MAX;
      else if (trim_low) trim <= TRIM_MIN;
      else trim <= BLW_TRIM_W'(trim_sum);
    end
  end

  assign gain_read = gain[BLW_GAIN_W-1-:BLW_READ_W];
  assign trim_read = trim[BLW_TRIM_W-1-:BLW_READ_W];

  // Form the prediction and carry the trim beside it
  logic signed [GAIN_USED_W-1:0] gain_used;
  logic signed [STATE_USED_W-1:0] lowpass_used;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [TRIM_USED_W-1:0] trim_used;

  assign gain_used = predict ? gain[BLW_GAIN_W-1-:GAIN_USED_W] : '0;
  assign lowpass_used = lowpass[BLW_STATE_W-1-:STATE_USED_W];
  assign trim_used = trim[BLW_TRIM_W-1-:TRIM_USED_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product <= '0;
    end else begin
      product <= PRODUCT_W'(gain_used) * PRODUCT_W'(lowpass_used);
    end
  end

  logic signed [TRIM_USED_W-1:0] trim_used_q;

  always_ff @(posedge clk) begin
    if (!rst_n) trim_used_q <= '0;
    else trim_used_q <= trim_used;
  end

  // Round the estimate to the sample LSB and saturate
  logic signed [DIFFERENCE_W-1:0] difference;
  logic signed [DIFFERENCE_W-1:0] rounded;
  logic term_high;
  logic term_low;

  assign difference = DIFFERENCE_W'(trim_used_q) - DIFFERENCE_W'(product);
  assign rounded = (difference + DIFFERENCE_W'(1 << (TERM_SHIFT - 1))) >>> TERM_SHIFT;
  assign term_high = rounded > DIFFERENCE_W'(TERM_MAX);
  assign term_low = rounded < DIFFERENCE_W'(TERM_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n) term <= '0;
    else if (term_high) term <= TERM_MAX;
    else if (term_low) term <= TERM_MIN;
    else term <= SAMPLE_W'(rounded);
  end

  // Flag a clipped write or a clipped estimate
  always_ff @(posedge clk) begin
    if (!rst_n) saturated <= 1'b0;
    else saturated <= (blw_update && (gain_high || gain_low || trim_high || trim_low)) ||
        term_high || term_low;
  end

endmodule
