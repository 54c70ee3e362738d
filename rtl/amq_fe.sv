// Front end: sample conditioning

module amq_fe
  import amq_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                [ADC_W-1:0] adc_data,
    output logic                [PGA_W-1:0] pga_gain,
           amq_sample_if.source             sample,
           amq_dec_if.sink                  dec,
           amq_ctrl_if.fe                   ctrl,
           amq_reg_if.fe                    regbus
);

  localparam int ADC_SHIFT = SAMPLE_FRAC - (ADC_W - 1);
  localparam int OFFSET_FRAC = 24;  // below one ADC code
  localparam int OFFSET_W = ADC_W + OFFSET_FRAC;
  localparam int ALIGNED_W = ADC_W + ADC_SHIFT;
  localparam int GAIN_W = 12;  // U2.10 compensation factor
  localparam int GAIN_FRAC = 10;
  localparam int WIDE_W = SAMPLE_W + 2;
  localparam int PRODUCT_W = SAMPLE_W + GAIN_W;

  localparam sample_t SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam sample_t SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  function automatic sample_t saturate(input logic signed [WIDE_W-1:0] value);
    sample_t saturated;
    if (value > WIDE_W'(SAMPLE_MAX)) saturated = SAMPLE_MAX;
    else if (value < WIDE_W'(SAMPLE_MIN)) saturated = SAMPLE_MIN;
    else saturated = SAMPLE_W'(value);
    return saturated;
  endfunction

  // Capture the ADC code
  logic signed [ADC_W-1:0] adc_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) adc_sample <= '0;
    else adc_sample <= adc_data;
  end

  // Detect long runs of one level
  logic run_active;

  amq_fe_run u_run (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (ctrl.init),
      .symbol_valid(dec.valid),
      .symbol      (dec.symbol),
      .run_thr     (regbus.cfg.run_thr),
      .run_shift   (regbus.cfg.run_shift),
      .run_holdoff (regbus.cfg.run_holdoff),
      .run_active  (run_active)
  );

  // Estimate the baseline wander
  sample_t blw_term;
  logic blw_fast;
  logic blw_saturated;
  logic [BLW_READ_W-1:0] blw_gain;
  logic [BLW_READ_W-1:0] blw_trim;

  amq_fe_blw u_blw (
      .clk            (clk),
      .rst_n          (rst_n),
      .init           (ctrl.init),
      .state          (ctrl.state),
      .strobe         (ctrl.strobe),
      .blw_run        (ctrl.blw_run),
      .symbol_valid   (dec.valid),
      .symbol_adapt_ok(dec.adapt_ok),
      .symbol         (dec.symbol),
      .error          (dec.error),
      .level          (dec.level),
      .corner_a       (regbus.cfg.blw_corner_a),
      .corner_b       (regbus.cfg.blw_corner_b),
      .mu_gain_fast   (regbus.cfg.mu_blw_gain_fast),
      .mu_gain_slow   (regbus.cfg.mu_blw_gain_slow),
      .mu_trim        (regbus.cfg.mu_blw_trim),
      .term           (blw_term),
      .fast           (blw_fast),
      .saturated      (blw_saturated),
      .gain_read      (blw_gain),
      .trim_read      (blw_trim)
  );

  // Track the offset as a running mean of the codes
  logic signed [OFFSET_W-1:0] offset_estimate;
  logic signed [OFFSET_W:0] code_extended;
  logic signed [OFFSET_W:0] offset_error;
  logic signed [OFFSET_W-1:0] offset_next;
  logic offset_run;
  sample_t offset_term;

  assign offset_run = (ctrl.state != ST_IDLE) && !blw_fast;
  assign code_extended = {adc_sample[ADC_W-1], adc_sample, OFFSET_FRAC'(0)};
  assign offset_error = code_extended - (OFFSET_W + 1)'(offset_estimate);

  // The estimate moves toward each sample and never past it, so it stays
  // inside the ADC range. The sum is exact modulo 2^OFFSET_W and needs no
  // saturation even where the step alone would not fit.
  assign offset_next = offset_estimate + OFFSET_W'(offset_error >>> regbus.cfg.mu_offset);

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.init) offset_estimate <= '0;
    else if (offset_run) offset_estimate <= offset_next;
  end

  // Round the estimate to the sample LSB
  logic signed [ALIGNED_W-1:0] offset_whole;

  assign offset_whole = offset_estimate[OFFSET_W-1-:ALIGNED_W];
  assign offset_term = SAMPLE_W'(offset_whole) + SAMPLE_W'(offset_estimate[OFFSET_FRAC-ADC_SHIFT-1]);

  // Subtract offset and BLW
  logic signed [ALIGNED_W-1:0] code_aligned;
  logic signed [WIDE_W-1:0] difference;
  sample_t subtracted;
  logic subtract_clip;

  assign code_aligned = {adc_sample, ADC_SHIFT'(0)};
  assign difference = WIDE_W'(code_aligned) - WIDE_W'(offset_term) - WIDE_W'(blw_term);
  assign subtract_clip = (difference != WIDE_W'(saturate(difference)));

  always_ff @(posedge clk) begin
    if (!rst_n) subtracted <= '0;
    else subtracted <= saturate(difference);
  end

  // Run the AGC and signal detect
  logic [GAIN_W-1:0] gain_factor;
  logic gain_unity;
  logic agc_step;
  logic agc_limit;
  logic agc_settled;
  logic signal_detect;

  amq_fe_agc u_agc (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_sample        (adc_sample),
      .slicer_level      (dec.level),
      .symbol_valid      (dec.valid),
      .symbol_erase      (dec.erase),
      .agc_run           (ctrl.agc_run),
      .agc_track         (ctrl.agc_track),
      .init              (ctrl.init),
      .agc_en            (regbus.cfg.agc_en),
      .agc_target        (regbus.cfg.agc_target),
      .agc_deadband      (regbus.cfg.agc_deadband),
      .agc_track_deadband(regbus.cfg.agc_track_deadband),
      .agc_window        (regbus.cfg.agc_window),
      .agc_settle        (regbus.cfg.agc_settle),
      .agc_clip_limit    (regbus.cfg.agc_clip_limit),
      .sd_threshold      (regbus.cfg.sd_threshold),
      .sd_dwell          (regbus.cfg.sd_dwell),
      .pga_gain          (pga_gain),
      .agc_step          (agc_step),
      .agc_limit         (agc_limit),
      .agc_settled       (agc_settled),
      .signal_detect     (signal_detect),
      .gain_factor       (gain_factor),
      .gain_unity        (gain_unity)
  );

  // Apply the gain compensation, isolating the multiplier at unity
  sample_t multiplier_input;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] scaled;

  assign multiplier_input = gain_unity ? '0 : subtracted;
  assign product = PRODUCT_W'(multiplier_input) * PRODUCT_W'($signed({1'b0, gain_factor}));

  always_ff @(posedge clk) begin
    if (!rst_n) scaled <= '0;
    else scaled <= gain_unity ? PRODUCT_W'(subtracted) <<< GAIN_FRAC : product;
  end

  // Round and saturate onto the sample stream
  logic signed [PRODUCT_W-1:0] rounded;
  logic signed [WIDE_W-1:0] scaled_sample;
  logic output_clip;

  assign rounded = scaled + PRODUCT_W'(1 << (GAIN_FRAC - 1));
  assign scaled_sample = WIDE_W'(rounded >>> GAIN_FRAC);
  assign output_clip = (scaled_sample != WIDE_W'(saturate(scaled_sample)));

  always_ff @(posedge clk) begin
    if (!rst_n) sample.x <= '0;
    else sample.x <= saturate(scaled_sample);
  end

  // Flag a clipping cycle
  logic sample_saturated;

  always_ff @(posedge clk) begin
    if (!rst_n) sample_saturated <= 1'b0;
    else sample_saturated <= subtract_clip || output_clip;
  end

  // Drive the control and register buses
  assign ctrl.signal_detect = signal_detect;
  assign ctrl.agc_settled = agc_settled;
  assign ctrl.agc_step = agc_step;
  assign ctrl.run_active = run_active;
  assign ctrl.blw_fast = blw_fast;

  assign regbus.signal_detect = signal_detect;
  assign regbus.pga_gain = pga_gain;
  assign regbus.run_flag = run_active;
  assign regbus.blw_fast = blw_fast;
  assign regbus.blw_gain = blw_gain;
  assign regbus.blw_trim = blw_trim;
  assign regbus.ev_agc_limit = agc_limit;
  assign regbus.sat_fe = {blw_saturated, sample_saturated};

endmodule
