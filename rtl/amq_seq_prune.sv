// Tap pruning policy

module amq_seq_prune
  import amq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // policy control
    input  logic                          enable,
    input  logic                          start,
    // coefficients, level and MSE
    input  coef_t                         ffe_coef      [FFE_TAPS],
    input  dfe_coef_t                     dfe_coef      [DFE_TAPS],
    input  level_t                        level,
    input  mse_t                          mse,
    // broadcast symbol
    input  logic                          symbol_valid,
    input  logic                          symbol_adapt_ok,
    // configuration
    input  logic      [PRUNE_SHIFT_W-1:0] start_shift,
    input  logic      [PRUNE_SHIFT_W-1:0] ceiling_shift,
    input  logic      [PRUNE_SHIFT_W-1:0] step_shift,
    input  mse_t                          guard,
    input  logic      [PRUNE_SHIFT_W-1:0] average_shift,
    input  logic      [      DWELL_W-1:0] readapt_length,
    input  logic      [      DWELL_W-1:0] settle_length,
    input  logic      [             15:0] hold_length,
    // pauses
    input  logic                          hold_start,
    input  logic                          cell_pullin,
    input  logic                          agc_step,
    // results
    output tap_mask_t                     live_mask,
    output logic                          pass,
    output logic                          readapt,
    output logic                          done
);

  localparam int MAGNITUDE_W = COEF_W;
  localparam int SUM_W = MSE_W + (2 ** PRUNE_SHIFT_W) - 1;
  localparam int LIMIT_W = SUM_W + 1;

  typedef enum logic [2:0] {
    PRUNE_WAIT      = 3'd0,
    PRUNE_REFERENCE = 3'd1,
    PRUNE_STEP      = 3'd2,
    PRUNE_READAPT   = 3'd3,
    PRUNE_SETTLE    = 3'd4,
    PRUNE_MEASURE   = 3'd5,
    PRUNE_DONE      = 3'd6
  } prune_state_e;

  prune_state_e                   state;
  prune_state_e                   state_next;
  logic                           restoring;
  tap_mask_t                      step_mask;

  logic         [   15:0]         hold_count;
  logic                           hold_active;
  logic                           pause;
  logic                           counted;
  logic                           counting;

  logic         [DWELL_W-1:0]     symbol_count;
  logic         [DWELL_W-1:0]     symbol_count_plus;
  logic         [DWELL_W-1:0]     part_length;
  logic                           part_end;
  logic                           averaging;
  logic         [  SUM_W-1:0]     mse_sum;
  logic         [  SUM_W-1:0]     reference_sum;
  logic         [LIMIT_W-1:0]     mse_limit;

  logic                           comparing;
  logic         [MAGNITUDE_W-1:0] cursor_magnitude;
  logic         [MAGNITUDE_W-1:0] ffe_threshold;
  logic         [MAGNITUDE_W-1:0] dfe_threshold;
  logic         [MAGNITUDE_W-1:0] ffe_ceiling;
  logic         [MAGNITUDE_W-1:0] dfe_ceiling;
  logic         [MAGNITUDE_W-1:0] ffe_raised;
  logic         [MAGNITUDE_W-1:0] dfe_raised;
  logic                           at_ceiling;
  tap_mask_t                      small_taps;
  tap_mask_t                      candidates;

  logic                           check_end;
  logic                           check_fail;
  logic                           reset_needed;
  logic                           policy_start;

  function automatic logic [MAGNITUDE_W-1:0] ffe_magnitude(coef_t value);
    logic [MAGNITUDE_W-1:0] magnitude;
    if (value[COEF_W-1]) magnitude = MAGNITUDE_W'(-value);
    else magnitude = MAGNITUDE_W'(value);
    return magnitude;
  endfunction

  function automatic logic [MAGNITUDE_W-1:0] dfe_magnitude(dfe_coef_t value);
    logic [DFE_W-1:0] magnitude;
    if (value[DFE_W-1]) magnitude = DFE_W'(-value);
    else magnitude = DFE_W'(value);
    return MAGNITUDE_W'(magnitude);
  endfunction

  function automatic logic [MAGNITUDE_W-1:0] smaller(logic [MAGNITUDE_W-1:0] first,
                                                      logic [MAGNITUDE_W-1:0] second);
    logic [MAGNITUDE_W-1:0] least;
    if (first < second) least = first;
    else least = second;
    return least;
  endfunction

  // Follow the timing hold, which starts the cycle after each hold start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (hold_start) begin
      hold_count <= hold_length;
    end else if (hold_active) begin
      hold_count <= hold_count - 16'd1;
    end
  end

  assign hold_active = hold_count != '0;

  // Classify the symbol
  assign pause = cell_pullin || agc_step || hold_start || hold_active;
  assign counted = !pause && symbol_valid && symbol_adapt_ok;

  // Length of the part in progress, a length of 0 acts as 1
  always_comb begin
    case (state)
      PRUNE_READAPT: part_length = readapt_length;
      PRUNE_SETTLE: part_length = settle_length;
      default: part_length = DWELL_W'(1) << average_shift;
    endcase
  end

  assign counting = (state == PRUNE_REFERENCE) || (state == PRUNE_READAPT) ||
      (state == PRUNE_SETTLE) || (state == PRUNE_MEASURE);
  assign symbol_count_plus = symbol_count + DWELL_W'(1);
  assign part_end = counting && counted && (symbol_count_plus >= part_length);
  assign averaging = (state == PRUNE_REFERENCE) || (state == PRUNE_MEASURE);

  // Compare the MSE mean with the reference and the guard, both as sums
  assign mse_limit = LIMIT_W'(reference_sum) + (LIMIT_W'(guard) << average_shift);
  assign check_end = (state == PRUNE_MEASURE) && part_end;
  assign check_fail = check_end && (LIMIT_W'(mse_sum + SUM_W'(mse)) > mse_limit);

  // Compare the non-cursor taps in parallel. The comparators see zero outside
  // the step cycle, so they do not toggle with every coefficient update.
  assign comparing = enable && (state == PRUNE_STEP) && !pause;

  always_comb begin
    small_taps = '0;
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (k != FFE_CURSOR) begin
        small_taps[k] = ffe_magnitude(comparing ? ffe_coef[k] : '0) < ffe_threshold;
      end
    end
    for (int k = 0; k < DFE_TAPS; k++) begin
      small_taps[TAP_DFE_BASE+k] = dfe_magnitude(comparing ? dfe_coef[k] : '0) < dfe_threshold;
    end
  end

  assign candidates = comparing ? (small_taps & live_mask) : '0;
  assign pass = comparing && (candidates != '0);

  // Raise the thresholds by a factor, up to the ceiling
  assign cursor_magnitude = ffe_magnitude(ffe_coef[FFE_CURSOR]);
  assign ffe_ceiling = cursor_magnitude >> ceiling_shift;
  assign dfe_ceiling = MAGNITUDE_W'(level) >> ceiling_shift;
  assign ffe_raised = smaller(ffe_threshold + (ffe_threshold >> step_shift), ffe_ceiling);
  assign dfe_raised = smaller(dfe_threshold + (dfe_threshold >> step_shift), dfe_ceiling);
  assign at_ceiling = ffe_threshold >= ffe_ceiling;

  // Step the policy
  assign policy_start = (state == PRUNE_WAIT) && start;

  always_comb begin
    state_next = state;
    case (state)
      PRUNE_WAIT: begin
        if (start) state_next = PRUNE_REFERENCE;
      end

      PRUNE_REFERENCE: begin
        if (part_end) state_next = PRUNE_STEP;
      end

      PRUNE_STEP: begin
        if (comparing) state_next = pass ? PRUNE_READAPT : PRUNE_DONE;
      end

      PRUNE_READAPT: begin
        if (part_end) state_next = PRUNE_SETTLE;
      end

      PRUNE_SETTLE: begin
        if (pause) state_next = PRUNE_READAPT;
        else if (part_end) state_next = restoring ? PRUNE_DONE : PRUNE_MEASURE;
      end

      PRUNE_MEASURE: begin
        if (pause) state_next = PRUNE_READAPT;
        else if (check_fail) state_next = PRUNE_READAPT;
        else if (check_end) state_next = at_ceiling ? PRUNE_DONE : PRUNE_STEP;
      end

      default: begin
      end
    endcase
  end

  assign reset_needed = !enable && ((state != PRUNE_WAIT) || (live_mask != '1) ||
                                    (symbol_count != '0) || restoring);

  // Hold the policy state and its symbol counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PRUNE_WAIT;
    end else if (reset_needed) begin
      state <= PRUNE_WAIT;
    end else if (enable && (state_next != state)) begin
      state <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_count <= '0;
    end else if (reset_needed) begin
      symbol_count <= '0;
    end else if (enable && counting && (counted || (pause && (symbol_count != '0)))) begin
      symbol_count <= (pause || part_end) ? '0 : symbol_count_plus;
    end
  end

  // Sum the MSE over the reference and measure parts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mse_sum <= '0;
    end else if (reset_needed || (enable && averaging && (pause || part_end))) begin
      mse_sum <= '0;
    end else if (enable && averaging && counted) begin
      mse_sum <= mse_sum + SUM_W'(mse);
    end
  end

  // Keep the lowest passing mean as the reference
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_sum <= '0;
    end else if (enable && (state == PRUNE_REFERENCE) && part_end) begin
      reference_sum <= mse_sum + SUM_W'(mse);
    end else if (enable && check_end && !check_fail &&
                 ((mse_sum + SUM_W'(mse)) < reference_sum)) begin
      reference_sum <= mse_sum + SUM_W'(mse);
    end
  end

  // Take the first thresholds at the start and raise them after each passing step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ffe_threshold <= '0;
      dfe_threshold <= '0;
    end else if (enable && policy_start) begin
      ffe_threshold <= cursor_magnitude >> start_shift;
      dfe_threshold <= MAGNITUDE_W'(level) >> start_shift;
    end else if (enable && check_end && !check_fail) begin
      ffe_threshold <= ffe_raised;
      dfe_threshold <= dfe_raised;
    end
  end

  // Keep the taps of the step until its check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_mask <= '0;
    end else if (enable && pass) begin
      step_mask <= candidates;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restoring <= 1'b0;
    end else if (reset_needed) begin
      restoring <= 1'b0;
    end else if (enable && check_fail) begin
      restoring <= 1'b1;
    end
  end

  // Power taps down on a step and back up on a failed check or outside the policy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_mask <= '1;
    end else if (reset_needed) begin
      live_mask <= '1;
    end else if (enable && pass) begin
      live_mask <= live_mask & ~candidates;
    end else if (enable && check_fail) begin
      live_mask <= live_mask | step_mask;
    end
  end

  assign readapt = enable && (state == PRUNE_READAPT);
  assign done = state == PRUNE_DONE;

endmodule
