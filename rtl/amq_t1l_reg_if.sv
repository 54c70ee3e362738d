// T1L register bus

interface amq_t1l_reg_if;
  import amq_t1l_pkg::*;

  // registers to units
  cfg_t cfg;
  logic restart;  // one-cycle pulse from CTRL.RESTART
  logic update_stop;  // one-cycle pulse, accepted write that sets CTRL.FREEZE or CTRL.RESTART
  logic tap_write;  // one-cycle pulse, accepted write only
  logic [TAP_INDEX_W-1:0] tap_index;
  logic [TAP_DATA_W-1:0] tap_data;

  // sequencer status and events, each event a one-cycle pulse
  state_e state;
  role_e role;
  gear_e gear;
  logic lock;
  logic rx_ready;
  logic dec_valid;
  logic ec_converged;
  logic tr_hold;
  logic [CLASS_W-1:0] cable_class;
  logic tap_write_ok;  // adaptation stopped, a tap write would be accepted
  logic ev_lock_gained;
  logic ev_lock_lost;
  logic ev_signal_lost;
  logic ev_retrain;
  logic ev_ready;
  logic ev_ec_converged;
  logic ev_echo_timeout;

  // front end
  logic [PGA_W-1:0] pga_gain;
  logic signed [DGAIN_DB_W-1:0] dgain_db;
  line_level_t line_level;
  logic signal_present;
  logic ev_frame_error;
  logic ev_agc_limit;
  logic [1:0] sat_fe;  // SAT_FE_GAIN, SAT_EC_SUB

  // echo canceller
  ec_coef_t ec_coef[EC_TAPS];
  tail_gain_t ec_tail_gain;
  logic [1:0] sat_ec;  // SAT_EC_COEF, SAT_TAIL

  // equalizer and decisions
  ffe_coef_t ffe_coef[FFE_TAPS];
  dfe_coef_t dfe_coef[DFE_TAPS];
  tail_gain_t dfe_tail_gain;
  level_t level;
  mse_t mse;
  logic [1:0] sat_ffe;  // SAT_FFE_OUT, SAT_FFE_COEF
  logic [2:0] sat_dfe;  // SAT_DFE_OUT, SAT_DFE_COEF, SAT_TAIL

  // timing
  logic [PI_W-1:0] pi_code;
  logic signed [TR_MEAN_W-1:0] tr_mean;
  logic [BETA_W-1:0] beta;
  logic phase_busy;
  logic ev_phase_done;
  logic sat_tr;

  modport regs(
      output cfg,
      output restart,
      output update_stop,
      output tap_write,
      output tap_index,
      output tap_data,
      input state,
      input role,
      input gear,
      input lock,
      input rx_ready,
      input dec_valid,
      input ec_converged,
      input tr_hold,
      input cable_class,
      input tap_write_ok,
      input ev_lock_gained,
      input ev_lock_lost,
      input ev_signal_lost,
      input ev_retrain,
      input ev_ready,
      input ev_ec_converged,
      input ev_echo_timeout,
      input pga_gain,
      input dgain_db,
      input line_level,
      input signal_present,
      input ev_frame_error,
      input ev_agc_limit,
      input sat_fe,
      input ec_coef,
      input ec_tail_gain,
      input sat_ec,
      input ffe_coef,
      input dfe_coef,
      input dfe_tail_gain,
      input level,
      input mse,
      input sat_ffe,
      input sat_dfe,
      input pi_code,
      input tr_mean,
      input beta,
      input phase_busy,
      input ev_phase_done,
      input sat_tr
  );

  modport seq(
      input cfg,
      input restart,
      output state,
      output role,
      output gear,
      output lock,
      output rx_ready,
      output dec_valid,
      output ec_converged,
      output tr_hold,
      output cable_class,
      output tap_write_ok,
      output ev_lock_gained,
      output ev_lock_lost,
      output ev_signal_lost,
      output ev_retrain,
      output ev_ready,
      output ev_ec_converged,
      output ev_echo_timeout
  );

  modport fe(
      input cfg,
      output pga_gain,
      output dgain_db,
      output line_level,
      output signal_present,
      output ev_frame_error,
      output ev_agc_limit,
      output sat_fe
  );

  modport ec(
      input cfg,
      input update_stop,
      input tap_write,
      input tap_index,
      input tap_data,
      output ec_coef,
      output ec_tail_gain,
      output sat_ec
  );

  modport ffe(
      input cfg,
      input update_stop,
      input tap_write,
      input tap_index,
      input tap_data,
      output ffe_coef,
      output sat_ffe
  );

  modport dfe(
      input cfg,
      input update_stop,
      input tap_write,
      input tap_index,
      input tap_data,
      output dfe_coef,
      output dfe_tail_gain,
      output level,
      output mse,
      output sat_dfe
  );

  modport tr(
      input cfg,
      output pi_code,
      output tr_mean,
      output beta,
      output phase_busy,
      output ev_phase_done,
      output sat_tr
  );
endinterface
