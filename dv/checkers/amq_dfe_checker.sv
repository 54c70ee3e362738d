// DFE checker

module amq_dfe_checker
  import amq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input eq_t                         eq_data,
    input logic                        dec_enable,
    input state_e                      state,
    input logic                        init,
    input logic      [   DFE_TAPS-1:0] live_dfe,
    input level_t                      level,
    input logic      [            7:0] erase_guard,
    input logic                        dec_valid,
    input logic      [            1:0] dec_symbol,
    input logic                        dec_bit,
    input logic      [      MSE_W-1:0] mse,
    input logic                        bcast_valid,
    input symbol_t                     bcast_symbol,
    input eq_t                         bcast_slicer_in,
    input eq_t                         bcast_error,
    input logic                        bcast_erase,
    input logic                        bcast_adapt_ok,
    input level_t                      bcast_level,
    input logic                        burst,
    input logic                        order_violation,
    input logic                        preset_load,
    input logic      [    CLASS_W-1:0] preset_class,
    input logic                        tap_write,
    input logic      [TAP_INDEX_W-1:0] tap_index,
    input logic      [    LEVEL_W-1:0] tap_data,
    input dfe_coef_t                   coef           [DFE_TAPS],
    input logic                        strobe,
    input logic                        adapt_eq,
    input logic                        adapt_level,
    input logic      [   DFE_TAPS-1:0] tap_update
);

  localparam int AGE_W = 3;
  localparam level_t LEVEL_FLOOR = level_t'(1 << (LEVEL_FRAC - 4));

  logic    [   AGE_W-1:0]            age;
  logic                              dfe_dead;
  symbol_t                           expected_symbol;
  eq_t                               expected_error;
  symbol_t                           past_symbol     [DFE_TAPS];
  logic                              level_used;
  logic    [DFE_TAPS-1:0]            step_down;
  logic    [DFE_TAPS-1:0][DFE_W-1:0] coef_packed;
  int                                order_previous;
  int                                order_outer;
  logic                              order_expected;

  // Requests of two cycles back, which write in this cycle
  logic                              tap_asked;
  logic    [         1:2]            tap_asked_past;
  logic    [DFE_TAPS-1:0]            step_down_past  [1:2];
  logic    [DFE_TAPS-1:0]            nonzero_past    [1:2];
  logic    [DFE_TAPS-1:0]            live_past;
  logic    [         1:2]            level_used_past;
  logic                              squash;
  logic                              squash_past;
  logic                              adapt_eq_past;
  logic                              adapt_level_past;
  logic                              level_lands;

  // Count cycles since reset, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) age <= '0;
    else if (age != '1) age <= age + 1'b1;
  end

  assign dfe_dead = live_dfe == '0;

  // Keep the broadcast decisions a(n-1) .. a(n-10) of the symbol on the broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) past_symbol <= '{default: SYM_ZERO};
    else begin
      past_symbol[0] <= bcast_symbol;
      for (int k = 1; k < DFE_TAPS; k++) past_symbol[k] <= past_symbol[k-1];
    end
  end

  // Pack the taps, because Verilator cannot take $past of an unpacked element
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_step
    assign step_down[k]   = bcast_error[EQ_W-1] ^ past_symbol[k][1];
    assign coef_packed[k] = coef[k];
  end

  assign level_used = bcast_valid && bcast_adapt_ok && adapt_level &&
      (state != ST_TRACK || strobe) && bcast_symbol != SYM_ZERO;

  // Carry each request to its write cycle
  assign tap_asked = strobe && adapt_eq && bcast_valid && bcast_adapt_ok;
  assign squash = preset_load || tap_write || init;

  always_ff @(posedge clk) begin
    tap_asked_past   <= {tap_asked, tap_asked_past[1]};
    level_used_past  <= {level_used, level_used_past[1]};
    step_down_past   <= '{step_down, step_down_past[1]};
    for (int k = 0; k < DFE_TAPS; k++) nonzero_past[1][k] <= past_symbol[k] != SYM_ZERO;
    nonzero_past[2]  <= nonzero_past[1];
    live_past        <= live_dfe;
    squash_past      <= squash;
    adapt_eq_past    <= adapt_eq;
    adapt_level_past <= adapt_level;
  end

  assign level_lands = level_used_past[2] && !squash && !squash_past && adapt_level &&
      adapt_level_past;

  // Recompute the slicer and the error from the broadcast
  always_comb begin
    logic signed [EQ_W+2:0] half;
    logic signed [EQ_W+2:0] difference;
    half = (EQ_W + 3)'(bcast_level >> 1);
    if ((EQ_W + 3)'(bcast_slicer_in) > half) expected_symbol = SYM_POS;
    else if ((EQ_W + 3)'(bcast_slicer_in) < -half) expected_symbol = SYM_NEG;
    else expected_symbol = SYM_ZERO;
    difference = (EQ_W + 3)'(bcast_slicer_in) -
        (EQ_W + 3)'(bcast_symbol) * $signed((EQ_W + 3)'(bcast_level));
    if (difference > (EQ_W + 3)'(2 ** (EQ_W - 1) - 1)) expected_error = eq_t'(2 ** (EQ_W - 1) - 1);
    else if (difference < -(EQ_W + 3)'(2 ** (EQ_W - 1))) expected_error = eq_t'(-(2 ** (EQ_W - 1)));
    else expected_error = eq_t'(difference);
  end

  // Legal ternary symbols
  a_symbol_legal :
  assert property (@(posedge clk) disable iff (!rst_n) dec_symbol != 2'b10 && bcast_symbol != 2'b10);

  // MLT-3 decode against the previous symbol
  a_mlt3_bit :
  assert property (@(posedge clk) disable iff (!rst_n) dec_bit == (dec_symbol != $past(
      dec_symbol
  )));

  // Valid follows the decision enable of the slicer cycle
  a_valid_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 3 |-> dec_valid == $past(
      dec_enable, 2
  ));

  // Broadcast repeats the ports one cycle later, usable wherever they are valid
  a_broadcast_follows :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 2 |-> bcast_symbol == symbol_t'($past(
      dec_symbol
  )));

  a_broadcast_usable :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 2 && $past(
      dec_valid
  ) |-> bcast_valid);

  // Broadcast symbol, error and level are consistent
  a_slicer_rule :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_symbol == expected_symbol);

  a_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_error == expected_error);

  a_level_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 4 |-> bcast_level == $past(level, 3));

  // Erasure, guard and burst
  a_erase_not_ok :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_erase |-> !bcast_adapt_ok);

  a_burst :
  assert property (@(posedge clk) disable iff (!rst_n) burst == !bcast_adapt_ok);

  a_guard :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_erase && erase_guard != '0 && !$past(
      init
  ) |=> !bcast_adapt_ok);

  // MSE reads the top value after init and in IDLE and AGC
  a_mse_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      init || state == ST_IDLE || state == ST_AGC |=> mse == '1);

  // With every DFE tap dead the slicer input is the canceller output
  a_dead_taps :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 6 && $past(
      dfe_dead, 4
  ) && $past(
      dfe_dead, 5
  ) |-> bcast_slicer_in == $past(
      eq_data, 3
  ));

  // Coefficient bank priorities
  // Keep the write decode inside the property, because Verilator mis-samples a
  // net declared in the generate block when it forms an antecedent.
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_tap
    a_preset_loads :
    assert property (@(posedge clk) disable iff (!rst_n)
        preset_load |=> coef[k] == amq_preset_pkg::PRESET_DFE[$past(
        preset_class
    )][k]);

    a_write_lands :
    assert property (@(posedge clk) disable iff (!rst_n)
        !preset_load && tap_write && tap_index == TAP_INDEX_W'(TAP_DFE_BASE + k)
        |=> coef[k] == dfe_coef_t'($past(
        tap_data[DFE_W-1:0]
    )));
  end

  // Adaptation: one live tap per qualified strobe, written two cycles later
  // unless a load, a write, a restart or a permission drop comes in between
  a_update_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tap_update));

  a_update_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_update != '0 |-> tap_asked_past[2] && !squash && !squash_past && adapt_eq &&
      adapt_eq_past);

  a_update_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tap_update & ~(live_dfe & live_past)) == '0);

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_adapt
    a_tap_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
        !preset_load && !(tap_write && tap_index == TAP_INDEX_W'(TAP_DFE_BASE + k)) &&
        !tap_update[k] |=> $stable(
        coef_packed[k]
    ));

    // The step has the sign of a(n-k) e(n), and truncation may hide a small one
    a_update_down :
    assert property (@(posedge clk) disable iff (!rst_n) tap_update[k] && step_down_past[2][k] |=> $signed(
        coef_packed[k]
    ) <= $signed(
        $past(coef_packed[k])
    ));

    a_update_up :
    assert property (@(posedge clk) disable iff (!rst_n) tap_update[k] && !step_down_past[2][k] |=> $signed(
        coef_packed[k]
    ) >= $signed(
        $past(coef_packed[k])
    ));

    a_update_symbol :
    assert property (@(posedge clk) disable iff (!rst_n)
        tap_update[k] |-> nonzero_past[2][k]);
  end

  a_level_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !preset_load && !(tap_write && tap_index == TAP_INDEX_W'(TAP_LEVEL)) && !init &&
      !level_used_past[2] |=> $stable(
      level
  ));

  a_level_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_lands |=> level >= LEVEL_FLOOR);

  a_level_preset :
  assert property (@(posedge clk) disable iff (!rst_n)
      preset_load |=> level == amq_preset_pkg::PRESET_LEVEL[$past(
      preset_class
  )]);

  a_level_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !preset_load && tap_write && tap_index == TAP_INDEX_W'(TAP_LEVEL)
      |=> level == $past(
      tap_data[LEVEL_W-1:0]
  ));

  a_level_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init && !preset_load && !(tap_write && tap_index == TAP_INDEX_W'(TAP_LEVEL))
      |=> level == level_t'(1 << (LEVEL_FRAC - 1)));

  // Model the MLT-3 order rule on the broadcast: an outer level right after the
  // opposite one, or after zeros that follow the same one
  always_comb begin
    order_expected = 1'b0;
    if (bcast_valid && (bcast_symbol != SYM_ZERO)) begin
      if (order_previous != 0) order_expected = int'(bcast_symbol) == -order_previous;
      else order_expected = int'(bcast_symbol) == order_outer;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !bcast_valid) begin
      order_previous <= 0;
      order_outer    <= 0;
    end else begin
      order_previous <= int'(bcast_symbol);
      if (bcast_symbol != SYM_ZERO) order_outer <= int'(bcast_symbol);
    end
  end

  a_order_violation :
  assert property (@(posedge clk) disable iff (!rst_n) order_violation == order_expected);

endmodule

bind amq_dfe amq_dfe_checker u_dfe_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .eq_data        (eq_in.data),
    .dec_enable     (ctrl.dec_enable),
    .state          (ctrl.state),
    .init           (ctrl.init),
    .live_dfe       (ctrl.live_mask[TAP_DFE_BASE+:DFE_TAPS]),
    .level          (level),
    .erase_guard    (regbus.cfg.erase_guard),
    .dec_valid      (dec_valid),
    .dec_symbol     (dec_symbol),
    .dec_bit        (dec_bit),
    .mse            (mse),
    .bcast_valid    (dec.valid),
    .bcast_symbol   (dec.symbol),
    .bcast_slicer_in(dec.slicer_in),
    .bcast_error    (dec.error),
    .bcast_erase    (dec.erase),
    .bcast_adapt_ok (dec.adapt_ok),
    .bcast_level    (dec.level),
    .burst          (ctrl.burst),
    .order_violation(ctrl.order_violation),
    .preset_load    (ctrl.preset_load),
    .preset_class   (ctrl.preset_class),
    .tap_write      (regbus.tap_write),
    .tap_index      (regbus.tap_index),
    .tap_data       (regbus.tap_data[LEVEL_W-1:0]),
    .coef           (coef),
    .strobe         (ctrl.strobe),
    .adapt_eq       (ctrl.adapt_eq),
    .adapt_level    (ctrl.adapt_level),
    .tap_update     (u_coef.tap_update)
);
