// FFE invariants

module amq_ffe_checker
  import amq_pkg::*;
#(
    parameter int PRODUCT_SHIFT = COEF_FRAC + SAMPLE_FRAC - EQ_FRAC,
    parameter int PRODUCT_W = COEF_W + SAMPLE_W - PRODUCT_SHIFT
) (
    input logic                               clk,
    input logic                               rst_n,
    input sample_t                            sample_x,
    input logic        [        FFE_TAPS-1:0] live_mask,
    input logic        [        FFE_TAPS-1:0] tap_live,
    input sample_t                            sample_operand  [FFE_TAPS],
    input logic signed [       PRODUCT_W-1:0] product         [FFE_TAPS],
    input logic        [        FFE_TAPS-1:0] product_active,
    input coef_t                              coef            [FFE_TAPS],
    input logic                               preset_load,
    input coef_t                              preset_coef     [FFE_TAPS],
    input logic                               tap_write_hit,
    input logic        [$clog2(FFE_TAPS)-1:0] tap_write_select,
    input coef_t                              tap_write_coef,
    input logic signed [       FFE_ACC_W-1:0] coef_acc        [FFE_TAPS],
    input logic        [        FFE_TAPS-1:0] coef_update,
    input logic signed [       FFE_ACC_W-1:0] coef_update_acc,
    input logic                               coef_clip,
    input eq_t                                equalized,
    input logic                               equalized_clip,
    // adaptation engine
    input logic                               tap_write,
    input logic                               init,
    input logic                               freeze,
    input logic                               adapt_eq,
    input logic                               issue,
    input logic                               issue_valid,
    input logic                               multiply_keep,
    input logic                               history_write,
    input logic        [$clog2(FFE_TAPS)-1:0] issue_tap,
    input eq_t                                issue_error,
    input sample_t                            issue_regressor,
    input logic        [$clog2(FFE_TAPS)-1:0] engine_tap,
    input logic signed [   EQ_W+SAMPLE_W-1:0] engine_product
);

  localparam int EQ_MAX = 2 ** (EQ_W - 1) - 1;
  localparam int EQ_MIN = -(2 ** (EQ_W - 1));
  localparam real PRODUCT_LSB = 2.0 ** PRODUCT_SHIFT;
  localparam int TAP_SELECT_W = $clog2(FFE_TAPS);

  // Direct-form model, one delay line per tap
  int term_history[FFE_TAPS][FFE_TAPS+2];
  int expected_sum;
  int expected_value;
  logic expected_clip;
  int history_count;
  logic signed [FFE_ACC_W-1:0] acc_model[FFE_TAPS];
  logic [FFE_TAPS-1:0] tap_live_last;
  logic flush;
  int clean_cycles;
  localparam int LAND_CLEAN = ERROR_DELAY - FFE_CURSOR + FFE_TAPS + 2;
  localparam logic signed [FFE_ACC_W-1:0] ACC_MAX = {1'b0, {(FFE_ACC_W - 1) {1'b1}}};
  localparam logic signed [FFE_ACC_W-1:0] ACC_MIN = {1'b1, {(FFE_ACC_W - 1) {1'b0}}};

  function automatic int round_half_up(int value);
    return int'($floor(real'(value) / PRODUCT_LSB + 0.5));
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (live_mask[k] || k == FFE_CURSOR)
        term_history[k][0] <= round_half_up(int'(coef[k]) * int'(sample_x));
      else term_history[k][0] <= 0;
      for (int d = 1; d < FFE_TAPS + 2; d++) term_history[k][d] <= term_history[k][d-1];
    end
  end

  always_comb begin
    expected_sum = 0;
    for (int k = 0; k < FFE_TAPS; k++) expected_sum += term_history[k][k+1];
    expected_clip = (expected_sum > EQ_MAX) || (expected_sum < EQ_MIN);
    expected_value = expected_sum > EQ_MAX ? EQ_MAX : expected_sum < EQ_MIN ? EQ_MIN : expected_sum;
  end

  // Compare only once the delay lines hold cycles after reset
  always_ff @(posedge clk) begin
    if (!rst_n) history_count <= 0;
    else if (history_count < FFE_TAPS + 2) history_count <= history_count + 1;
  end

  // Check the output against the model
  a_output_model :
  assert property (@(posedge clk) disable iff (!rst_n)
    history_count >= FFE_TAPS + 2 |-> int'(equalized) == expected_value);

  a_clip_model :
  assert property (@(posedge clk) disable iff (!rst_n)
    history_count >= FFE_TAPS + 2 |-> equalized_clip == expected_clip);

  a_clip_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    equalized_clip |-> int'(equalized) == EQ_MAX || int'(equalized) == EQ_MIN);

  a_cursor_live :
  assert property (@(posedge clk) disable iff (!rst_n) tap_live[FFE_CURSOR]);

  // Model the coefficient bank, load before write before update. Registers
  // stand in for $past, because Verilator shares one $past history across the
  // iterations of a generate loop.
  always_ff @(posedge clk) begin
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (!rst_n) acc_model[k] <= '0;
      else if (preset_load) acc_model[k] <= {preset_coef[k], FFE_ACC_EXT'(0)};
      else if (tap_write_hit && tap_write_select == TAP_SELECT_W'(k))
        acc_model[k] <= {tap_write_coef, FFE_ACC_EXT'(0)};
      else if (coef_update[k]) acc_model[k] <= coef_update_acc;
    end
  end

  // Count the cycles since the last event that flushes the engine
  assign flush = preset_load || tap_write || init || freeze || !adapt_eq;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) clean_cycles <= 0;
    else if (clean_cycles < LAND_CLEAN) clean_cycles <= clean_cycles + 1;
  end

  // Check the engine: one tap at a time, never the cursor or a dead tap,
  // never an update from before a flush or from a stale history
  a_update_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(coef_update));

  a_update_not_cursor :
  assert property (@(posedge clk) disable iff (!rst_n) !coef_update[FFE_CURSOR]);

  a_update_live :
  assert property (@(posedge clk) disable iff (!rst_n) (coef_update & ~tap_live) == '0);

  a_update_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_update != '0 |-> !flush && clean_cycles >= LAND_CLEAN - 1);

  a_clip_at_limit_coef :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_update != '0 && (coef_update_acc != ACC_MAX && coef_update_acc != ACC_MIN) |=> !coef_clip);

  a_coef_clip_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) coef_clip |-> $past(coef_update) != '0);

  a_issue_not_cursor :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> issue_tap != TAP_SELECT_W'(FFE_CURSOR));

  // Check that the engine holds still while it has nothing to do
  a_history_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !history_write |-> !issue);

  a_issue_stage_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !issue |=> $stable(
      issue_tap
  ) && $stable(
      issue_error
  ) && $stable(
      issue_regressor
  ));

  a_product_stage_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !multiply_keep |=> $stable(
      engine_tap
  ) && $stable(
      engine_product
  ));

  always_ff @(posedge clk) begin
    tap_live_last <= tap_live;
  end

  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_tap
    // Check power-down of a dead tap
    if (k != FFE_CURSOR) begin : g_mask
      a_live_follows_mask :
      assert property (@(posedge clk) disable iff (!rst_n) tap_live[k] == live_mask[k]);
    end

    a_operand_isolated :
    assert property (@(posedge clk) disable iff (!rst_n) !tap_live[k] |-> sample_operand[k] == '0);

    a_dead_product_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !tap_live_last[k] |-> product[k] == '0);

    a_idle_product_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !product_active[k] |-> product[k] == '0);

    // Check the coefficient sources and their priority
    a_acc_model :
    assert property (@(posedge clk) disable iff (!rst_n) coef_acc[k] == acc_model[k]);

    a_coef_top_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
      coef[k] == coef_acc[k][FFE_ACC_W-1-:COEF_W]);
  end

endmodule

bind amq_ffe amq_ffe_checker u_ffe_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sample_x        (sample.x),
    .live_mask       (ctrl.live_mask[FFE_TAPS-1:0]),
    .tap_live        (tap_live),
    .sample_operand  (sample_operand),
    .product         (product),
    .product_active  (product_active),
    .coef            (coef),
    .preset_load     (ctrl.preset_load),
    .preset_coef     (preset_coef),
    .tap_write_hit   (tap_write_hit),
    .tap_write_select(tap_write_select),
    .tap_write_coef  (tap_write_coef),
    .coef_acc        (coef_acc),
    .coef_update     (coef_update),
    .coef_update_acc (coef_update_acc),
    .coef_clip       (coef_clip),
    .equalized       (equalized),
    .equalized_clip  (equalized_clip),
    .tap_write       (regbus.tap_write),
    .init            (ctrl.init),
    .freeze          (regbus.cfg.freeze),
    .adapt_eq        (ctrl.adapt_eq),
    .issue           (u_lms.issue),
    .issue_valid     (u_lms.issue_valid),
    .multiply_keep   (u_lms.multiply_keep),
    .history_write   (u_lms.history_write),
    .issue_tap       (u_lms.issue_tap),
    .issue_error     (u_lms.issue_error),
    .issue_regressor (u_lms.issue_regressor),
    .engine_tap      (u_lms.product_tap),
    .engine_product  (u_lms.product)
);
