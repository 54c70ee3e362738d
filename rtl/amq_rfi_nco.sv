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
  logic        [    PHASE_W-1:0] phase_step;
  logic signed [FREQ_STEP_W-1:0] freq_step;
  logic signed [ FREQ_SUM_W-1:0] freq_sum;
  logic                          freq_low;
  logic                          freq_high;
  logic        [     FREQ_W-1:0] freq_next;
  logic        [    PHASE_W-1:0] phase_increment;
  logic signed [    DRIFT_W-1:0] drift;
  logic signed [DRIFT_SUM_W-1:0] drift_sum;
  logic signed [    DRIFT_W-1:0] drift_next;
  logic signed [FREQ_STEP_W-1:0] drift_step;
  logic signed [DRIFT_SUM_W-1:0] step_scaled;
  logic signed [DRIFT_SUM_W-1:0] drift_error;
  logic                          advance;

  // Scale the detector into a phase kick and a frequency step
  assign phase_step  = PHASE_W'((PHASE_STEP_W'(detector) <<< PHASE_ALIGN) >>> kp_shift);
  assign freq_step   = (FREQ_STEP_W'(detector) <<< FREQ_ALIGN) >>> ki_shift;

  // Average the frequency steps into a drift per symbol. In the crossing gear
  // the step includes the drift, so the drift integrates the narrow loop's
  // correction and a drift learned with an error still converges there.
  assign step_scaled = DRIFT_SUM_W'(freq_step) <<< DRIFT_FRAC;
  assign drift_error = crossing ? step_scaled : step_scaled - DRIFT_SUM_W'(drift);
  assign drift_sum   = DRIFT_SUM_W'(drift) + (drift_error >>> drift_shift);

  always_comb begin
    if (drift_sum > DRIFT_MAX) drift_next = DRIFT_MAX[DRIFT_W-1:0];
    else if (drift_sum < DRIFT_MIN) drift_next = DRIFT_MIN[DRIFT_W-1:0];
    else drift_next = drift_sum[DRIFT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) drift <= '0;
    else if (load) drift <= '0;
    else if (correct && learn) drift <= drift_next;
  end

  // The crossing gear turns the frequency by the drift every symbol it runs
  assign drift_step = crossing ? FREQ_STEP_W'(drift >>> DRIFT_FRAC) : '0;
  assign advance = correct || (run && crossing);

  // Integrate the frequency and clamp it to the first Nyquist zone
  assign freq_sum = $signed(
      FREQ_SUM_W'(freq)
  ) + (correct ? FREQ_SUM_W'(freq_step) : '0) + FREQ_SUM_W'(drift_step);
  assign freq_low = freq_sum < 0;
  assign freq_high = freq_sum > $signed(FREQ_SUM_W'(FREQ_MAX));

  always_comb begin
    if (freq_low) freq_next = '0;
    else if (freq_high) freq_next = FREQ_MAX;
    else freq_next = freq_sum[FREQ_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) freq <= '0;
    else if (load) freq <= {load_freq, FREQ_EXT'(0)};
    else if (advance) freq <= freq_next;
  end

  assign clip = advance && !load && (freq_low || freq_high);
  assign freq_word = freq[FREQ_W-1-:NCO_W];

  // Advance the phase. It is an angle, so it wraps, and so does the kick.
  always_comb begin
    phase_increment = freq[FREQ_W-1-:PHASE_W];
    if (correct) phase_increment = phase_increment + phase_step;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else if (run) phase <= phase + phase_increment;
  end

  assign phase_out = phase[PHASE_W-1-:PHASE_OUT_W];

endmodule
