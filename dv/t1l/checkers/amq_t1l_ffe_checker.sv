// T1L FFE invariants

module amq_t1l_ffe_checker
  import amq_t1l_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input slot_t                       slot,
    input logic                        aligned,
    input logic                        strobe,
    input logic                        error_valid,
    input logic                        adapt_ffe,
    input gear_e                       gear,
    input logic                        preset_load,
    input logic      [    CLASS_W-1:0] preset_class,
    input logic                        flush,
    input logic                        freeze,
    input logic                        update_stop,
    input logic                        tap_write,
    input logic      [TAP_INDEX_W-1:0] tap_index,
    input logic                        f_valid,
    input logic      [   FFE_TAPS-1:0] coef_update,
    input ffe_coef_t                   coef        [FFE_TAPS]
);

  localparam int FRAME_GAP = 3 * FRAME_CYCLES;

  logic squash;
  logic cursor_written;
  ffe_coef_t cursor;
  logic may_start;
  logic frame_started;
  logic started_now;
  logic pass_single;
  logic single_now;
  int pass_updates;

  // Recompute what drops an update, any accepted tap write included
  assign squash = preset_load || flush || freeze || update_stop || !adapt_ffe || tap_write;
  assign cursor_written = tap_write && (tap_index == TAP_INDEX_W'(TAP_FFE_BASE + FFE_CURSOR));

  // Note in slot 0 whether the frame may update and in which gear
  assign may_start = aligned && strobe && error_valid && adapt_ffe && !freeze;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_started <= 1'b0;
      pass_single   <= 1'b0;
    end else if (slot == '0) begin
      frame_started <= may_start;
      pass_single   <= gear == GEAR_TRACK;
    end
  end

  assign started_now = (slot == '0) ? may_start : frame_started;
  assign single_now  = (slot == '0) ? (gear == GEAR_TRACK) : pass_single;

  // Count the taps written by one pass, from slot 0 to slot 7 of its frame
  always_ff @(posedge clk) begin
    if (!rst_n) pass_updates <= 0;
    else if (slot == SLOT_W'(SLOT_LAST)) pass_updates <= 0;
    else pass_updates <= pass_updates + $countones(coef_update);
  end

  assign cursor = coef[FFE_CURSOR];

  // Output strobe in slot 6 only, once per frame
  assert property (@(posedge clk) disable iff (!rst_n) f_valid |-> aligned && slot == slot_t'(6));
  assert property (@(posedge clk) disable iff (!rst_n) f_valid |=> !f_valid [* FRAME_CYCLES - 1]);

  // The cursor never adapts, and only a load or a write moves it
  assert property (@(posedge clk) disable iff (!rst_n) !coef_update[FFE_CURSOR]);
  assert property (@(posedge clk) disable iff (!rst_n) !preset_load && !cursor_written |=> $stable(
      cursor
  ));

  // Keep the row of the last load
  amq_t1l_preset_pkg::preset_t loaded;

  always_ff @(posedge clk) begin
    if (preset_load) loaded <= amq_t1l_preset_pkg::PRESETS[preset_class];
  end

  // A load puts the table row in place
  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_load
    assert property (@(posedge clk) disable iff (!rst_n)
        preset_load |=> coef[k] == amq_t1l_preset_pkg::PRESETS[$past(
        preset_class
    )].ffe[k]);
  end

  // An update lands only in the pass of a strobe frame with a usable error, within that frame
  assert property (@(posedge clk) disable iff (!rst_n) coef_update != '0 |-> adapt_ffe && !freeze);
  assert property (@(posedge clk) disable iff (!rst_n) coef_update != '0 |-> started_now);

  // At most two taps per cycle, and one per pass in the tracking gear
  assert property (@(posedge clk) disable iff (!rst_n) $countones(coef_update) <= 2);
  assert property (@(posedge clk) disable iff (!rst_n) single_now |-> pass_updates + $countones(
      coef_update
  ) <= 1);

  // A squash drops every update in flight and keeps the engine still for three frames
  assert property (@(posedge clk) disable iff (!rst_n) squash |-> coef_update == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      squash |=> (coef_update == '0) [* FRAME_GAP]);

endmodule

bind amq_t1l_ffe amq_t1l_ffe_checker u_ffe_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot        (sample.slot),
    .aligned     (sample.aligned),
    .strobe      (ctrl.strobe),
    .error_valid (decision.valid),
    .adapt_ffe   (ctrl.adapt_ffe),
    .gear        (ctrl.gear),
    .preset_load (ctrl.preset_load),
    .preset_class(ctrl.preset_class),
    .flush       (ctrl.flush),
    .freeze      (regbus.cfg.freeze),
    .update_stop (regbus.update_stop),
    .tap_write   (regbus.tap_write),
    .tap_index   (regbus.tap_index),
    .f_valid     (equalized.f_valid),
    .coef_update (coef_update),
    .coef        (regbus.ffe_coef)
);
