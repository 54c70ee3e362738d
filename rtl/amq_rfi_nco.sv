// Tone cell oscillator and loop filter

module amq_rfi_nco
  import amq_pkg::*;
#(
    parameter int PHASE_W = 32,
    parameter int PHASE_OUT_W = 16,
    parameter int FREQ_EXT = 16,
    parameter int DETECTOR_W = 29,
    parameter int DETECTOR_FRAC = 20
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
    output logic        [PHASE_OUT_W-1:0] phase_out,
    output freq_t                         freq_word,
    output logic                          clip
);

  localparam int FREQ_W = NCO_W + FREQ_EXT;
  localparam int PHASE_ALIGN = PHASE_W - DETECTOR_FRAC;
  localparam int FREQ_ALIGN = FREQ_W - DETECTOR_FRAC;
  localparam int PHASE_STEP_W = DETECTOR_W + PHASE_ALIGN;
  localparam int FREQ_STEP_W = DETECTOR_W + FREQ_ALIGN;
  localparam int FREQ_SUM_W = FREQ_STEP_W + 1;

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

  // Scale the detector into a phase kick and a frequency step
  assign phase_step = PHASE_W'((PHASE_STEP_W'(detector) <<< PHASE_ALIGN) >>> kp_shift);
  assign freq_step  = (FREQ_STEP_W'(detector) <<< FREQ_ALIGN) >>> ki_shift;

  // Integrate the frequency and clamp it to the first Nyquist zone
  assign freq_sum   = $signed(FREQ_SUM_W'(freq)) + FREQ_SUM_W'(freq_step);
  assign freq_low   = freq_sum < 0;
  assign freq_high  = freq_sum > $signed(FREQ_SUM_W'(FREQ_MAX));

  always_comb begin
    if (freq_low) freq_next = '0;
    else if (freq_high) freq_next = FREQ_MAX;
    else freq_next = freq_sum[FREQ_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) freq <= '0;
    else if (load) freq <= {load_freq, FREQ_EXT'(0)};
    else if (correct) freq <= freq_next;
  end

  assign clip = correct && !load && (freq_low || freq_high);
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
