// Front-end checker

module amq_fe_checker
  import amq_pkg::*;
#(
    parameter int OFFSET_W = 32,
    parameter int GAIN_W   = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    // sequencer and configuration
    input state_e                state,
    input logic                  init,
    input logic                  agc_run,
    input logic                  agc_track,
    input logic                  agc_en,
    input logic                  strobe,
    input logic                  blw_run,
    input logic   [        15:0] run_holdoff,
    // decision broadcast
    input logic                  dec_valid,
    input logic                  dec_adapt_ok,
    input symbol_t               dec_symbol,
    input eq_t                   dec_error,
    input level_t                dec_level,
    input logic   [ SHIFT_W-1:0] mu_gain_slow,
    input logic   [ SHIFT_W-1:0] corner_a,
    input logic   [ SHIFT_W-1:0] corner_b,
    // front-end outputs
    input logic   [   PGA_W-1:0] pga_gain,
    input logic                  agc_step,
    input logic                  agc_limit,
    input logic                  agc_settled,
    input logic                  signal_detect,
    input logic                  blw_fast,
    input logic                  run_active,
    input logic   [   PGA_W-1:0] regbus_pga_gain,
    input logic                  regbus_signal_detect,
    input logic                  regbus_blw_fast,
    input logic                  regbus_run_flag,
    // internal state
    input logic   [OFFSET_W-1:0] offset_estimate,
    input logic   [  GAIN_W-1:0] gain_factor,
    input logic                  gain_unity,
    input logic   [   PGA_W-1:0] lock_code,
    input logic                  track_on,
    input logic   [BLW_STATE_W-1:0] blw_lowpass,
    input logic   [BLW_GAIN_W-1:0] blw_gain,
    input logic   [BLW_TRIM_W-1:0] blw_trim,
    input logic                  blw_update,
    input logic   [ SHIFT_W-1:0] blw_gain_shift,
    input logic                  run_flag,
    input logic   [        15:0] holdoff_count,
    input logic                  swing
);

  localparam logic [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(1024);
  localparam logic [GAIN_W-1:0] GAIN_LOWEST = GAIN_W'(408);
  localparam logic [GAIN_W-1:0] GAIN_HIGHEST = GAIN_W'(2572);

  // Minimum distance between two steps: the PGA latency, the discarded
  // samples and a one-symbol window.
  localparam int STEP_SPACING = PGA_LAT + 3;

  // Keep the previous cycle's code and permission
  logic [PGA_W-1:0] previous_gain;
  logic previous_allowed;

  always_ff @(posedge clk) begin
    previous_gain <= pga_gain;
    previous_allowed <= agc_en && (agc_run || agc_track);
  end

  // Gain code moves one code at a time
  a_gain_one_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pga_gain != previous_gain) |->
      (pga_gain == previous_gain + PGA_W'(1)) || (pga_gain == previous_gain - PGA_W'(1)));

  // Step pulse marks exactly the code changes
  a_step_marks_change :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step == (pga_gain != previous_gain));

  // Steps only where the AGC may run
  a_step_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step |-> previous_allowed);

  // Steps keep their distance
  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step |=> !agc_step [* STEP_SPACING - 1]);

  // Limit event only at the ends of the range or of the tracking span, never with a step
  localparam int TRACK_SPAN = 8;

  logic signed [PGA_W:0] lock_distance;

  assign lock_distance = $signed({1'b0, pga_gain}) - $signed({1'b0, lock_code});

  a_limit_at_range_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_limit |-> !agc_step && ((pga_gain == '0) || (pga_gain == '1) ||
      (track_on && ((lock_distance == TRACK_SPAN) || (lock_distance == -TRACK_SPAN)))));

  // Tracking keeps the code within the compensation table
  a_track_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      (agc_track && track_on) |-> (lock_distance <= TRACK_SPAN) && (lock_distance >= -TRACK_SPAN));

  // Settled drops on a step and outside AGC behaviour
  a_settled_cleared_by_step :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step |-> !agc_settled);

  a_settled_only_in_agc :
  assert property (@(posedge clk) disable iff (!rst_n) !agc_run |=> !agc_settled);

  // Offset frozen in IDLE and in the fast BLW gear, cleared by init
  logic [OFFSET_W-1:0] previous_offset;
  logic previous_frozen;
  logic previous_init;

  always_ff @(posedge clk) begin
    previous_offset <= offset_estimate;
    previous_frozen <= !init && ((state == ST_IDLE) || blw_fast);
    previous_init   <= init;
  end

  a_offset_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_frozen |-> (offset_estimate == previous_offset));

  a_offset_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) previous_init |-> (offset_estimate == '0));

  // Compensation factor is one outside tracking and stays inside the table
  a_unity_outside_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) !agc_track |-> ##2 gain_unity);

  a_unity_flag :
  assert property (@(posedge clk) disable iff (!rst_n) gain_unity |-> (gain_factor == GAIN_UNITY));

  a_factor_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gain_factor >= GAIN_LOWEST) && (gain_factor <= GAIN_HIGHEST));

  // Fast BLW gear in acquisition only, while the estimator runs
  a_blw_gear :
  assert property (@(posedge clk) disable iff (!rst_n)
      blw_fast == (blw_run && ((state == ST_BLIND) || (state == ST_TRAIN))));

  // Gain and trim write two cycles after a used symbol of their gear
  logic blw_take;
  logic [1:0] blw_take_delayed;

  assign blw_take = dec_valid && dec_adapt_ok && blw_run && (blw_fast || strobe);

  always_ff @(posedge clk) begin
    if (init) blw_take_delayed <= '0;
    else blw_take_delayed <= {blw_take_delayed[0], blw_take};
  end

  a_blw_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init && !$past(init) |-> (blw_update == blw_take_delayed[1]));

  // Gain and trim move only on their enable, the low-pass only on a valid symbol
  logic [BLW_STATE_W-1:0] previous_lowpass;
  logic [BLW_GAIN_W-1:0] previous_blw_gain;
  logic [BLW_TRIM_W-1:0] previous_trim;
  logic previous_blw_update;
  logic previous_lowpass_move;

  always_ff @(posedge clk) begin
    previous_lowpass <= blw_lowpass;
    previous_blw_gain <= blw_gain;
    previous_trim <= blw_trim;
    previous_blw_update <= blw_update;
    previous_lowpass_move <= dec_valid && blw_run;
  end

  a_blw_coefficients_on_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      !previous_init && !previous_blw_update |->
      (blw_gain == previous_blw_gain) && (blw_trim == previous_trim));

  a_blw_lowpass_on_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      !previous_init && !previous_lowpass_move |-> (blw_lowpass == previous_lowpass));

  a_blw_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_init |-> (blw_lowpass == '0) && (blw_gain == BLW_GAIN_INIT) && (blw_trim == '0));

  // Low-pass state stays within one LSB of [-1, 1] while both shifts are set
  localparam logic signed [BLW_STATE_W-1:0] LOWPASS_ONE = BLW_STATE_W'(1 << BLW_STATE_FRAC);

  a_blw_lowpass_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (corner_a != '0) && (corner_b != '0) |->
      ($signed(blw_lowpass) <= LOWPASS_ONE) && ($signed(blw_lowpass) >= -LOWPASS_ONE - 1));

  // Reference low-pass step, with the level error of the outer decisions
  // taken out before a decision is judged
  int reference_bias;
  int reference_mean;
  int reference_centred;
  int reference_magnitude;
  longint reference_gap;
  longint reference_step;
  longint reference_next;
  logic reference_doubtful;
  logic [BLW_STATE_W-1:0] reference_lowpass;

  assign reference_mean = reference_bias >>> BLW_BIAS_SHIFT;
  assign reference_centred = int'(dec_error) - int'(dec_symbol) * reference_mean;
  assign reference_magnitude = (reference_centred < 0) ? -reference_centred : reference_centred;
  assign reference_doubtful = 4 * reference_magnitude >= int'(dec_level);
  assign reference_gap = (reference_doubtful ? 64'sd0 : longint'(dec_symbol) <<< BLW_STATE_FRAC) -
      longint'($signed(blw_lowpass));
  assign reference_step = ((corner_a == '0) ? 64'sd0 : reference_gap >>> corner_a) +
      ((corner_b == '0) ? 64'sd0 : reference_gap >>> corner_b);
  assign reference_next = longint'($signed(blw_lowpass)) + reference_step;

  always_ff @(posedge clk) begin
    if (!rst_n || init) reference_bias <= 0;
    else if (dec_valid && dec_adapt_ok && blw_run && (dec_symbol != SYM_ZERO))
      reference_bias <= reference_bias + int'(dec_symbol) * int'(dec_error) -
          (reference_bias >>> BLW_BIAS_SHIFT);
    reference_lowpass <= BLW_STATE_W'(reference_next);
  end

  a_blw_lowpass_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !previous_init && previous_lowpass_move |-> (blw_lowpass == reference_lowpass));

  // Slow gain step scaled by the strobe spacing in powers of two
  int strobe_spacing;
  int spacing_log;
  int slow_shift;

  always_ff @(posedge clk) begin
    if (!rst_n || init) strobe_spacing <= 1;
    else if (dec_valid && strobe) strobe_spacing <= 1;
    else if (dec_valid && (strobe_spacing < 255)) strobe_spacing <= strobe_spacing + 1;
  end

  always_comb begin
    spacing_log = 0;
    for (int i = 1; i < 8; i++) if (strobe_spacing >= (1 << i)) spacing_log = i;
  end

  assign slow_shift = (int'(mu_gain_slow) > spacing_log) ? int'(mu_gain_slow) - spacing_log : 0;

  a_blw_gain_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      blw_take && !blw_fast |-> (int'(blw_gain_shift) == slow_shift));

  // Run activity is the flag or the hold-off outside a tone swing, and the hold-off counts down
  // by one
  a_run_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_active == (!swing && (run_flag || (holdoff_count != '0))));

  // A swing starts only as the flag rises
  a_swing_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(swing) |-> run_flag && $past(!run_flag));

  // A flag held for 32 cycles is reported from the next cycle
  a_long_flag_reported :
  assert property (@(posedge clk) disable iff (!rst_n || init) run_flag [* 33] |-> run_active);

  a_holdoff_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      run_flag
  ) |-> (holdoff_count == $past(
      run_holdoff
  )));

  a_holdoff_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!run_flag && (holdoff_count != '0) && !init) |=>
      (holdoff_count == $past(
      holdoff_count
  ) - 16'd1) || run_flag);

  // Register bus mirrors the ports
  a_regbus_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regbus_pga_gain == pga_gain) && (regbus_signal_detect == signal_detect) &&
      (regbus_blw_fast == blw_fast) && (regbus_run_flag == run_active));

endmodule

bind amq_fe amq_fe_checker u_fe_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .state               (ctrl.state),
    .init                (ctrl.init),
    .agc_run             (ctrl.agc_run),
    .agc_track           (ctrl.agc_track),
    .agc_en              (regbus.cfg.agc_en),
    .strobe              (ctrl.strobe),
    .blw_run             (ctrl.blw_run),
    .run_holdoff         (regbus.cfg.run_holdoff),
    .dec_valid           (dec.valid),
    .dec_adapt_ok        (dec.adapt_ok),
    .dec_symbol          (dec.symbol),
    .dec_error           (dec.error),
    .dec_level           (dec.level),
    .mu_gain_slow        (regbus.cfg.mu_blw_gain_slow),
    .corner_a            (regbus.cfg.blw_corner_a),
    .corner_b            (regbus.cfg.blw_corner_b),
    .pga_gain            (pga_gain),
    .agc_step            (agc_step),
    .agc_limit           (agc_limit),
    .agc_settled         (agc_settled),
    .signal_detect       (signal_detect),
    .blw_fast            (blw_fast),
    .run_active          (ctrl.run_active),
    .regbus_pga_gain     (regbus.pga_gain),
    .regbus_signal_detect(regbus.signal_detect),
    .regbus_blw_fast     (regbus.blw_fast),
    .regbus_run_flag     (regbus.run_flag),
    .offset_estimate     (offset_estimate),
    .gain_factor         (gain_factor),
    .gain_unity          (gain_unity),
    .lock_code           (u_agc.lock_code),
    .track_on            (u_agc.track_on),
    .blw_lowpass         (u_blw.lowpass),
    .blw_gain            (u_blw.gain),
    .blw_trim            (u_blw.trim),
    .blw_update          (u_blw.blw_update),
    .blw_gain_shift      (u_blw.gain_shift),
    .run_flag            (u_run.run_flag),
    .holdoff_count       (u_run.holdoff_count),
    .swing               (u_run.swing)
);
