// Amlune-EQ timing recovery

module amq_tr
  import amq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
           amq_sample_if.sink            sample,
           amq_dec_if.sink               dec,
           amq_ctrl_if.tr                ctrl,
           amq_reg_if.tr                 regbus,
    output logic              [PI_W-1:0] pi_code
);

  // Detector output s4.11, in ADC full-scale units
  localparam int TR_Z_W = 16;
  localparam int TR_Z_FRAC = 11;

  // Loop gains: a phase step of z * 2^(TR_P_SCALE - kp) codes and a frequency
  // step of z * 2^(TR_I_SCALE - ki) codes per symbol
  localparam int TR_P_SCALE = 6;
  localparam int TR_I_SCALE = 3;

  // Phase lead over pi_code, s3.16 codes
  localparam int TR_LEAD_W = PI_FRAC + 4;

  // Frequency bound 2^-4 codes per symbol (488 ppm)
  localparam int TR_FREQ_LIMIT_W = TR_FREQ_FRAC - 4;

  localparam logic [BETA_W-1:0] BETA_RESET = amq_preset_pkg::PRESET_BETA[0];

  logic                      running;
  logic        [SHIFT_W-1:0] kp;
  logic        [SHIFT_W-1:0] ki;
  logic        [       15:0] hold_count;
  logic                      hold;
  logic                      ignore;
  logic                      integrate;
  logic                      beta_write;
  logic                      beta_enable;
  logic        [ BETA_W-1:0] beta_next;
  logic        [ BETA_W-1:0] beta;

  logic signed [   EQ_W+1:0] error_wide;
  logic signed [   EQ_W+1:0] error_limit;
  logic                      error_small;
  logic                      small_only;

  logic signed [ TR_Z_W-1:0] z;
  logic                      z_valid;
  logic                      lead_up;
  logic                      lead_down;
  logic                      step_up;
  logic                      step_down;
  logic                      saturated;

  // Run in the sequencer's timing states while enabled
  assign running = regbus.cfg.tr_en && ctrl.tr_run;

  // Select the gear's shifts
  always_comb begin
    if (ctrl.gear == GEAR_TRACK) begin
      kp = regbus.cfg.tr_kp_track;
      ki = regbus.cfg.tr_ki_track;
    end else begin
      kp = regbus.cfg.tr_kp_acq;
      ki = regbus.cfg.tr_ki_acq;
    end
  end

  // Count the hold down, a new start reloads it
  always_ff @(posedge clk) begin
    if (!rst_n) hold_count <= '0;
    else if (ctrl.tr_hold_start) hold_count <= regbus.cfg.tr_hold_len;
    else if (hold) hold_count <= hold_count - 1'b1;
  end

  assign hold = hold_count != '0;

  // Drop the detector in a hold and while the front end flags a long run. A run
  // of one level leaves z at zero but the bias term at beta x a on every symbol.
  assign ignore = hold || ctrl.run_active;

  // Keep the frequency while the sequencer holds it. The proportional path
  // then carries the offset as a phase lag.
  assign integrate = ctrl.tr_integrate;

  // Flag a decision with |e| below 3/8 of the level
  assign error_wide = (EQ_W + 2)'(dec.error);
  assign error_limit = $signed((EQ_W + 2)'(dec.level >> 2)) + $signed((EQ_W + 2)'(dec.level >> 3));
  assign error_small = (error_wide < error_limit) && (error_wide > -error_limit);

  // Take only pairs of small errors in the tracking gear. An uncancelled tone
  // makes many decisions wrong, and on a long cable their detector outputs
  // would carry the phase half a symbol away before the tone cells lock.
  assign small_only = (ctrl.gear == GEAR_TRACK);

  // Load beta from the preset or a software write, preset first
  assign beta_write = regbus.tap_write && (regbus.tap_index == TAP_INDEX_W'(TAP_BETA));
  assign beta_enable = ctrl.preset_load || beta_write;
  assign beta_next   = ctrl.preset_load ? amq_preset_pkg::PRESET_BETA[ctrl.preset_class]
                                        : regbus.tap_data[BETA_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) beta <= BETA_RESET;
    else if (beta_enable) beta <= beta_next;
  end

  amq_tr_detector #(
      .Z_W   (TR_Z_W),
      .Z_FRAC(TR_Z_FRAC)
  ) u_detector (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (running),
      .ignore      (ignore),
      .x           (sample.x),
      .dec_valid   (dec.valid),
      .dec_symbol  (dec.symbol),
      .dec_adapt_ok(dec.adapt_ok),
      .dec_small   (error_small),
      .small_only  (small_only),
      .beta        (beta),
      .z           (z),
      .z_valid     (z_valid)
  );

  amq_tr_loop #(
      .Z_W         (TR_Z_W),
      .Z_FRAC      (TR_Z_FRAC),
      .P_SCALE     (TR_P_SCALE),
      .I_SCALE     (TR_I_SCALE),
      .LEAD_W      (TR_LEAD_W),
      .FREQ_LIMIT_W(TR_FREQ_LIMIT_W)
  ) u_loop (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (running),
      .ignore   (ignore),
      .integrate(integrate),
      .z        (z),
      .z_valid  (z_valid),
      .kp       (kp),
      .ki       (ki),
      .step_up  (step_up),
      .step_down(step_down),
      .lead_up  (lead_up),
      .lead_down(lead_down),
      .saturated(saturated)
  );

  amq_tr_limiter u_limiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (running),
      .interval (regbus.cfg.tr_interval),
      .lead_up  (lead_up),
      .lead_down(lead_down),
      .step_up  (step_up),
      .step_down(step_down),
      .pi_code  (pi_code)
  );

  // Report to the register bus
  assign regbus.pi_code = pi_code;
  assign regbus.beta    = beta;
  assign regbus.tr_hold = hold;
  assign regbus.sat_tr  = saturated;

endmodule
