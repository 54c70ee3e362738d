// T1L DFE and slicer invariants

module amq_t1l_dfe_checker
  import amq_t1l_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input slot_t                     slot,
    input logic                      aligned,
    input logic                      strobe,
    input logic                      adapt_dfe,
    input logic                      preset_load,
    input logic        [CLASS_W-1:0] preset_class,
    input logic                      flush,
    input logic                      freeze,
    input logic                      update_stop,
    input logic                      tap_write,
    input logic                      dec_enable,
    // ports and broadcast
    input logic                      dec_valid,
    input logic        [        1:0] dec_symbol,
    input mse_t                      mse,
    input logic                      broadcast_valid,
    input symbol_t                   broadcast_symbol,
    input mse_t                      broadcast_mse,
    // slicer and updates
    input eq_t                       y,
    input level_t                    level,
    input symbol_t                   symbol_next,
    input eq_t                       error_next,
    input logic                      coef_update,
    input logic                      level_update,
    input dfe_coef_t                 coef            [DFE_TAPS],
    input mse_t                      mse_register,
    input logic signed [SCALE_W-1:0] load_shift
);

  localparam int FRAME_GAP = 3 * FRAME_CYCLES;
  localparam int EQ_MAX = 2 ** (EQ_W - 1) - 1;
  localparam int EQ_MIN = -(2 ** (EQ_W - 1));

  logic    decide;
  logic    squash;
  symbol_t expected_symbol;
  int      expected_error;

  assign decide = aligned && slot == slot_t'(SLOT_LAST);
  assign squash = preset_load || flush || freeze || update_stop || !adapt_dfe || tap_write;

  // Slice at +-A/2 and take e = y - A a, saturated, from the level of the same cycle
  always_comb begin
    if (2 * int'(y) > int'(level)) expected_symbol = SYM_POS;
    else if (2 * int'(y) < -int'(level)) expected_symbol = SYM_NEG;
    else expected_symbol = SYM_ZERO;
    expected_error = int'(y) - int'(level) * int'(expected_symbol);
    if (expected_error > EQ_MAX) expected_error = EQ_MAX;
    if (expected_error < EQ_MIN) expected_error = EQ_MIN;
  end

  assert property (@(posedge clk) disable iff (!rst_n) decide |-> symbol_next == expected_symbol);
  assert property (@(posedge clk) disable iff (!rst_n)
      decide |-> int'(error_next) == expected_error);

  // Decision ports in slot 7 only, while decisions are enabled, never 10
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> aligned && slot == slot_t'(SLOT_LAST) && $past(
      dec_enable
  ));
  assert property (@(posedge clk) disable iff (!rst_n) dec_symbol != 2'b10);

  // Broadcast in slot 0 only, once per frame, carrying the symbol just shown at the ports
  assert property (@(posedge clk) disable iff (!rst_n) broadcast_valid |-> aligned && slot == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      broadcast_valid |=> !broadcast_valid [* FRAME_CYCLES - 1]);
  assert property (@(posedge clk) disable iff (!rst_n) broadcast_valid && $past(
      dec_valid
  ) |-> broadcast_symbol == $past(
      dec_symbol
  ));
  assert property (@(posedge clk) disable iff (!rst_n) broadcast_valid |-> broadcast_mse == $past(
      mse_register
  ));

  // The MSE port is the register, and it starts again from the top
  assert property (@(posedge clk) disable iff (!rst_n) mse == mse_register);
  assert property (@(posedge clk) disable iff (!rst_n)
      flush || preset_load |-> ##2 mse_register == '1);

  // Taps, tail and level update only in slot 7 of a strobe frame
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update |-> decide && adapt_dfe && !freeze && $past(
      strobe, SLOT_LAST
  ));
  assert property (@(posedge clk) disable iff (!rst_n) level_update |-> coef_update);

  // A squash drops the update and keeps the taps still for three frames
  assert property (@(posedge clk) disable iff (!rst_n) squash |-> !coef_update);
  assert property (@(posedge clk) disable iff (!rst_n) squash |=> !coef_update [* FRAME_GAP]);

  // Keep the row of the last load and its scale
  amq_t1l_preset_pkg::preset_t loaded;
  int loaded_shift;

  always_ff @(posedge clk) begin
    if (preset_load) begin
      loaded <= amq_t1l_preset_pkg::PRESETS[preset_class];
      loaded_shift <= int'(load_shift);
    end
  end

  // Multiply by 2^-shift, rounding half up, and clip to the format
  function automatic int scaled(input int value, input int shift, input int low, input int high);
    real result;
    result = $floor(real'(value) * (2.0 ** (-shift)) + 0.5);
    if (result > real'(high)) return high;
    if (result < real'(low)) return low;
    return int'(result);
  endfunction

  // A flush alone returns the level to zero
  assert property (@(posedge clk) disable iff (!rst_n)
      flush && !preset_load && !tap_write |=> level == '0);

  // A load puts the level and the DFE taps of the table row in place, scaled to the far end
  assert property (@(posedge clk) disable iff (!rst_n) preset_load |=> int'(level) == scaled(
      int'(loaded.level), loaded_shift, 0, 2 ** LEVEL_W - 1
  ));

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_load
    assert property (@(posedge clk) disable iff (!rst_n) preset_load |=> int'(coef[k]) == scaled(
        int'(loaded.dfe[k]), loaded_shift, -(2 ** (DFE_COEF_W - 1)), 2 ** (DFE_COEF_W - 1) - 1
    ));
  end

endmodule

bind amq_t1l_dfe amq_t1l_dfe_checker u_dfe_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot            (sample.slot),
    .aligned         (sample.aligned),
    .strobe          (ctrl.strobe),
    .adapt_dfe       (ctrl.adapt_dfe),
    .preset_load     (ctrl.preset_load),
    .preset_class    (ctrl.preset_class),
    .flush           (ctrl.flush),
    .freeze          (regbus.cfg.freeze),
    .update_stop     (regbus.update_stop),
    .tap_write       (regbus.tap_write),
    .dec_enable      (ctrl.dec_enable),
    .dec_valid       (dec_valid),
    .dec_symbol      (dec_symbol),
    .mse             (mse),
    .broadcast_valid (decision.valid),
    .broadcast_symbol(decision.symbol),
    .broadcast_mse   (decision.mse),
    .y               (y),
    .level           (level),
    .symbol_next     (symbol_next),
    .error_next      (error_next),
    .coef_update     (coef_update),
    .level_update    (level_update),
    .coef            (regbus.dfe_coef),
    .mse_register    (regbus.mse),
    .load_shift      (load_shift)
);
