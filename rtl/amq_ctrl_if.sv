// Sequencer control bus

interface amq_ctrl_if;
  import amq_pkg::*;

  // sequencer to units
  state_e state;
  gear_e gear;  // timing gear
  gear_e eq_gear;  // FFE, DFE and level step sizes
  logic strobe;  // update strobe, one FFE and one DFE tap per strobe
  logic adapt_eq;  // FFE, DFE and level may adapt on this cycle's strobe
  logic adapt_level;  // level may adapt on this cycle
  logic preset_load;  // one-cycle pulse, coefficients and beta from the preset table
  logic [CLASS_W-1:0] preset_class;
  tap_mask_t live_mask;  // per-tap enables, cursor always live
  logic tr_hold_start;  // one-cycle pulse, starts the timing hold
  logic tr_run;  // timing loop active
  logic tr_integrate;  // timing frequency may integrate
  logic agc_run;  // AGC may step at full rate
  logic agc_track;  // AGC in tracking behaviour with compensation
  logic blw_run;  // BLW estimator may adapt
  logic init;  // one-cycle pulse, re-initialize adaptive state
  logic cells_free;  // free both tone cells
  logic dec_enable;  // decisions valid at the ports

  // units to sequencer
  logic signal_detect;  // fe
  logic agc_settled;  // fe
  logic agc_step;  // fe, one-cycle pulse on every gain step
  logic run_active;  // fe, run flagged or in hold-off
  logic blw_fast;  // fe, BLW in its fast gear
  logic burst;  // dfe, erasure or guard active
  logic order_violation;  // dfe, broadcast decision breaks the MLT-3 order
  logic [CELLS-1:0] cell_pullin;  // rfi

  modport seq(
      output state, output gear, output eq_gear, output strobe, output adapt_eq, output adapt_level,
      output preset_load, output preset_class, output live_mask, output tr_hold_start, output tr_run,
      output tr_integrate,
      output agc_run, output agc_track, output blw_run, output init, output cells_free,
      output dec_enable,
      input signal_detect, input agc_settled, input agc_step, input run_active, input blw_fast,
      input burst, input cell_pullin, input order_violation);

  modport fe(
      input state, input gear, input strobe, input agc_run, input agc_track, input blw_run,
      input init,
      output signal_detect, output agc_settled, output agc_step, output run_active,
      output blw_fast);

  modport ffe(
      input state, input gear, input eq_gear, input strobe, input adapt_eq, input preset_load,
      input preset_class, input live_mask, input init);

  modport dfe(
      input state, input gear, input eq_gear, input strobe, input adapt_eq, input adapt_level,
      input preset_load, input preset_class, input live_mask, input init, input dec_enable,
      output burst, output order_violation);

  modport tr(
      input state, input gear, input tr_hold_start, input tr_run, input tr_integrate,
      input preset_load,
      input preset_class, input init, input run_active);

  modport rfi(
      input state, input gear, input preset_load, input init, input cells_free, input run_active,
      output cell_pullin);

  modport acq(input state, input init, input run_active, input cell_pullin);
endinterface
