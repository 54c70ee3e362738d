// Tone cell oscillator and loop filter

module amq_rfi_nco
  import amq_pkg::*;
#(
    parameter int PHASE_W = 32,
    parameter int PHASE_OUT_W = 16,
    parameter int FREQ_EXT = 16,
    parameter int DETECTOR_W = 29,
    parameter int DETECTOR_FRAC = 20,
    parameter int DRIFT_FRAC = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          run,
    input  logic                          load,
    input  freq_t                         load_freq,
    input  logic                          correct,
    input  logic signed [ DETECTOR_W-1:0] detector,
    input  logic        [    SHIFT_W-1:0] kp_shift,
    input  logic        [    SHIFT_W-1:0] ki_shift,
    input  logic        [    SHIFT_W-1:0] kp_shift_cross,
    input  logic        [    SHIFT_W-1:0] ki_shift_cross,
    input  logic                          learn,
    input  logic                          crossing,
    input  logic        [    SHIFT_W-1:0] drift_shift,
    output logic        [PHASE_OUT_W-1:0] phase_out,
    output freq_t                         freq_word,
    output logic                          clip
);

  localparam int FREQ_W = NCO_W + FREQ_EXT;
  localparam int PHASE_ALIGN = PHASE_W - DETECTOR_FRAC;
  localparam int FREQ_ALIGN = FREQ_W - DETECTOR_FRAC;
  localparam int PHASE_STEP_W = DETECTOR_W + PHASE_ALIGN;
  localparam int FREQ_STEP_W = DETECTOR_W + FREQ_ALIGN;
  localparam int FREQ_SUM_W = FREQ_STEP_W + 2;
  localparam int DRIFT_W = FREQ_STEP_W + DRIFT_FRAC;
  localparam int DRIFT_SUM_W = DRIFT_W + 1;
  localparam logic signed [DRIFT_SUM_W-1:0] DRIFT_MAX = DRIFT_SUM_W'({
    1'b0, {(DRIFT_W - 1) {1'b1}}
  });
  localparam logic signed [DRIFT_SUM_W-1:0] DRIFT_MIN = -DRIFT_MAX - 1;

  // Highest word is half a cycle per symbol, a real tone never needs more
  localparam logic [FREQ_W-1:0] FREQ_MAX = FREQ_W'(1) << (FREQ_W - 1);

  logic        [     FREQ_W-1:0] freq;
  logic        [    PHASE_W-1:0] phase;
  logic        [    PHASE_W-1:0] phase_step_gear;
  logic        [    PHASE_W-1:0] phase_step_cross;
  logic signed [FREQ_STEP_W-1:0] freq_step_gear;
  logic signed [FREQ_STEP_W-1:0] freq_step_cross;
  logic signed [ FREQ_SUM_W-1:0] freq_sum_gear;
  logic signed [ FREQ_SUM_W-1:0] freq_sum_cross;
  logic        [     FREQ_W-1:0] freq_next_gear;
  logic        [     FREQ_W-1:0] freq_next_cross;
  logic                          clip_gear;
  logic                          clip_cross;
  logic        [    PHASE_W-1:0] phase_increment;
  logic signed [    DRIFT_W-1:0] drift;
  logic signed [DRIFT_SUM_W-1:0] drift_sum_gear;
  logic signed [DRIFT_SUM_W-1:0] drift_sum_cross;
  logic signed [    DRIFT_W-1:0] drift_next_gear;
  logic signed [    DRIFT_W-1:0] drift_next_cross;
  logic signed [FREQ_STEP_W-1:0] drift_step;
  logic                          advance;

  // Saturate a drift sum to the drift register
  function automatic logic signed [DRIFT_W-1:0] drift_clamp(
      input logic signed [DRIFT_SUM_W-1:0] sum);
    logic signed [DRIFT_W-1:0] result;
    if (sum > DRIFT_MAX) result = DRIFT_MAX[DRIFT_W-1:0];
    else if (sum < DRIFT_MIN) result = DRIFT_MIN[DRIFT_W-1:0];
    else result = sum[DRIFT_W-1:0];
    return result;
  endfunction

  // Clamp a frequency sum to the first Nyquist zone
  function automatic logic [FREQ_W-1:0] freq_clamp(input logic signed [FREQ_SUM_W-1:0] sum);
    logic [FREQ_W-1:0] result;
    if (sum < 0) result = '0;
    else if (sum > $signed(FREQ_SUM_W'(FREQ_MAX))) result = FREQ_MAX;
    else result = sum[FREQ_W-1:0];
    return result;
  endfunction

  // Scale the detector in both gears. The crossing verdict comes from a
  // comparison of both cells' words, so it only selects the finished results
  // to keep it off the adders.
  assign phase_step_gear = PHASE_W'((PHASE_STEP_W'(detector) <<< PHASE_ALIGN) >>> kp_shift);
  assign phase_step_cross = PHASE_W'((PHASE_STEP_W'(detector) <<< PHASE_ALIGN) >>> kp_shift_cross);
  assign freq_step_gear = (FREQ_STEP_W'(detector) <<< FREQ_ALIGN) >>> ki_shift;
  assign freq_step_cross = (FREQ_STEP_W'(detector) <<< FREQ_ALIGN) >>> ki_shift_cross;

  // Average the frequency steps into a drift per symbol. In the crossing gear
  // the step includes the drift, so the drift integrates the narrow loop's
  // correction and a drift learned with an error still converges there.
  assign drift_sum_gear = DRIFT_SUM_W'(drift) + (((DRIFT_SUM_W'(freq_step_gear) <<< DRIFT_FRAC) -
      DRIFT_SUM_W'(drift)) >>> drift_shift);
  assign drift_sum_cross = DRIFT_SUM_W'(drift) +
      ((DRIFT_SUM_W'(freq_step_cross) <<< DRIFT_FRAC) >>> drift_shift);
  assign drift_next_gear = drift_clamp(drift_sum_gear);
  assign drift_next_cross = drift_clamp(drift_sum_cross);

  always_ff @(posedge clk) begin
    if (!rst_n) drift <= '0;
    else if (load) drift <= '0;
    else if (correct && learn) drift <= crossing ? drift_next_cross : drift_next_gear;
  end

  // The crossing gear turns the frequency by the drift every symbol it runs
  assign drift_step = FREQ_STEP_W'(drift >>> DRIFT_FRAC);
  assign advance = correct || (run && crossing);

  // Integrate the frequency in both gears
  assign freq_sum_gear = $signed(FREQ_SUM_W'(freq)) + FREQ_SUM_W'(freq_step_gear);
  assign freq_sum_cross = $signed(
      FREQ_SUM_W'(freq)
  ) + (correct ? FREQ_SUM_W'(freq_step_cross) : '0) + FREQ_SUM_W'(drift_step);
  assign freq_next_gear = freq_clamp(freq_sum_gear);
  assign freq_next_cross = freq_clamp(freq_sum_cross);
  assign clip_gear = (freq_sum_gear < 0) || (freq_sum_gear > $signed(FREQ_SUM_W'(FREQ_MAX)));
  assign clip_cross = (freq_sum_cross < 0) || (freq_sum_cross > $signed(FREQ_SUM_W'(FREQ_MAX)));

  always_ff @(posedge clk) begin
    if (!rst_n) freq <= '0;
    else if (load) freq <= {load_freq, FREQ_EXT'(0)};
    else if (advance) freq <= crossing ? freq_next_cross : freq_next_gear;
  end

  assign clip = advance && !load && (crossing ? clip_cross : clip_gear);
  assign freq_word = freq[FREQ_W-1-:NCO_W];

  // Advance the phase. It is an angle, so it wraps, and so does the kick.
  always_comb begin
    phase_increment = freq[FREQ_W-1-:PHASE_W];
    if (correct)
      phase_increment = phase_increment + (crossing ? phase_step_cross : phase_step_gear);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else if (run) phase <= phase + phase_increment;
  end

  assign phase_out = phase[PHASE_W-1-:PHASE_OUT_W];

endmodule
