// Baseline wander estimator

module amq_fe_blw
  import amq_pkg::*;
#(
    localparam int BLW_FRAC = 28,  // s0.28 in full-scale units
    localparam int BLW_W    = BLW_FRAC + 1,
    localparam int TERM_W   = SAMPLE_W  // s2.9, the estimate rounded to the sample LSB
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      init,
    // sequencer
    input  state_e                    state,
    input  logic                      strobe,
    input  logic                      blw_run,
    input  logic                      run_active,
    // decision broadcast
    input  logic                      symbol_valid,
    input  logic                      symbol_adapt_ok,
    input  eq_t                       error,
    // configuration
    input  logic        [SHIFT_W-1:0] mu_fast,
    input  logic        [SHIFT_W-1:0] mu_slow,
    // rounded estimate and status
    output logic signed [ TERM_W-1:0] term,
    output logic                      fast,
    output logic                      saturated
);

  localparam int ALIGN = BLW_FRAC - EQ_FRAC;
  localparam int SCALED_W = EQ_W + ALIGN + 1;
  localparam int SUM_W = SCALED_W + 1;
  localparam int TERM_SHIFT = BLW_FRAC - SAMPLE_FRAC;

  localparam logic signed [BLW_W-1:0] BLW_MAX = {1'b0, {(BLW_W - 1) {1'b1}}};
  localparam logic signed [BLW_W-1:0] BLW_MIN = {1'b1, {(BLW_W - 1) {1'b0}}};

  // Pick the gear
  logic acquisition;
  logic used;
  logic update;
  logic [SHIFT_W-1:0] shift;

  assign acquisition = (state == ST_BLIND) || (state == ST_TRAIN);
  assign fast = blw_run && (acquisition || run_active);
  assign used = symbol_valid && symbol_adapt_ok && blw_run;
  assign update = used && (fast || strobe);
  assign shift = fast ? mu_fast : mu_slow;

  // Scale the error, isolated while no update is taken
  logic signed [EQ_W-1:0] error_used;
  logic signed [SCALED_W-1:0] error_scaled;
  logic signed [SCALED_W-1:0] half_step;
  logic signed [SCALED_W-1:0] step;

  assign error_used = update ? error : '0;
  assign error_scaled = SCALED_W'(error_used) <<< ALIGN;

  // Round the step to nearest. A floored step would let a large shift walk
  // the estimate on the sign of the error alone.
  assign half_step = (SCALED_W'(1) <<< shift) >>> 1;
  assign step = (error_scaled + half_step) >>> shift;

  // Accumulate with saturation
  logic signed [BLW_W-1:0] estimate;
  logic signed [SUM_W-1:0] sum;
  logic sum_high;
  logic sum_low;

  assign sum = SUM_W'(estimate) + SUM_W'(step);
  assign sum_high = sum > SUM_W'(BLW_MAX);
  assign sum_low = sum < SUM_W'(BLW_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      estimate <= '0;
    end else if (update) begin
      if (sum_high) estimate <= BLW_MAX;
      else if (sum_low) estimate <= BLW_MIN;
      else estimate <= BLW_W'(sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) saturated <= 1'b0;
    else saturated <= update && (sum_high || sum_low);
  end

  // Round the estimate to the sample LSB
  logic signed [TERM_W-1:0] term_whole;

  assign term_whole = TERM_W'(estimate >>> TERM_SHIFT);
  assign term = term_whole + TERM_W'(estimate[TERM_SHIFT-1]);

endmodule
