// T1L echo canceller invariants

module amq_t1l_ec_checker
  import amq_t1l_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input slot_t                        slot,
    input logic                         aligned,
    input logic                         tx_active,
    input logic                         strobe,
    input logic                         ec_every,
    input logic                         adapt_ec,
    input logic                         ec_dd,
    input logic                         flush,
    input logic                         ec_clear,
    input logic                         freeze,
    input logic                         update_stop,
    input logic                         ec_en,
    input logic                         tap_write,
    input logic       [TAP_INDEX_W-1:0] tap_index,
    input logic                         coef_update,
    input logic                         frame_start,
    input ec_coef_t                     coef          [EC_TAPS],
    input tail_gain_t                   tail_gain,
    input sample_t                      estimate,
    input logic                         history_full,
    input logic                         decision_valid,
    input mse_t                         decision_mse,
    input mse_t                         mse_ec
);

  logic tap_write_ec;
  logic squash;
  logic all_clear;

  assign tap_write_ec = tap_write && (tap_index < TAP_INDEX_W'(TAP_EC_BASE + EC_TAPS)
                                      || tap_index == TAP_INDEX_W'(TAP_EC_TAIL));
  assign squash = flush || ec_clear || tap_write_ec || update_stop;

  always_comb begin
    all_clear = tail_gain == '0;
    for (int k = 0; k < EC_TAPS; k++) begin
      all_clear &= coef[k] == '0;
    end
  end

  // No update while the transmitter is off, frozen or disabled
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update |-> tx_active && adapt_ec && ec_en && !freeze && aligned);

  // An update frame starts on a strobe, or on every frame in a phase dwell
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update && slot == '0 |-> strobe || ec_every);

  // A decision-directed update frame needs a broadcast with its MSE below MSE_EC
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update && slot == '0 && ec_dd |-> decision_valid && decision_mse < mse_ec);

  // An update frame runs on from slot 0 without a gap
  assert property (@(posedge clk) disable iff (!rst_n) coef_update && slot != '0 |-> $past(
      coef_update
  ));

  // A squash drops the rest of the frame, its own cycle included
  assert property (@(posedge clk) disable iff (!rst_n) squash |-> !coef_update);
  assert property (@(posedge clk) disable iff (!rst_n) squash |=> !coef_update until (slot == '0));

  // A direct-gear error caught by a squash or freeze after it arrived in slot 2 never lands
  for (genvar s = 2; s < FRAME_CYCLES; s++) begin : g_in_flight
    assert property (@(posedge clk) disable iff (!rst_n)
        (squash || freeze) && aligned && slot == slot_t'(s)
        |-> ##(FRAME_CYCLES - s) ec_dd || !coef_update);
  end

  // Clear zeroes every tap and the tail gain
  assert property (@(posedge clk) disable iff (!rst_n) ec_clear |=> all_clear);

  // Estimate loads at the end of slot 0 and holds through slot 2 and the rest of the frame
  assert property (@(posedge clk) disable iff (!rst_n) slot != slot_t'(1) |-> $stable(estimate));
  assert property (@(posedge clk) disable iff (!rst_n) frame_start && !ec_en |=> estimate == '0);

  // History restarts with the transmitter
  assert property (@(posedge clk) disable iff (!rst_n) frame_start && !tx_active |=> !history_full);

  // Lane schedule: tap 8 s + l moves only at the end of slot s, unless written or cleared
  ec_coef_t                 coef_last         [EC_TAPS];
  tail_gain_t               tail_gain_last;
  logic       [EC_TAPS-1:0] tap_allowed;
  logic       [EC_TAPS-1:0] tap_allowed_last;
  logic                     tail_allowed_last;
  logic                     running_last;

  for (genvar k = 0; k < EC_TAPS; k++) begin : g_tap
    assign tap_allowed[k] = (coef_update && slot == slot_t'(k / EC_LANES)) || tap_write_ec
        || ec_clear;
  end

  always_ff @(posedge clk) begin
    coef_last <= coef;
    tail_gain_last <= tail_gain;
    tap_allowed_last <= tap_allowed;
    tail_allowed_last <= (coef_update && slot == slot_t'(1)) || tap_write_ec || ec_clear;
    running_last <= rst_n;
  end

  for (genvar k = 0; k < EC_TAPS; k++) begin : g_schedule
    assert property (@(posedge clk) disable iff (!rst_n)
        running_last && coef[k] != coef_last[k] |-> tap_allowed_last[k]);
  end

  // Tail gain moves only in slot 1 of an update frame, unless written or cleared
  assert property (@(posedge clk) disable iff (!rst_n)
      running_last && tail_gain != tail_gain_last |-> tail_allowed_last);

endmodule

bind amq_t1l_ec amq_t1l_ec_checker u_ec_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot          (sample.slot),
    .aligned       (sample.aligned),
    .tx_active     (sample.tx_active),
    .strobe        (ctrl.strobe),
    .ec_every      (ctrl.ec_every),
    .adapt_ec      (ctrl.adapt_ec),
    .ec_dd         (ctrl.ec_dd),
    .flush         (ctrl.flush),
    .ec_clear      (ctrl.ec_clear),
    .freeze        (regbus.cfg.freeze),
    .update_stop   (regbus.update_stop),
    .ec_en         (regbus.cfg.ec_en),
    .tap_write     (regbus.tap_write),
    .tap_index     (regbus.tap_index),
    .coef_update   (coef_update),
    .frame_start   (frame_start),
    .coef          (regbus.ec_coef),
    .tail_gain     (regbus.ec_tail_gain),
    .estimate      (echo.estimate),
    .history_full  (ctrl.history_full),
    .decision_valid(decision.valid),
    .decision_mse  (decision.mse),
    .mse_ec        (regbus.cfg.mse_ec)
);
