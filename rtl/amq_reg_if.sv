// Register bus

interface amq_reg_if;
  import amq_pkg::*;

  // registers to units
  cfg_t cfg;
  logic restart;  // one-cycle pulse from CTRL.RESTART
  logic tap_write;  // one-cycle pulse, accepted write only
  logic [TAP_INDEX_W-1:0] tap_index;
  logic [TAP_DATA_W-1:0] tap_data;

  // sequencer status and events
  state_e state;
  logic lock;
  gear_e gear;
  logic dec_valid;
  logic [CLASS_W-1:0] cable_class;
  tap_mask_t live_mask;
  logic tap_write_ok;  // equalizer adaptation stopped
  logic ev_lock_gained;
  logic ev_lock_lost;
  logic ev_signal_lost;
  logic ev_retrain;

  // front end
  logic signal_detect;
  logic [PGA_W-1:0] pga_gain;
  logic run_flag;
  logic blw_fast;
  logic [BLW_READ_W-1:0] blw_gain;
  logic [BLW_READ_W-1:0] blw_trim;
  logic ev_agc_limit;

  // equalizer
  coef_t ffe_coef[FFE_TAPS];
  dfe_coef_t dfe_coef[DFE_TAPS];
  mse_t mse;
  level_t level;

  // timing
  logic [PI_W-1:0] pi_code;
  logic [BETA_W-1:0] beta;
  logic tr_hold;

  // tone cells and acquisition
  freq_t tone_freq[CELLS];
  weight_t tone_weight_re[CELLS];
  weight_t tone_weight_im[CELLS];
  logic [CELLS-1:0] tone_lock;
  logic [CELLS-1:0] tone_busy;
  logic [CELLS-1:0] tone_track;
  logic [CELLS-1:0] ev_tone_acquired;
  logic [CELLS-1:0] ev_tone_lost;
  logic acq_busy;

  // saturation, a pulse in every cycle in which a narrowing clips
  logic [1:0] sat_fe;  // SAT_FE, SAT_BLW
  logic [1:0] sat_ffe;  // SAT_FFE_OUT, SAT_FFE_COEF
  logic sat_rfi;
  logic [1:0] sat_dfe;  // SAT_DFE_OUT, SAT_DFE_COEF
  logic sat_tr;
  logic sat_acq;

  modport regs(
      output cfg, output restart, output tap_write, output tap_index, output tap_data,
      input state, input lock, input gear, input dec_valid, input cable_class, input live_mask,
      input tap_write_ok, input ev_lock_gained, input ev_lock_lost, input ev_signal_lost,
      input ev_retrain, input signal_detect, input pga_gain, input run_flag, input blw_fast,
      input blw_gain, input blw_trim, input ev_agc_limit, input ffe_coef, input dfe_coef,
      input mse, input level, input pi_code, input beta, input tr_hold, input tone_freq,
      input tone_weight_re, input tone_weight_im, input tone_lock, input tone_busy,
      input tone_track, input ev_tone_acquired, input ev_tone_lost, input acq_busy, input sat_fe,
      input sat_ffe, input sat_rfi, input sat_dfe, input sat_tr, input sat_acq);

  modport seq(
      input cfg, input restart, input ffe_coef, input dfe_coef, input mse, input level,
      input pga_gain,
      output state, output lock, output gear, output dec_valid, output cable_class,
      output live_mask, output tap_write_ok, output ev_lock_gained, output ev_lock_lost,
      output ev_signal_lost, output ev_retrain);

  modport fe(
      input cfg,
      output signal_detect, output pga_gain, output run_flag, output blw_fast, output blw_gain,
      output blw_trim, output ev_agc_limit, output sat_fe);

  modport ffe(
      input cfg, input tap_write, input tap_index, input tap_data,
      output ffe_coef, output sat_ffe);

  modport dfe(
      input cfg, input tap_write, input tap_index, input tap_data,
      output dfe_coef, output mse, output level, output sat_dfe);

  modport tr(
      input cfg, input tap_write, input tap_index, input tap_data,
      output pi_code, output beta, output tr_hold, output sat_tr);

  modport rfi(
      input cfg,
      output tone_freq, output tone_weight_re, output tone_weight_im, output tone_lock,
      output tone_busy, output tone_track, output ev_tone_acquired, output ev_tone_lost,
      output sat_rfi);

  modport acq(input cfg, input tone_busy, input tone_track, output acq_busy, output sat_acq);
endinterface
