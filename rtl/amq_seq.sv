// Startup and gear sequencer

module amq_seq
  import amq_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           amq_dec_if.sink dec,
           amq_ctrl_if.seq ctrl,
           amq_reg_if.seq  regbus,
    output logic           lock
);

  state_e                  state;
  state_e                  state_next;
  logic                    state_change;
  logic                    enter_idle;
  logic                    leave_track;
  logic                    enter_track;
  logic                    signal_lost;
  logic                    idle_request;
  logic                    round_lost;
  logic                    loss_wait;
  logic                    loss_wait_set;
  logic                    loss_wait_clear;
  logic      [DWELL_W-1:0] holdoff_count;
  logic      [DWELL_W-1:0] holdoff_count_plus;
  logic                    holdoff_count_enable;
  logic                    holdoff_done;
  logic                    may_leave_idle;

  logic                    load_preset;
  logic                    start_round;
  logic      [CLASS_W-1:0] gain_class;
  logic      [CLASS_W-1:0] class_next;
  logic      [CLASS_W-1:0] next_retry_class;
  logic      [CLASS_W-1:0] cable_class;
  logic      [CLASS_W-1:0] first_class;
  logic                    classes_exhausted;

  logic                    restart_counters;
  logic                    dwell_condition;
  logic      [DWELL_W-1:0] dwell_limit;
  logic      [DWELL_W-1:0] dwell_count;
  logic      [DWELL_W-1:0] dwell_count_plus;
  logic      [DWELL_W-1:0] dwell_count_next;
  logic                    dwell_count_enable;
  logic                    dwell_done;

  logic                    alarm_above;
  logic                    alarm_counting;
  logic                    alarm_release;
  logic      [DWELL_W-1:0] release_count;
  logic      [DWELL_W-1:0] release_count_plus;
  logic                    release_count_enable;

  logic      [DWELL_W-1:0] symbols_in_state;
  logic      [DWELL_W-1:0] symbols_in_state_plus;
  logic                    symbols_in_state_enable;
  logic                    blind_timeout_hit;
  logic                    settled;

  logic      [        7:0] decimation_count;
  logic      [        8:0] decimation_count_plus;
  logic                    decimation_wrap;
  logic                    decimation_enable;
  logic                    strobe;

  logic                    adapting_state;
  logic                    adapt_allowed;
  logic                    agc_track;
  logic                    retrain_pulse;

  logic                    activity_clear;
  logic                    activity_loss;
  logic                    activity_ok;
  logic                    activity_lost;

  logic                    prune_enable;
  logic                    prune_start;
  logic                    prune_pass;
  logic                    prune_readapt;
  logic                    prune_done;
  logic                    prune_running;
  tap_mask_t               live_mask;

  // The BLW gear and the rest of the broadcast are not needed here
  logic                    unused_inputs;

  assign unused_inputs = ^{ctrl.blw_fast, ctrl.burst, dec.slicer_in, dec.error, dec.erase,
                           dec.level};

  // Count outer decisions and order violations of the broadcast
  assign activity_clear = (state == ST_IDLE) || (state == ST_AGC);

  amq_seq_activity u_activity (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (activity_clear),
      .valid      (dec.valid),
      .symbol     (dec.symbol),
      .violation  (ctrl.order_violation),
      .dwell      (regbus.cfg.activity_dwell),
      .minimum    (regbus.cfg.activity_min),
      .maximum    (regbus.cfg.activity_max),
      .order_limit(regbus.cfg.order_limit),
      .loss_dwell (regbus.cfg.loss_dwell),
      .activity_ok(activity_ok),
      .loss       (activity_loss)
  );

  // Return to IDLE on signal detect loss, on bad windows for the loss dwell,
  // or at the end of a BLIND round without handover while the last window is bad
  assign activity_lost = activity_loss &&
      ((state == ST_TRAIN) || (state == ST_TRACK) || (state == ST_MANUAL));
  assign round_lost = blind_timeout_hit && classes_exhausted && !activity_ok;
  assign signal_lost = (state != ST_IDLE) && (!ctrl.signal_detect || activity_lost || round_lost);
  assign idle_request = !regbus.cfg.enable || regbus.restart || signal_lost ||
      ((state == ST_MANUAL) && !regbus.cfg.manual);

  // A restart while already in IDLE counts as a new entry, so the adaptive
  // state is initialized again.
  assign enter_idle = idle_request && ((state != ST_IDLE) || regbus.restart);

  // Pick the cable class from the settled gain
  always_comb begin
    if (regbus.cfg.class_force) begin
      gain_class = regbus.cfg.class_forced;
    end else if (regbus.pga_gain < regbus.cfg.class_gain1) begin
      gain_class = CLASS_W'(0);
    end else if (regbus.pga_gain < regbus.cfg.class_gain2) begin
      gain_class = CLASS_W'(1);
    end else if (regbus.pga_gain < regbus.cfg.class_gain3) begin
      gain_class = CLASS_W'(2);
    end else begin
      gain_class = CLASS_W'(3);
    end
  end

  // Step to the next class after a timeout. The class index wraps modulo
  // CLASSES on purpose.
  assign next_retry_class  = cable_class + CLASS_W'(1);
  assign classes_exhausted = (next_retry_class == first_class);

  // Compare the MSE against the dwell threshold of the state
  always_comb begin
    case (state)
      ST_BLIND: begin
        dwell_condition = regbus.mse < regbus.cfg.mse_handover;
        dwell_limit = regbus.cfg.handover_dwell;
      end
      ST_TRAIN: begin
        dwell_condition = regbus.mse < regbus.cfg.mse_lock;
        dwell_limit = regbus.cfg.lock_dwell;
      end
      ST_TRACK: begin
        dwell_condition = alarm_counting;
        dwell_limit = regbus.cfg.alarm_dwell;
      end
      default: begin
        dwell_condition = 1'b0;
        dwell_limit = '0;
      end
    endcase
  end

  // Keep the alarm count through dips of the MSE shorter than ALARM_RELEASE.
  // A link that has lost its timing lock point turns the phase through the
  // good region, and the MSE falls below the alarm for a while on every turn.
  assign alarm_above = (state == ST_TRACK) && (regbus.mse > regbus.cfg.mse_alarm);
  assign release_count_plus = (&release_count) ? release_count : release_count + DWELL_W'(1);
  assign alarm_release = !alarm_above && (release_count_plus >= regbus.cfg.alarm_release);
  assign alarm_counting = alarm_above ||
      ((state == ST_TRACK) && (dwell_count != '0) && !alarm_release);

  // Count with saturation, a limit of 0 acts as 1
  assign dwell_count_plus = (&dwell_count) ? dwell_count : dwell_count + DWELL_W'(1);
  assign dwell_done = dwell_condition && (dwell_count_plus >= dwell_limit);

  assign symbols_in_state_plus = (&symbols_in_state) ? symbols_in_state :
      symbols_in_state + DWELL_W'(1);
  assign blind_timeout_hit = (state == ST_BLIND) &&
      (symbols_in_state_plus >= regbus.cfg.blind_timeout);
  assign settled = symbols_in_state >= regbus.cfg.settle_dwell;

  // Hold IDLE after a loss that signal detect did not see. A drop of signal
  // detect ends the wait, because a new cable then starts at once.
  assign loss_wait_set = activity_lost || round_lost;
  assign loss_wait_clear = !ctrl.signal_detect || !regbus.cfg.enable || regbus.restart ||
      (state != ST_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) loss_wait <= 1'b0;
    else if (loss_wait_set) loss_wait <= 1'b1;
    else if (loss_wait_clear && loss_wait) loss_wait <= 1'b0;
  end

  // Count the wait, a hold-off of 0 acts as 1
  assign holdoff_count_plus = (&holdoff_count) ? holdoff_count : holdoff_count + DWELL_W'(1);
  assign holdoff_done = holdoff_count_plus >= regbus.cfg.loss_holdoff;
  assign holdoff_count_enable = loss_wait || (holdoff_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) holdoff_count <= '0;
    else if (holdoff_count_enable) holdoff_count <= loss_wait ? holdoff_count_plus : '0;
  end

  assign may_leave_idle = ctrl.signal_detect && (!loss_wait || holdoff_done);

  // Next state
  always_comb begin
    state_next  = state;
    load_preset = 1'b0;
    start_round = 1'b0;
    class_next  = cable_class;

    if (idle_request) begin
      state_next = ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (may_leave_idle) begin
            state_next = ST_AGC;
          end
        end

        ST_AGC: begin
          if (ctrl.agc_settled) begin
            if (regbus.cfg.manual) begin
              state_next = ST_MANUAL;
            end else begin
              state_next  = ST_BLIND;
              load_preset = 1'b1;
              start_round = 1'b1;
              class_next  = gain_class;
            end
          end
        end

        ST_BLIND: begin
          if (dwell_done && activity_ok) begin
            state_next = ST_TRAIN;
          end else if (blind_timeout_hit) begin
            if (classes_exhausted) begin
              state_next = ST_AGC;
            end else begin
              load_preset = 1'b1;
              class_next  = next_retry_class;
            end
          end
        end

        ST_TRAIN: begin
          if (dwell_done && activity_ok) begin
            state_next = ST_TRACK;
          end
        end

        ST_TRACK: begin
          if (dwell_done) begin
            state_next  = ST_BLIND;
            load_preset = 1'b1;
            start_round = 1'b1;
            class_next  = gain_class;
          end
        end

        // Leave MANUAL only through IDLE
        ST_MANUAL: begin
        end

        default: begin
          state_next = ST_IDLE;
        end
      endcase
    end
  end

  assign state_change = state_next != state;
  assign enter_track = (state_next == ST_TRACK) && (state != ST_TRACK);
  assign leave_track = (state == ST_TRACK) && (state_next != ST_TRACK);

  // Clear the dwell and state counters on every state entry and preset load
  assign restart_counters = state_change || load_preset;

  always_comb begin
    if (restart_counters || !dwell_condition) begin
      dwell_count_next = '0;
    end else begin
      dwell_count_next = dwell_count_plus;
    end
  end

  assign dwell_count_enable = restart_counters || dwell_condition || (dwell_count != '0);

  // Count the symbols at or below the alarm while the alarm count runs
  assign release_count_enable = restart_counters || (release_count != '0) ||
      ((state == ST_TRACK) && (dwell_count != '0) && !alarm_above);

  // Count every TRACK symbol up to saturation, so that a settle dwell raised in
  // TRACK is measured from the TRACK entry
  assign symbols_in_state_enable = restart_counters || (state == ST_BLIND) ||
      ((state == ST_TRACK) && !(&symbols_in_state));

  // Decimate the strobe in TRACK once settled and the prune policy has ended,
  // a decimation of 0 acts as 1
  assign prune_running = regbus.cfg.prune_en && !prune_done;
  assign decimation_count_plus = {1'b0, decimation_count} + 9'd1;
  assign decimation_wrap = decimation_count_plus >= {1'b0, regbus.cfg.decim};
  assign decimation_enable = restart_counters || ((state == ST_TRACK) && settled);
  assign strobe = (state != ST_TRACK) || !settled || prune_running || (decimation_count == '0);

  assign retrain_pulse = leave_track && (state_next == ST_BLIND);

  // State and counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      dwell_count <= '0;
      release_count <= '0;
      symbols_in_state <= '0;
      decimation_count <= '0;
    end else begin
      if (state_change) begin
        state <= state_next;
      end

      if (dwell_count_enable) begin
        dwell_count <= dwell_count_next;
      end

      if (release_count_enable) begin
        release_count <= (restart_counters || !alarm_counting || alarm_above) ? '0 :
            release_count_plus;
      end

      if (symbols_in_state_enable) begin
        symbols_in_state <= restart_counters ? '0 : symbols_in_state_plus;
      end

      if (decimation_enable) begin
        decimation_count <= (restart_counters || decimation_wrap) ? '0 : decimation_count_plus[7:0];
      end
    end
  end

  // Preset class and retry round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cable_class <= '0;
      first_class <= '0;
    end else begin
      if (load_preset) begin
        cable_class <= class_next;
      end

      if (start_round) begin
        first_class <= class_next;
      end
    end
  end

  // AGC tracking behaviour from the first TRACK or MANUAL until IDLE or AGC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agc_track <= 1'b0;
    end else if (state_change) begin
      if ((state_next == ST_TRACK) || (state_next == ST_MANUAL)) begin
        agc_track <= 1'b1;
      end else if ((state_next == ST_IDLE) || (state_next == ST_AGC)) begin
        agc_track <= 1'b0;
      end
    end
  end

  // Register lock and pulses, aligned with the first cycle of the new state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock <= 1'b0;
      ctrl.init <= 1'b0;
      ctrl.preset_load <= 1'b0;
      ctrl.tr_hold_start <= 1'b0;
      regbus.ev_lock_gained <= 1'b0;
      regbus.ev_lock_lost <= 1'b0;
      regbus.ev_signal_lost <= 1'b0;
      regbus.ev_retrain <= 1'b0;
    end else begin
      lock <= state_next == ST_TRACK;
      ctrl.init <= enter_idle;
      ctrl.preset_load <= load_preset;
      ctrl.tr_hold_start <= load_preset || enter_track || prune_pass;
      regbus.ev_lock_gained <= enter_track;
      regbus.ev_lock_lost <= leave_track;
      regbus.ev_signal_lost <= signal_lost;
      regbus.ev_retrain <= retrain_pulse;
    end
  end

  // Prune in steps once per TRACK entry after the settle dwell. Leaving TRACK or
  // clearing PRUNE_EN brings every tap back.
  assign prune_enable = (state_next == ST_TRACK) && regbus.cfg.prune_en;
  assign prune_start  = (state == ST_TRACK) && settled;

  amq_seq_prune u_prune (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (prune_enable),
      .start          (prune_start),
      .ffe_coef       (regbus.ffe_coef),
      .dfe_coef       (regbus.dfe_coef),
      .level          (regbus.level),
      .mse            (regbus.mse),
      .symbol_valid   (dec.valid),
      .symbol_adapt_ok(dec.adapt_ok),
      .start_shift    (regbus.cfg.prune_start),
      .ceiling_shift  (regbus.cfg.prune_ceiling),
      .step_shift     (regbus.cfg.prune_step),
      .guard          (regbus.cfg.prune_guard),
      .average_shift  (regbus.cfg.prune_average),
      .readapt_length (regbus.cfg.prune_readapt),
      .settle_length  (regbus.cfg.prune_settle),
      .hold_length    (regbus.cfg.tr_hold_len),
      .hold_start     (ctrl.tr_hold_start),
      .cell_pullin    (|ctrl.cell_pullin),
      .agc_step       (ctrl.agc_step),
      .live_mask      (live_mask),
      .pass           (prune_pass),
      .readapt        (prune_readapt),
      .done           (prune_done)
  );

  // Equalizer adaptation permission
  assign adapting_state = (state == ST_BLIND) || (state == ST_TRAIN) || (state == ST_TRACK);
  assign adapt_allowed = adapting_state && !regbus.cfg.freeze && !ctrl.run_active &&
      !(|ctrl.cell_pullin);

  // Control bus
  assign ctrl.state = state;
  assign ctrl.gear = (state == ST_TRACK) ? GEAR_TRACK : GEAR_ACQ;
  assign ctrl.eq_gear = ((state == ST_TRACK) && !prune_readapt) ? GEAR_TRACK : GEAR_ACQ;
  assign ctrl.strobe = strobe;
  assign ctrl.adapt_eq = adapt_allowed;
  assign ctrl.adapt_level = adapt_allowed;
  assign ctrl.preset_class = cable_class;
  assign ctrl.live_mask = live_mask;
  assign ctrl.tr_run = adapting_state || (state == ST_MANUAL);

  // Integrate the timing frequency in BLIND only while the MSE is below the
  // handover threshold. Above it the decisions make the phase slip, and the
  // integrator would follow the slips.
  assign ctrl.tr_integrate = (state != ST_BLIND) || dwell_condition;
  assign ctrl.agc_run = state == ST_AGC;
  assign ctrl.agc_track = agc_track;
  assign ctrl.blw_run = adapting_state && regbus.cfg.blw_en;
  assign ctrl.cells_free = state == ST_IDLE;
  assign ctrl.dec_enable = (state == ST_TRAIN) || (state == ST_TRACK) || (state == ST_MANUAL);

  // Register bus status
  assign regbus.state = state;
  assign regbus.lock = lock;
  assign regbus.gear = ctrl.gear;
  assign regbus.dec_valid = ctrl.dec_enable;
  assign regbus.cable_class = cable_class;
  assign regbus.live_mask = ctrl.live_mask;
  assign regbus.tap_write_ok = (state == ST_IDLE) || (state == ST_AGC) || (state == ST_MANUAL) ||
      regbus.cfg.freeze;

endmodule
