// Amlune-EQ feed-forward equalizer

module amq_ffe
  import amq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          amq_sample_if.sink sample,
          amq_eq_if.source   eq_out,
          amq_dec_if.sink    dec,
          amq_ctrl_if.ffe    ctrl,
          amq_reg_if.ffe     regbus
);

  localparam int TAP_SELECT_W = $clog2(FFE_TAPS);
  localparam int PRODUCT_FULL_W = COEF_W + SAMPLE_W;  // s5.20
  localparam int PRODUCT_SHIFT = COEF_FRAC + SAMPLE_FRAC - EQ_FRAC;
  localparam int PRODUCT_W = PRODUCT_FULL_W - PRODUCT_SHIFT;  // s5.10

  // Partial sums carry the full growth of all taps (s9.10), so none can wrap
  localparam int CHAIN_W = FFE_CHAIN_W;

  localparam logic signed [PRODUCT_FULL_W-1:0] ROUND_HALF =
      PRODUCT_FULL_W'(1) << (PRODUCT_SHIFT - 1);
  localparam eq_t EQ_MAX = {1'b0, {(EQ_W - 1) {1'b1}}};
  localparam eq_t EQ_MIN = {1'b1, {(EQ_W - 1) {1'b0}}};

  coef_t                          coef             [    FFE_TAPS];
  coef_t                          preset_coef      [    FFE_TAPS];
  logic                           tap_write_hit;
  logic        [TAP_SELECT_W-1:0] tap_write_select;
  coef_t                          tap_write_coef;
  logic signed [   FFE_ACC_W-1:0] coef_acc         [    FFE_TAPS];
  logic        [    FFE_TAPS-1:0] coef_update;
  logic signed [   FFE_ACC_W-1:0] coef_update_acc;
  logic                           coef_clip;

  logic        [    FFE_TAPS-1:0] tap_live;
  sample_t                        sample_operand   [    FFE_TAPS];
  logic signed [   PRODUCT_W-1:0] product          [    FFE_TAPS];
  logic        [    FFE_TAPS-1:0] product_active;
  logic        [    FFE_TAPS-1:0] product_enable;
  logic signed [     CHAIN_W-1:0] chain            [1:FFE_TAPS-1];
  logic        [    FFE_TAPS-1:1] chain_active;
  logic        [    FFE_TAPS-1:1] chain_enable;

  logic signed [     CHAIN_W-1:0] output_sum;
  logic                           output_high;
  logic                           output_low;
  logic                           output_clip;
  eq_t                            output_value;
  eq_t                            equalized;
  logic                           equalized_clip;

  // Decode software tap writes
  assign tap_write_hit    = regbus.tap_write && (regbus.tap_index < TAP_INDEX_W'(FFE_TAPS));
  assign tap_write_select = regbus.tap_index[TAP_SELECT_W-1:0];
  assign tap_write_coef   = $signed(regbus.tap_data);

  // Select the preset row
  assign preset_coef      = amq_preset_pkg::PRESET_FFE[ctrl.preset_class];

  amq_ffe_coef u_coef (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (ctrl.preset_load),
      .load_coef (preset_coef),
      .write     (tap_write_hit),
      .write_tap (tap_write_select),
      .write_coef(tap_write_coef),
      .update    (coef_update),
      .update_acc(coef_update_acc),
      .acc       (coef_acc),
      .coef      (coef)
  );

  assign regbus.ffe_coef = coef;

  // Adapt one tap per usable strobe. Any accepted tap write flushes the
  // engine, because a DFE tap or the level changes the error as well.
  amq_ffe_lms u_lms (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample      (sample.x),
      .error_usable(dec.valid && dec.adapt_ok),
      .error       (dec.error),
      .strobe      (ctrl.strobe),
      .adapt       (ctrl.adapt_eq),
      .gear        (ctrl.eq_gear),
      .mu_acq      (regbus.cfg.mu_ffe_acq),
      .mu_track    (regbus.cfg.mu_ffe_track),
      .freeze      (regbus.cfg.freeze),
      .load        (ctrl.preset_load),
      .write       (regbus.tap_write),
      .init        (ctrl.init),
      .tap_live    (tap_live),
      .acc         (coef_acc),
      .update      (coef_update),
      .update_acc  (coef_update_acc),
      .clip        (coef_clip)
  );

  // Form one product per tap
  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_product
    logic signed [PRODUCT_FULL_W-1:0] product_full;

    if (k == FFE_CURSOR) begin : g_cursor
      assign tap_live[k] = 1'b1;
    end else begin : g_tap
      assign tap_live[k] = ctrl.live_mask[k];
    end

    // Gate the operand of a dead tap. Its product then loads zero once and
    // holds with the enable off.
    assign sample_operand[k] = tap_live[k] ? sample.x : '0;
    assign product_full      = coef[k] * sample_operand[k] + ROUND_HALF;
    assign product_enable[k] = tap_live[k] || product_active[k];

    // Start active so that the first cycles flush the unreset product
    always_ff @(posedge clk) begin
      if (!rst_n) product_active[k] <= 1'b1;
      else product_active[k] <= tap_live[k];
    end

    always_ff @(posedge clk) begin
      if (product_enable[k]) product[k] <= PRODUCT_W'(product_full >>> PRODUCT_SHIFT);
    end
  end

  // Chain the partial sums from tap 15 down to tap 1
  for (genvar k = 1; k < FFE_TAPS; k++) begin : g_chain
    logic signed [CHAIN_W-1:0] chain_in;
    logic                      chain_in_active;

    if (k == FFE_TAPS - 1) begin : g_end
      assign chain_in        = '0;
      assign chain_in_active = 1'b0;
    end else begin : g_link
      assign chain_in        = chain[k+1];
      assign chain_in_active = chain_active[k+1];
    end

    // Clock a stage only while it or its inputs can hold a nonzero sum
    assign chain_enable[k] = product_active[k] || chain_in_active || chain_active[k];

    // Start active for the same flush as the products
    always_ff @(posedge clk) begin
      if (!rst_n) chain_active[k] <= 1'b1;
      else chain_active[k] <= product_active[k] || chain_in_active;
    end

    always_ff @(posedge clk) begin
      if (chain_enable[k]) chain[k] <= CHAIN_W'(product[k]) + chain_in;
    end
  end

  // Add the tap 0 product and saturate
  assign output_sum  = CHAIN_W'(product[0]) + chain[1];

  assign output_high = output_sum > CHAIN_W'(EQ_MAX);
  assign output_low  = output_sum < CHAIN_W'(EQ_MIN);
  assign output_clip = output_high || output_low;

  always_comb begin
    if (output_high) output_value = EQ_MAX;
    else if (output_low) output_value = EQ_MIN;
    else output_value = output_sum[EQ_W-1:0];
  end

  always_ff @(posedge clk) begin
    equalized <= output_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) equalized_clip <= 1'b0;
    else equalized_clip <= output_clip;
  end

  assign eq_out.data = equalized;

  // Flag coefficient saturation, then output saturation
  assign regbus.sat_ffe = {coef_clip, equalized_clip};

endmodule
