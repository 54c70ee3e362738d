// Tap pruning policy

module amq_seq_prune
  import amq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // policy control
    input  logic                    enable,
    input  logic                    start,
    // coefficients and MSE
    input  coef_t                   ffe_coef      [FFE_TAPS],
    input  dfe_coef_t               dfe_coef      [DFE_TAPS],
    input  mse_t                    mse,
    // configuration
    input  logic      [ COEF_W-2:0] threshold,
    input  logic      [        3:0] threshold_step,
    input  mse_t                    guard,
    input  logic      [DWELL_W-1:0] window,
    input  logic      [DWELL_W-1:0] backoff,
    input  logic      [       15:0] hold_length,
    // window disturbances
    input  logic                    hold_start,
    input  logic                    cell_pullin,
    input  logic                    agc_step,
    input  logic                    burst,
    // results
    output tap_mask_t               live_mask,
    output logic                    pass
);

  localparam int MAGNITUDE_W = COEF_W;

  typedef enum logic [2:0] {
    PRUNE_WAIT    = 3'd0,
    PRUNE_PASS    = 3'd1,
    PRUNE_CHECK   = 3'd2,
    PRUNE_BACKOFF = 3'd3,
    PRUNE_DONE    = 3'd4
  } prune_state_e;

  prune_state_e               state;
  prune_state_e               state_next;
  tap_mask_t                  pass_mask;
  logic                       check_end;
  logic                       check_fail;
  logic         [ COEF_W-2:0] pass_threshold;
  logic         [ COEF_W-2:0] threshold_drop;
  logic         [    MSE_W:0] mse_limit;
  logic         [DWELL_W-1:0] symbol_count;
  logic         [DWELL_W-1:0] symbol_count_plus;
  logic                       count_enable;
  logic         [       15:0] hold_count;
  logic                       hold_active;

  logic                       comparing;
  tap_mask_t                  small_taps;
  tap_mask_t                  candidates;
  logic                       window_void;
  logic                       window_clean;
  logic                       window_counts;
  logic                       backoff_end;
  logic                       reset_needed;

  // Take magnitudes in FFE LSB, so a DFE tap counts double
  function automatic logic [MAGNITUDE_W-1:0] ffe_magnitude(coef_t value);
    return value[COEF_W-1] ? MAGNITUDE_W'(-value) : MAGNITUDE_W'(value);
  endfunction

  function automatic logic [MAGNITUDE_W-1:0] dfe_magnitude(dfe_coef_t value);
    logic [DFE_W-1:0] magnitude;
    magnitude = value[DFE_W-1] ? DFE_W'(-value) : DFE_W'(value);
    return MAGNITUDE_W'(magnitude) << (COEF_FRAC - DFE_FRAC);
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

  // Classify the symbol for the check window
  assign window_void = cell_pullin || agc_step || hold_start || hold_active;
  assign window_clean = !window_void && !burst;

  // Compare the non-cursor taps in parallel. The comparators see zero outside
  // the pass cycle, so they do not toggle with every coefficient update. A
  // pass waits for a symbol that a check window could count, because the MSE
  // it keeps as a reference must not carry a tone in pull-in or a step.
  assign comparing = enable && (state == PRUNE_PASS) && !window_void;

  always_comb begin
    small_taps = '0;
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (k != FFE_CURSOR) begin
        small_taps[k] = ffe_magnitude(comparing ? ffe_coef[k] : '0) < MAGNITUDE_W'(pass_threshold);
      end
    end
    for (int k = 0; k < DFE_TAPS; k++) begin
      small_taps[TAP_DFE_BASE+k] = dfe_magnitude(comparing ? dfe_coef[k] : '0) <
          MAGNITUDE_W'(pass_threshold);
    end
  end

  assign candidates = comparing ? (small_taps & live_mask) : '0;
  assign pass = comparing && (candidates != '0);

  // Count clean window symbols and back-off symbols, a limit of 0 acts as 1
  assign symbol_count_plus = symbol_count + DWELL_W'(1);
  assign check_end = (state == PRUNE_CHECK) && window_clean && (symbol_count_plus >= window);
  assign check_fail = check_end && ({1'b0, mse} > mse_limit);
  assign backoff_end = (state == PRUNE_BACKOFF) && (symbol_count_plus >= backoff);

  assign threshold_drop = pass_threshold >> threshold_step;

  // Step the policy
  always_comb begin
    state_next = state;
    case (state)
      PRUNE_WAIT: begin
        if (start) state_next = PRUNE_PASS;
      end

      PRUNE_PASS: begin
        if (comparing) state_next = pass ? PRUNE_CHECK : PRUNE_DONE;
      end

      PRUNE_CHECK: begin
        if (check_end) begin
          state_next = (check_fail && (threshold_drop != '0)) ? PRUNE_BACKOFF : PRUNE_DONE;
        end
      end

      PRUNE_BACKOFF: begin
        if (backoff_end) state_next = PRUNE_PASS;
      end

      default: begin
      end
    endcase
  end

  assign window_counts = window_clean || (window_void && (symbol_count != '0));
  assign count_enable = ((state == PRUNE_CHECK) && window_counts) || (state == PRUNE_BACKOFF);

  assign reset_needed = !enable && ((state != PRUNE_WAIT) || (live_mask != '1) ||
                                    (symbol_count != '0));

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
    end else if (enable && count_enable) begin
      symbol_count <= (window_void || check_end || backoff_end) ? '0 : symbol_count_plus;
    end
  end

  // Lower the threshold after a failed check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_threshold <= '0;
    end else if (enable && (state == PRUNE_WAIT) && start) begin
      pass_threshold <= threshold;
    end else if (enable && check_fail) begin
      pass_threshold <= pass_threshold - threshold_drop;
    end
  end

  // Keep the taps of the pass and the MSE that fails its check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_mask <= '0;
      mse_limit <= '0;
    end else if (enable && pass) begin
      pass_mask <= candidates;
      mse_limit <= {1'b0, mse} + {1'b0, guard};
    end
  end

  // Power taps down on a pass and back up on a failed check or outside the policy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_mask <= '1;
    end else if (reset_needed) begin
      live_mask <= '1;
    end else if (enable && pass) begin
      live_mask <= live_mask & ~candidates;
    end else if (enable && check_fail) begin
      live_mask <= live_mask | pass_mask;
    end
  end

endmodule
