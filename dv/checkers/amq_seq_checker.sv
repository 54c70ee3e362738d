// Sequencer invariants

module amq_seq_checker
  import amq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input state_e                  state,
    input gear_e                   gear,
    input logic                    lock,
    input logic                    init,
    input logic                    restart,
    input logic                    preset_load,
    input logic                    blind_timeout_hit,
    input logic                    classes_exhausted,
    input logic                    signal_detect,
    input logic                    enable,
    input logic      [DWELL_W-1:0] loss_holdoff,
    input logic                    tr_hold_start,
    input logic                    dec_enable,
    input logic                    cells_free,
    input logic                    ev_lock_gained,
    input logic                    ev_lock_lost,
    input logic                    ev_signal_lost,
    input logic                    ev_retrain,
    // adaptation gating
    input logic                    strobe,
    input logic                    adapt_eq,
    input logic                    adapt_level,
    input logic                    freeze,
    input logic                    run_active,
    input logic      [  CELLS-1:0] cell_pullin,
    // alarm
    input mse_t                    mse,
    input mse_t                    mse_alarm,
    input logic      [DWELL_W-1:0] alarm_dwell,
    input logic      [DWELL_W-1:0] alarm_release,
    input logic      [DWELL_W-1:0] blind_timeout,
    // activity
    input logic                    activity_ok,
    input logic                    activity_loss,
    // pruning
    input logic                    prune_en,
    input tap_mask_t               live_mask,
    input logic                    prune_pass,
    input logic                    check_end,
    input logic                    check_fail,
    input logic                    agc_step,
    input logic                    burst,
    input logic      [       15:0] hold_length,
    input logic      [DWELL_W-1:0] prune_readapt,
    input logic      [DWELL_W-1:0] prune_settle,
    input logic      [        3:0] prune_average,
    input mse_t                    prune_guard,
    input logic      [       30:0] reference_sum,
    input gear_e                   eq_gear
);

  function automatic logic legal_transition(state_e from, state_e to);
    if (from == to) return 1'b1;
    if (to == ST_IDLE) return 1'b1;
    case (from)
      ST_IDLE:  return to == ST_AGC;
      ST_AGC:   return (to == ST_BLIND) || (to == ST_MANUAL);
      ST_BLIND: return (to == ST_TRAIN) || (to == ST_AGC);
      ST_TRAIN: return to == ST_TRACK;
      ST_TRACK: return to == ST_BLIND;
      default:  return 1'b0;
    endcase
  endfunction

  state_e                  previous_state;
  logic                    previous_restart;
  logic                    previous_timeout;
  logic                    previous_activity_ok;
  logic                    previous_prune_pass;
  logic                    previous_check_fail;
  logic                    previous_prune_en;
  tap_mask_t               previous_live_mask;
  logic                    entered_idle;
  logic                    previous_signal_detect;
  logic                    loss_entry;
  logic                    waiting;
  logic      [DWELL_W-1:0] wait_count;
  logic      [  DWELL_W:0] wait_limit;
  logic                    entered_blind;
  logic                    entered_track;
  logic                    left_track;

  // Alarm count, release run and the retrain bound
  logic      [  DWELL_W:0] alarm_run;
  logic      [  DWELL_W:0] alarm_run_plus;
  logic      [  DWELL_W:0] alarm_limit;
  logic                    alarm_above;
  logic                    alarm_condition;
  logic                    alarm_due;
  logic      [  DWELL_W:0] below_run;
  logic      [  DWELL_W:0] release_limit;
  logic                    released;

  // Cycles of one round of BLIND classes
  logic      [DWELL_W+2:0] round_count;
  logic      [DWELL_W+2:0] round_bound;
  logic      [DWELL_W+2:0] round_timeout;
  logic      [DWELL_W-1:0] previous_blind_timeout;
  logic                    round_reconfigured;

  // Prune window, counted here from the disturbances themselves
  logic      [       15:0] hold_count;
  logic                    window_void;
  logic                    window_clean;
  logic      [DWELL_W+1:0] clean_count;
  logic      [DWELL_W+1:0] clean_count_plus;
  logic      [DWELL_W+1:0] settle_end;
  logic      [DWELL_W+1:0] window_limit;
  logic      [       30:0] measure_sum;
  logic      [       30:0] measure_total;
  logic      [       31:0] measure_limit;
  tap_mask_t               pruned_taps;
  tap_mask_t               taps_back;
  logic                    stays_in_policy;

  // Keep the previous cycle
  always_ff @(posedge clk) begin
    previous_state         <= state;
    previous_restart       <= restart;
    previous_timeout       <= blind_timeout_hit;
    previous_activity_ok   <= activity_ok;
    previous_prune_pass    <= prune_pass;
    previous_check_fail    <= check_fail;
    previous_prune_en      <= prune_en;
    previous_live_mask     <= live_mask;
    previous_signal_detect <= signal_detect;
  end

  // Count a BLIND round, four timeouts at most with a timeout of 0 acting as 1
  assign round_timeout = (blind_timeout == '0) ? (DWELL_W + 3)'(1) : (DWELL_W + 3)'(blind_timeout);
  assign round_bound   = round_timeout << 2;

  always_ff @(posedge clk) begin
    previous_blind_timeout <= blind_timeout;
    if (!rst_n || (state != ST_BLIND)) begin
      round_count <= '0;
      round_reconfigured <= 1'b0;
    end else begin
      round_count <= round_count + 1'b1;
      if (blind_timeout != previous_blind_timeout) round_reconfigured <= 1'b1;
    end
  end

  // Skip a round in which software changed the timeout
  a_blind_round :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_BLIND) && !round_reconfigured && (blind_timeout == previous_blind_timeout)
        |-> round_count < round_bound);

  assign entered_idle = (state == ST_IDLE) && ((previous_state != ST_IDLE) || previous_restart);
  assign entered_blind = (state == ST_BLIND) && (previous_state != ST_BLIND);
  assign entered_track = (state == ST_TRACK) && (previous_state != ST_TRACK);
  assign left_track = (state != ST_TRACK) && (previous_state == ST_TRACK);

  // Follow the IDLE wait after a loss that signal detect did not see
  assign loss_entry = entered_idle && ev_signal_lost && previous_signal_detect;
  assign wait_limit = (loss_holdoff == '0) ? (DWELL_W + 1)'(1) : {1'b0, loss_holdoff};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      wait_count <= '0;
    end else if (loss_entry && signal_detect && enable && !restart) begin
      waiting <= 1'b1;
      wait_count <= DWELL_W'(1);
    end else if (!signal_detect || !enable || restart || (state != ST_IDLE)) begin
      waiting <= 1'b0;
      wait_count <= '0;
    end else if (waiting && !(&wait_count)) begin
      wait_count <= wait_count + DWELL_W'(1);
    end
  end

  // Count TRACK symbols from the first one above the alarm threshold until
  // ALARM_RELEASE symbols in a row are at or below it
  assign alarm_above = (state == ST_TRACK) && (mse > mse_alarm);
  assign release_limit = (alarm_release == '0) ? (DWELL_W + 1)'(1) : {1'b0, alarm_release};
  assign released = !alarm_above && (below_run + (DWELL_W + 1)'(1) >= release_limit);
  assign alarm_condition = alarm_above || ((state == ST_TRACK) && (alarm_run != '0) && !released);
  assign alarm_run_plus = alarm_run + (DWELL_W + 1)'(1);
  assign alarm_limit = (alarm_dwell == '0) ? (DWELL_W + 1)'(1) : {1'b0, alarm_dwell};
  assign alarm_due = alarm_condition && (alarm_run_plus >= alarm_limit);

  always_ff @(posedge clk) begin
    if (!rst_n || !alarm_condition) alarm_run <= '0;
    else if (!alarm_run_plus[DWELL_W]) alarm_run <= alarm_run_plus;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !alarm_condition || alarm_above) below_run <= '0;
    else if (!below_run[DWELL_W]) below_run <= below_run + (DWELL_W + 1)'(1);
  end

  // Follow the timing hold and count clean window symbols since the last pass or void
  always_ff @(posedge clk) begin
    if (!rst_n) hold_count <= '0;
    else if (tr_hold_start) hold_count <= hold_length;
    else if (hold_count != '0) hold_count <= hold_count - 16'd1;
  end

  assign window_void = (|cell_pullin) || agc_step || tr_hold_start || (hold_count != '0);
  assign window_clean = !window_void && !burst;
  assign clean_count_plus = clean_count + (DWELL_W + 2)'(1);
  assign settle_end = ((prune_readapt == '0) ? (DWELL_W + 2)'(1) : (DWELL_W + 2)'(prune_readapt)) +
      ((prune_settle == '0) ? (DWELL_W + 2)'(1) : (DWELL_W + 2)'(prune_settle));
  assign window_limit = settle_end + ((DWELL_W + 2)'(1) << prune_average);

  always_ff @(posedge clk) begin
    if (!rst_n || prune_pass || window_void) clean_count <= '0;
    else if (window_clean && !clean_count_plus[DWELL_W+1]) clean_count <= clean_count_plus;
  end

  // Sum the MSE over the clean symbols after the settle part
  always_ff @(posedge clk) begin
    if (!rst_n || prune_pass || window_void || check_end) measure_sum <= '0;
    else if (window_clean && (clean_count >= settle_end)) measure_sum <= measure_sum + 31'(mse);
  end

  assign measure_total = measure_sum + 31'(mse);
  assign measure_limit = 32'(reference_sum) + (32'(prune_guard) << prune_average);

  // Record the taps of each step
  always_ff @(posedge clk) begin
    if (!rst_n) pruned_taps <= '0;
    else if (previous_prune_pass) pruned_taps <= previous_live_mask & ~live_mask;
  end

  assign taps_back = live_mask & ~previous_live_mask;
  assign stays_in_policy = (state == ST_TRACK) && (previous_state == ST_TRACK) && prune_en &&
      previous_prune_en;

  // State encoding and transitions
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {ST_IDLE, ST_AGC, ST_BLIND, ST_TRAIN, ST_TRACK, ST_MANUAL});

  a_legal_transition :
  assert property (@(posedge clk) disable iff (!rst_n) legal_transition(previous_state, state));

  // Lock and gear follow TRACK
  a_lock_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) lock == (state == ST_TRACK));

  a_gear_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) (gear == GEAR_TRACK) == (state == ST_TRACK));

  // Retrain at the end of the alarm dwell at the latest
  a_retrain_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    alarm_due |=> state inside {ST_BLIND, ST_IDLE});

  a_retrain_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) ev_retrain |-> previous_state == ST_TRACK);

  // Preset load only on entering BLIND or on a BLIND timeout
  a_preset_load_where :
  assert property (@(posedge clk) disable iff (!rst_n)
    preset_load |-> (state == ST_BLIND) && (entered_blind || previous_timeout));

  a_preset_load_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entered_blind |-> preset_load);

  // Init exactly on entering IDLE, a restart in IDLE included
  a_init_on_idle_entry :
  assert property (@(posedge clk) disable iff (!rst_n) init == entered_idle);

  // Timing hold on every preset load, the gear change into TRACK and every prune pass
  a_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    tr_hold_start == (preset_load || entered_track || previous_prune_pass));

  // Lock and retrain events
  a_lock_gained :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lock_gained == entered_track);

  a_lock_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lock_lost == left_track);

  a_retrain :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_retrain == (left_track && (state == ST_BLIND)));

  // Decisions and cells by state
  a_dec_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_enable == (state inside {ST_TRAIN, ST_TRACK, ST_MANUAL}));

  a_cells_free :
  assert property (@(posedge clk) disable iff (!rst_n) cells_free == (state == ST_IDLE));

  // Update strobe and adaptation gating
  a_strobe_outside_track :
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_TRACK |-> strobe);

  a_adapt_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    freeze || run_active || (|cell_pullin) || !(state inside {ST_BLIND, ST_TRAIN, ST_TRACK})
        |-> !adapt_eq && !adapt_level);

  // Handover and lock need a good last window, a loss in a valid state drops the link
  a_handover_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_TRAIN) && (previous_state == ST_BLIND) |-> previous_activity_ok);

  a_lock_active :
  assert property (@(posedge clk) disable iff (!rst_n) entered_track |-> previous_activity_ok);

  a_activity_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    activity_loss && (state inside {ST_TRAIN, ST_TRACK, ST_MANUAL}) |=>
        (state == ST_IDLE) && ev_signal_lost);

  // A round without handover ends in IDLE while the last window is bad
  a_round_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_BLIND) && blind_timeout_hit && classes_exhausted && !activity_ok |=>
        (state == ST_IDLE) && ev_signal_lost);

  // IDLE holds for the hold-off after such a loss
  a_loss_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_IDLE) && waiting && ({1'b0, wait_count} + (DWELL_W + 1)'(1) < wait_limit) |=>
        state == ST_IDLE);

  // Every tap live outside TRACK, the cursor always
  a_live_outside_track :
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_TRACK |-> live_mask == '1);

  a_cursor_live :
  assert property (@(posedge clk) disable iff (!rst_n) live_mask[FFE_CURSOR]);

  // A check decides after exactly the three parts of clean symbols, none of them void
  a_check_full_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_end |-> window_clean && (clean_count_plus == window_limit));

  a_check_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_end |-> check_fail == (32'(measure_total) > measure_limit));

  // Equalizer steps of the acquisition gear outside TRACK
  a_eq_gear :
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_TRACK |-> eq_gear == GEAR_ACQ);

  // Taps come back inside TRACK only on a failed check, and exactly those of the pass
  a_restore_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    stays_in_policy && (taps_back != '0) |-> previous_check_fail);

  a_restore_pass_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
    stays_in_policy && previous_check_fail |-> taps_back == pruned_taps);

  a_prune_live_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_prune_pass |-> (live_mask & ~previous_live_mask) == '0);

endmodule

bind amq_seq amq_seq_checker u_seq_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .state            (state),
    .gear             (ctrl.gear),
    .lock             (lock),
    .init             (ctrl.init),
    .restart          (regbus.restart),
    .preset_load      (ctrl.preset_load),
    .blind_timeout_hit(blind_timeout_hit),
    .classes_exhausted(classes_exhausted),
    .signal_detect    (ctrl.signal_detect),
    .enable           (regbus.cfg.enable),
    .loss_holdoff     (regbus.cfg.loss_holdoff),
    .tr_hold_start    (ctrl.tr_hold_start),
    .dec_enable       (ctrl.dec_enable),
    .cells_free       (ctrl.cells_free),
    .ev_lock_gained   (regbus.ev_lock_gained),
    .ev_lock_lost     (regbus.ev_lock_lost),
    .ev_signal_lost   (regbus.ev_signal_lost),
    .ev_retrain       (regbus.ev_retrain),
    .strobe           (ctrl.strobe),
    .adapt_eq         (ctrl.adapt_eq),
    .adapt_level      (ctrl.adapt_level),
    .freeze           (regbus.cfg.freeze),
    .run_active       (ctrl.run_active),
    .cell_pullin      (ctrl.cell_pullin),
    .mse              (regbus.mse),
    .mse_alarm        (regbus.cfg.mse_alarm),
    .alarm_dwell      (regbus.cfg.alarm_dwell),
    .alarm_release    (regbus.cfg.alarm_release),
    .blind_timeout    (regbus.cfg.blind_timeout),
    .activity_ok      (activity_ok),
    .activity_loss    (activity_loss),
    .prune_en         (regbus.cfg.prune_en),
    .live_mask        (ctrl.live_mask),
    .prune_pass       (prune_pass),
    .check_end        (u_prune.check_end),
    .check_fail       (u_prune.check_fail),
    .agc_step         (ctrl.agc_step),
    .burst            (ctrl.burst),
    .hold_length      (regbus.cfg.tr_hold_len),
    .prune_readapt    (regbus.cfg.prune_readapt),
    .prune_settle     (regbus.cfg.prune_settle),
    .prune_average    (regbus.cfg.prune_average),
    .prune_guard      (regbus.cfg.prune_guard),
    .reference_sum    (u_prune.reference_sum),
    .eq_gear          (ctrl.eq_gear)
);
