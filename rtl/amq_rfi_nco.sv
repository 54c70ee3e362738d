// Tone cell oscillator and loop filter

module amq_rfi_nco
  import amq_pkg::*;
#(
    parameter int PHASE_W = 32,
    parameter int PHASE_OUT_W = 16,
    parameter int FREQ_EXT = 16,
    parameter int DETECTOR_W = 29,
    parameter int DETECTOR_FRAC = 20,
    parameter int DRIFT_FRAC = 16,
    parameter int BLOCK_W = 16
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
    input  logic                          coast,
    input  logic                          measure,
    input  logic        [    SHIFT_W-1:0] drift_shift,
    output logic        [PHASE_OUT_W-1:0] phase_out,
    output freq_t                         freq_word,
    output logic signed [    SLOPE_W-1:0] slope_rate,
    output logic                          slope_valid,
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
  localparam logic signed [FREQ_STEP_W-1:0] SLOPE_MAX = FREQ_STEP_W'({
    1'b0, {(SLOPE_W - 1) {1'b1}}
  });
  localparam logic signed [FREQ_STEP_W-1:0] SLOPE_MIN = -SLOPE_MAX - 1;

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
  logic        [    BLOCK_W-1:0] block_count;
  logic        [     FREQ_W-1:0] block_start;
  logic                          block_seen;
  logic signed [    DRIFT_W-1:0] slope;
  logic signed [FREQ_STEP_W-1:0] slope_step;
  logic signed [ FREQ_SUM_W-1:0] freq_sum_coast;
  logic        [     FREQ_W-1:0] freq_next_coast;
  logic                          clip_coast;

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

  // Measure the slope of the word over blocks of 2^16 tracking symbols. The
  // change of the register over one block is the slope at the drift's scale.
  // It is far steadier than the drift, which follows the PLL's own jitter.
  // The first block after the cell enters tracking holds the PLL's settling,
  // so the slope is taken from the second block on.
  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      block_count <= '0;
      block_start <= '0;
      block_seen  <= 1'b0;
      slope       <= '0;
      slope_valid <= 1'b0;
    end else if (!measure) begin
      block_count <= '0;
      block_start <= freq;
      block_seen  <= 1'b0;
      slope_valid <= 1'b0;
    end else begin
      block_count <= block_count + 1'b1;
      if (&block_count) begin
        block_start <= freq;
        block_seen  <= 1'b1;
        if (block_seen) begin
          slope       <= DRIFT_W'($signed({1'b0, freq}) - $signed({1'b0, block_start}));
          slope_valid <= 1'b1;
        end
      end
    end
  end

  // The crossing gear turns the frequency by the drift, a coast by the slope
  assign drift_step = FREQ_STEP_W'(drift >>> DRIFT_FRAC);
  assign slope_step = FREQ_STEP_W'(slope >>> DRIFT_FRAC);
  assign advance = correct || (run && (crossing || coast));

  always_comb begin
    if (slope_step > SLOPE_MAX) slope_rate = SLOPE_MAX[SLOPE_W-1:0];
    else if (slope_step < SLOPE_MIN) slope_rate = SLOPE_MIN[SLOPE_W-1:0];
    else slope_rate = slope_step[SLOPE_W-1:0];
  end

  // Integrate the frequency in both gears
  assign freq_sum_gear = $signed(FREQ_SUM_W'(freq)) + FREQ_SUM_W'(freq_step_gear);
  assign freq_sum_cross = $signed(
      FREQ_SUM_W'(freq)
  ) + (correct ? FREQ_SUM_W'(freq_step_cross) : '0) + FREQ_SUM_W'(drift_step);
  assign freq_sum_coast = $signed(FREQ_SUM_W'(freq)) + FREQ_SUM_W'(slope_step);
  assign freq_next_gear = freq_clamp(freq_sum_gear);
  assign freq_next_cross = freq_clamp(freq_sum_cross);
  assign freq_next_coast = freq_clamp(freq_sum_coast);
  assign clip_gear = (freq_sum_gear < 0) || (freq_sum_gear > $signed(FREQ_SUM_W'(FREQ_MAX)));
  assign clip_cross = (freq_sum_cross < 0) || (freq_sum_cross > $signed(FREQ_SUM_W'(FREQ_MAX)));
  assign clip_coast = (freq_sum_coast < 0) || (freq_sum_coast > $signed(FREQ_SUM_W'(FREQ_MAX)));

  always_ff @(posedge clk) begin
    if (!rst_n) freq <= '0;
    else if (load) freq <= {load_freq, FREQ_EXT'(0)};
    else if (advance) begin
      if (coast) freq <= freq_next_coast;
      else if (crossing) freq <= freq_next_cross;
      else freq <= freq_next_gear;
    end
  end

  assign clip = advance && !load && (coast ? clip_coast : crossing ? clip_cross : clip_gear);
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
