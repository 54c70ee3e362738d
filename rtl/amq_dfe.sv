// Decision feedback equalizer and slicer

module amq_dfe
  import amq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
           amq_eq_if.sink                eq_in,
           amq_dec_if.source             dec,
           amq_ctrl_if.dfe               ctrl,
           amq_reg_if.dfe                regbus,
    output logic                         dec_valid,
    output logic             [      1:0] dec_symbol,
    output logic                         dec_bit,
    output logic             [MSE_W-1:0] mse
);

  // Ten taps of s1.10 on top of an s3.10 value stay inside s6.10
  localparam int SUM_W = EQ_W + 3;
  localparam int FAR_TAPS = DFE_TAPS - 2;

  // The broadcast decision a(n) sits in history[BCAST_AGE], so a(n-k) of every
  // DFE tap k is in the history as well.
  localparam int BCAST_AGE = 2;
  localparam int HISTORY = BCAST_AGE + DFE_TAPS + 1;
  localparam int SQUARE_W = 2 * EQ_W - 1;

  localparam logic signed [SUM_W-1:0] EQ_HIGH = SUM_W'(2 ** (EQ_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] EQ_LOW = -SUM_W'(2 ** (EQ_W - 1));

  // Candidate order for the tap-1 look-ahead
  typedef enum logic [1:0] {
    CANDIDATE_NEG  = 2'd0,
    CANDIDATE_ZERO = 2'd1,
    CANDIDATE_POS  = 2'd2
  } candidate_e;

  localparam int CANDIDATES = 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t tap_term(input dfe_coef_t value, input symbol_t symbol,
                                    input logic enabled);
    sum_t wide;
    sum_t term;
    wide = SUM_W'(value);
    if (enabled && symbol == SYM_POS) term = wide;
    else if (enabled && symbol == SYM_NEG) term = -wide;
    else term = '0;
    return term;
  endfunction

  function automatic eq_t clip_eq(input sum_t value);
    eq_t clipped;
    if (value > EQ_HIGH) clipped = EQ_W'(EQ_HIGH);
    else if (value < EQ_LOW) clipped = EQ_W'(EQ_LOW);
    else clipped = EQ_W'(value);
    return clipped;
  endfunction

  function automatic logic outside_eq(input sum_t value);
    logic outside;
    outside = (value > EQ_HIGH) || (value < EQ_LOW);
    return outside;
  endfunction

  dfe_coef_t                coef              [  DFE_TAPS];
  level_t                   level;
  logic      [DFE_TAPS-1:0] live;

  symbol_t                  history           [   HISTORY];
  sum_t                     far_term          [  FAR_TAPS];
  sum_t                     pair_sum          [FAR_TAPS/2];
  sum_t                     far_sum;
  sum_t                     far_sum_held;
  sum_t                     near_sum;
  sum_t                     tap1_term;
  sum_t                     feedback          [CANDIDATES];
  sum_t                     feedback_next     [CANDIDATES];

  eq_t                      threshold;
  sum_t                     candidate_wide    [CANDIDATES];
  eq_t                      candidate_y       [CANDIDATES];
  symbol_t                  candidate_symbol  [CANDIDATES];
  logic                     candidate_clip    [CANDIDATES];
  symbol_t                  selected_symbol;
  eq_t                      selected_y;
  logic                     selected_clip;

  eq_t                      slicer_in_held;
  level_t                   level_held;
  logic                     valid_held;
  logic                     usable_held;
  logic                     usable_error;

  sum_t                     error_wide;
  eq_t                      error_held;
  eq_t                      slicer_in_error;
  level_t                   level_error;
  logic                     error_clip;
  logic                     slicer_saturation;

  logic                     erase;
  logic                     adapt_ok;
  logic      [SQUARE_W-1:0] error_squared;
  logic                     bcast_valid;
  symbol_t                  bcast_symbol;
  eq_t                      bcast_slicer_in;
  eq_t                      bcast_error;
  level_t                   bcast_level;
  logic                     mse_hold;
  logic                     mse_saturation;

  logic                     adapt_symbol;
  logic                     tap_request;
  logic                     level_request;
  symbol_t                  past_symbol       [  DFE_TAPS];
  logic                     coef_saturation;

  // Qualify the broadcast symbol for adaptation. The level adapts on every
  // symbol outside TRACK and on the update strobe in TRACK.
  assign adapt_symbol = bcast_valid && adapt_ok;
  assign tap_request = adapt_symbol && ctrl.strobe && ctrl.adapt_eq;
  assign level_request = adapt_symbol && ctrl.adapt_level &&
      ((ctrl.state != ST_TRACK) || ctrl.strobe);

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_past
    assign past_symbol[k] = history[BCAST_AGE+k+1];
  end

  // Coefficients, level and their adaptation
  amq_dfe_coef u_coef (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (ctrl.preset_load),
      .load_class      (ctrl.preset_class),
      .init            (ctrl.init),
      .write           (regbus.tap_write),
      .write_index     (regbus.tap_index),
      .write_data      (regbus.tap_data[LEVEL_W-1:0]),
      .tap_request     (tap_request),
      .level_request   (level_request),
      .tap_permission  (ctrl.adapt_eq),
      .level_permission(ctrl.adapt_level),
      .live            (live),
      .gear            (ctrl.eq_gear),
      .mu_dfe_acq      (regbus.cfg.mu_dfe_acq),
      .mu_dfe_track    (regbus.cfg.mu_dfe_track),
      .mu_level_acq    (regbus.cfg.mu_level_acq),
      .mu_level_track  (regbus.cfg.mu_level_track),
      .error           (bcast_error),
      .symbol          (bcast_symbol),
      .past_symbol     (past_symbol),
      .coef            (coef),
      .level           (level),
      .saturation      (coef_saturation)
  );

  assign live = ctrl.live_mask[TAP_DFE_BASE+:DFE_TAPS];

  // Sum taps 3 to 10 two cycles ahead, from decisions a(n-3) .. a(n-10)
  always_comb begin
    for (int j = 0; j < FAR_TAPS; j++) begin
      far_term[j] = tap_term(coef[j+2], history[j], live[j+2]);
    end
    for (int j = 0; j < FAR_TAPS / 2; j++) begin
      pair_sum[j] = far_term[2*j] + far_term[2*j+1];
    end
    far_sum = (pair_sum[0] + pair_sum[1]) + (pair_sum[2] + pair_sum[3]);
  end

  // Add tap 2 and form one feedback value per possible a(n-1)
  assign near_sum  = far_sum_held + tap_term(coef[1], history[0], live[1]);
  assign tap1_term = live[0] ? SUM_W'(coef[0]) : '0;

  always_comb begin
    feedback_next[CANDIDATE_NEG]  = near_sum - tap1_term;
    feedback_next[CANDIDATE_ZERO] = near_sum;
    feedback_next[CANDIDATE_POS]  = near_sum + tap1_term;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_sum_held <= '0;
      feedback     <= '{default: '0};
    end else begin
      far_sum_held <= far_sum;
      feedback     <= feedback_next;
    end
  end

  // Slice all three candidates, then let a(n-1) pick one
  assign threshold = eq_t'({1'b0, level[LEVEL_W-1:1]});

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      candidate_wide[c] = SUM_W'(eq_in.data) - feedback[c];
      candidate_y[c]    = clip_eq(candidate_wide[c]);
      candidate_clip[c] = outside_eq(candidate_wide[c]);
      if (candidate_y[c] > threshold) candidate_symbol[c] = SYM_POS;
      else if (candidate_y[c] < -threshold) candidate_symbol[c] = SYM_NEG;
      else candidate_symbol[c] = SYM_ZERO;
    end
  end

  // Select the candidate of the previous decision
  always_comb begin
    case (history[0])
      SYM_POS: begin
        selected_symbol = candidate_symbol[CANDIDATE_POS];
        selected_y      = candidate_y[CANDIDATE_POS];
        selected_clip   = candidate_clip[CANDIDATE_POS];
      end
      SYM_NEG: begin
        selected_symbol = candidate_symbol[CANDIDATE_NEG];
        selected_y      = candidate_y[CANDIDATE_NEG];
        selected_clip   = candidate_clip[CANDIDATE_NEG];
      end
      default: begin
        selected_symbol = candidate_symbol[CANDIDATE_ZERO];
        selected_y      = candidate_y[CANDIDATE_ZERO];
        selected_clip   = candidate_clip[CANDIDATE_ZERO];
      end
    endcase
  end

  // Decision register and decision history
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history        <= '{default: SYM_ZERO};
      slicer_in_held <= '0;
      valid_held     <= 1'b0;
      usable_held    <= 1'b0;
    end else begin
      history[0] <= selected_symbol;
      for (int j = 1; j < HISTORY; j++) history[j] <= history[j-1];
      slicer_in_held <= selected_y;
      valid_held     <= ctrl.dec_enable;
      usable_held    <= ctrl.state != ST_IDLE && ctrl.state != ST_AGC;
    end
  end

  // Carry the level with its symbol, loading a stage only when the level moves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_held  <= '0;
      level_error <= '0;
      bcast_level <= '0;
    end else begin
      if (level_held != level) level_held <= level;
      if (level_error != level_held) level_error <= level_held;
      if (bcast_level != level_error) bcast_level <= level_error;
    end
  end

  // Error against the level of the decided symbol
  always_comb begin
    case (history[0])
      SYM_POS: error_wide = SUM_W'(slicer_in_held) - SUM_W'({1'b0, level_held});
      SYM_NEG: error_wide = SUM_W'(slicer_in_held) + SUM_W'({1'b0, level_held});
      default: error_wide = SUM_W'(slicer_in_held);
    endcase
  end

  assign error_clip = outside_eq(error_wide);

  // Decision ports with the MLT-3 decode, and the error stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid       <= 1'b0;
      usable_error    <= 1'b0;
      dec_symbol      <= SYM_ZERO;
      dec_bit         <= 1'b0;
      error_held      <= '0;
      slicer_in_error <= '0;
    end else begin
      dec_valid       <= valid_held;
      usable_error    <= usable_held;
      dec_symbol      <= history[0];
      dec_bit         <= history[0] != history[1];
      error_held      <= clip_eq(error_wide);
      slicer_in_error <= slicer_in_held;
    end
  end

  // Flag a clipped slicer input or error
  always_ff @(posedge clk) begin
    if (!rst_n) slicer_saturation <= 1'b0;
    else slicer_saturation <= selected_clip || error_clip;
  end

  // Erasure and guard window
  amq_dfe_erasure u_erasure (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (ctrl.init),
      .error        (error_held),
      .erase_abs    (regbus.cfg.erase_abs),
      .erase_ratio  (regbus.cfg.erase_ratio),
      .erase_guard  (regbus.cfg.erase_guard),
      .erase        (erase),
      .adapt_ok     (adapt_ok),
      .error_squared(error_squared)
  );

  // Decision broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bcast_valid     <= 1'b0;
      bcast_symbol    <= SYM_ZERO;
      bcast_slicer_in <= '0;
      bcast_error     <= '0;
    end else begin
      bcast_valid     <= usable_error;
      bcast_symbol    <= dec_symbol;
      bcast_slicer_in <= slicer_in_error;
      bcast_error     <= error_held;
    end
  end

  assign dec.valid     = bcast_valid;
  assign dec.symbol    = bcast_symbol;
  assign dec.slicer_in = bcast_slicer_in;
  assign dec.error     = bcast_error;
  assign dec.erase     = erase;
  assign dec.adapt_ok  = adapt_ok;
  assign dec.level     = bcast_level;
  assign ctrl.burst    = !adapt_ok;

  // MLT-3 order of the broadcast decisions
  amq_dfe_order u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (bcast_valid),
      .symbol   (bcast_symbol),
      .violation(ctrl.order_violation)
  );

  // MSE estimate
  assign mse_hold      = (ctrl.state == ST_IDLE) || (ctrl.state == ST_AGC);

  amq_dfe_mse u_mse (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (ctrl.init),
      .hold         (mse_hold),
      .sample_ok    (adapt_ok),
      .error_squared(error_squared),
      .level        (bcast_level),
      .shift        (regbus.cfg.mse_shift),
      .mse          (mse),
      .saturation   (mse_saturation)
  );

  // Register bus
  assign regbus.dfe_coef = coef;
  assign regbus.level    = level;
  assign regbus.mse      = mse;
  assign regbus.sat_dfe  = {coef_saturation, slicer_saturation || mse_saturation};

endmodule
