// Test plan cover points

module amq_cover
  import amq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input state_e             state,
    input gear_e              gear,
    input logic               strobe,
    input logic               blw_fast,
    input logic               run_flag,
    input logic               agc_step,
    input logic               agc_track,
    input logic               erase,
    input logic   [CELLS-1:0] tone_track,
    input logic   [CELLS-1:0] tone_lock,
    input logic   [IRQ_W-1:0] irq_event,
    input logic               check_end,
    input logic               check_fail,
    input logic               ev_retrain,
    input logic               ev_signal_lost
);

  state_e             state_last;
  logic               blw_fast_last;
  logic               run_flag_last;
  logic   [CELLS-1:0] tone_lock_last;

  always_ff @(posedge clk) begin
    state_last     <= state;
    blw_fast_last  <= blw_fast;
    run_flag_last  <= run_flag;
    tone_lock_last <= tone_lock;
  end

  // States entered
  c_enter_idle :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE && state_last != ST_IDLE);

  c_enter_agc :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_AGC && state_last != ST_AGC);

  c_enter_blind :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_BLIND && state_last != ST_BLIND);

  c_enter_train :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_TRAIN && state_last != ST_TRAIN);

  c_enter_track :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_TRACK && state_last != ST_TRACK);

  c_enter_manual :
  cover property (@(posedge clk) disable iff (!rst_n)
    state == ST_MANUAL && state_last != ST_MANUAL);

  // Gears
  c_gear_acquisition :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_BLIND && gear == GEAR_ACQ);

  c_gear_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_TRACK && gear == GEAR_TRACK);

  c_decimated_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_TRACK && !strobe);

  c_blw_fast_gear :
  cover property (@(posedge clk) disable iff (!rst_n) blw_fast && !blw_fast_last);

  c_cell0_tracking_gear :
  cover property (@(posedge clk) disable iff (!rst_n) tone_track[0]);

  c_cell1_tracking_gear :
  cover property (@(posedge clk) disable iff (!rst_n) tone_track[1]);

  // Interrupt sources
  c_irq_lock_gained :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_LOCK_GAINED]);

  c_irq_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_LOCK_LOST]);

  c_irq_signal_lost :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_SIGNAL_LOST]);

  c_irq_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_RETRAIN]);

  c_irq_tone0_acquired :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_TONE0_ACQUIRED]);

  c_irq_tone0_lost :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_TONE0_LOST]);

  c_irq_tone1_acquired :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_TONE1_ACQUIRED]);

  c_irq_tone1_lost :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_TONE1_LOST]);

  c_irq_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_SATURATION]);

  c_irq_agc_limit :
  cover property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_AGC_LIMIT]);

  // Tone cells
  c_cell0_lock :
  cover property (@(posedge clk) disable iff (!rst_n) tone_lock[0] && !tone_lock_last[0]);

  c_cell1_lock :
  cover property (@(posedge clk) disable iff (!rst_n) tone_lock[1] && !tone_lock_last[1]);

  c_both_cells_locked :
  cover property (@(posedge clk) disable iff (!rst_n) &tone_lock);

  // Prune checks
  c_prune_kept :
  cover property (@(posedge clk) disable iff (!rst_n) check_end && !check_fail);

  c_prune_failed :
  cover property (@(posedge clk) disable iff (!rst_n) check_end && check_fail);

  // Link events
  c_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) ev_retrain);

  c_signal_loss :
  cover property (@(posedge clk) disable iff (!rst_n) ev_signal_lost);

  c_long_run :
  cover property (@(posedge clk) disable iff (!rst_n) run_flag && !run_flag_last);

  c_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) erase);

  c_agc_step_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) agc_step && agc_track);

endmodule

bind amq_eq amq_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (ctrl.state),
    .gear          (ctrl.gear),
    .strobe        (ctrl.strobe),
    .blw_fast      (ctrl.blw_fast),
    .run_flag      (regbus.run_flag),
    .agc_step      (ctrl.agc_step),
    .agc_track     (ctrl.agc_track),
    .erase         (dec.erase),
    .tone_track    (regbus.tone_track),
    .tone_lock     (regbus.tone_lock),
    .irq_event     (u_regs.irq_event),
    .check_end     (u_seq.u_prune.check_end),
    .check_fail    (u_seq.u_prune.check_fail),
    .ev_retrain    (regbus.ev_retrain),
    .ev_signal_lost(regbus.ev_signal_lost)
);
