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
    input sample_t                            sample_operand   [FFE_TAPS],
    input logic signed [       PRODUCT_W-1:0] product          [FFE_TAPS],
    input logic        [        FFE_TAPS-1:0] product_active,
    input coef_t                              coef             [FFE_TAPS],
    input logic                               preset_load,
    input coef_t                              preset_coef      [FFE_TAPS],
    input logic                               tap_write_hit,
    input logic        [$clog2(FFE_TAPS)-1:0] tap_write_select,
    input coef_t                              tap_write_coef,
    input logic                               coef_update,
    input logic        [$clog2(FFE_TAPS)-1:0] coef_update_tap,
    input coef_t                              coef_update_value,
    input eq_t                                equalized,
    input logic                               equalized_clip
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
  coef_t coef_model[FFE_TAPS];
  logic [FFE_TAPS-1:0] tap_live_last;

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
      if (!rst_n) coef_model[k] <= '0;
      else if (preset_load) coef_model[k] <= preset_coef[k];
      else if (tap_write_hit && tap_write_select == TAP_SELECT_W'(k))
        coef_model[k] <= tap_write_coef;
      else if (coef_update && coef_update_tap == TAP_SELECT_W'(k))
        coef_model[k] <= coef_update_value;
    end
  end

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
    a_coef_model :
    assert property (@(posedge clk) disable iff (!rst_n) coef[k] == coef_model[k]);
  end

endmodule

bind amq_ffe amq_ffe_checker u_ffe_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sample_x         (sample.x),
    .live_mask        (ctrl.live_mask[FFE_TAPS-1:0]),
    .tap_live         (tap_live),
    .sample_operand   (sample_operand),
    .product          (product),
    .product_active   (product_active),
    .coef             (coef),
    .preset_load      (ctrl.preset_load),
    .preset_coef      (preset_coef),
    .tap_write_hit    (tap_write_hit),
    .tap_write_select (tap_write_select),
    .tap_write_coef   (tap_write_coef),
    .coef_update      (coef_update),
    .coef_update_tap  (coef_update_tap),
    .coef_update_value(coef_update_value),
    .equalized        (equalized),
    .equalized_clip   (equalized_clip)
);
