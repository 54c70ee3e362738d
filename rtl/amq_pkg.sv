// Amlune-EQ shared definitions

package amq_pkg;

  // ADC and conditioned sample
  localparam int ADC_W = 8;
  localparam int SAMPLE_W = 12;  // s2.9, ADC code c enters as c << 2
  localparam int SAMPLE_FRAC = 9;
  localparam int PGA_W = 5;
  localparam int PGA_RESET = 12;  // 0 dB
  localparam int PGA_ZERO_DB = 12;  // gain in dB = code - PGA_ZERO_DB
  localparam int PGA_LAT = 4;  // port change to first ADC sample at the new gain

  // FFE
  localparam int FFE_TAPS = 16;
  localparam int FFE_CURSOR = 3;  // taps 0..2 are precursors
  localparam int COEF_W = 14;  // s2.11
  localparam int COEF_FRAC = 11;
  localparam int FFE_ACC_EXT = 12;  // accumulator bits below the coefficient
  localparam int FFE_ACC_W = COEF_W + FFE_ACC_EXT;
  localparam int FFE_CHAIN_W = 20;  // s9.10 partial sums, cannot overflow

  // Equalized stream, slicer and error
  localparam int EQ_W = 14;  // s3.10
  localparam int EQ_FRAC = 10;
  localparam int DFE_TAPS = 10;
  localparam int DFE_W = 12;  // s1.10
  localparam int DFE_FRAC = 10;
  localparam int LEVEL_W = 13;  // U3.10
  localparam int LEVEL_FRAC = 10;
  localparam int MSE_W = 16;  // mean(e^2) / A^2 * 2^18
  localparam int MSE_FRAC = 18;
  localparam int EQ_TAPS = FFE_TAPS + DFE_TAPS;

  // Tap write index space
  localparam int TAP_INDEX_W = 5;
  localparam int TAP_DFE_BASE = FFE_TAPS;  // DFE tap k at TAP_DFE_BASE + k - 1
  localparam int TAP_LEVEL = 26;
  localparam int TAP_BETA = 27;
  localparam int TAP_DATA_W = 14;

  // Fixed latency, counted in cycles from the edge that captures adc_data
  localparam int FE_LAT = 4;  // capture to conditioned sample x(n)
  localparam int FFE_LAT = 2;  // x(n) to FFE output for x(n) at tap 0
  localparam int RFI_LAT = 1;  // FFE output to canceller output v(n)
  localparam int DFE_LAT = 2;  // v(n) to the decision ports
  localparam int LATENCY = FE_LAT + FFE_CURSOR + FFE_LAT + RFI_LAT + DFE_LAT;
  localparam int BCAST_LAT = LATENCY + 1;  // decision broadcast with error and erasure
  localparam int ERROR_DELAY = BCAST_LAT - FE_LAT;  // x(n) to its broadcast

  // Timing recovery
  localparam int PI_W = 7;
  localparam int PI_FRAC = 16;  // phase register fraction below one code
  localparam int TR_FREQ_W = 32;  // codes per symbol, LSB 2^-32 code
  localparam int TR_FREQ_FRAC = 32;
  localparam int BETA_W = 10;  // U1.9
  localparam int BETA_FRAC = 9;
  localparam int PI_RESET_CYCLES = 64;
  localparam int RESET_MIN_CYCLES = 65;

  // Baseline wander estimator
  localparam int BLW_STATE_W = 24;  // s1.22 low-pass of the decisions
  localparam int BLW_STATE_FRAC = 22;
  localparam int BLW_GAIN_W = 25;  // s2.22 full-scale units per decision level
  localparam int BLW_GAIN_FRAC = 22;
  localparam int BLW_TRIM_W = 29;  // s0.28
  localparam int BLW_TRIM_FRAC = 28;
  localparam int BLW_READ_W = 16;  // readback, top bits
  localparam logic signed [BLW_GAIN_W-1:0] BLW_GAIN_INIT = BLW_GAIN_W'(1 << (BLW_GAIN_FRAC - 1));
  localparam int BLW_BIAS_SHIFT = 6;  // level error mean over 2^6 outer decisions
  localparam int BLW_GAP_W = 8;  // symbols between strobes, saturating

  // Tone cells
  localparam int CELLS = 2;
  localparam int NCO_W = 24;  // 7.45 Hz per LSB at 125 MBd
  localparam int SINE_W = 12;  // s0.11
  localparam int SINE_ENTRIES = 64;  // quarter wave
  localparam int WEIGHT_W = 16;  // s3.12 per component
  localparam int WEIGHT_FRAC = 12;
  localparam int POWER_W = 16;  // |w|^2, U4.12
  localparam int SLOPE_W = 24;  // word slope, 2^-16 LSB per symbol, saturated

  // Tone acquisition
  localparam int ACQ_BINS = 64;
  localparam int ACQ_LANES = 8;
  localparam int ACQ_DWELL = 128;
  localparam int ACQ_FREQ_SHIFT = 17;  // bin k hands over k << 17
  localparam int ACQ_POWER_W = 24;

  // Counters and dwells
  localparam int DWELL_W = 20;
  localparam int SHIFT_W = 5;
  localparam int PRUNE_SHIFT_W = 4;
  localparam int ORDER_COUNT_W = 12;  // outer decisions and order violations per window

  // Presets
  localparam int CLASSES = 4;
  localparam int CLASS_W = 2;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_AGC    = 3'd1,
    ST_BLIND  = 3'd2,
    ST_TRAIN  = 3'd3,
    ST_TRACK  = 3'd4,
    ST_MANUAL = 3'd5
  } state_e;

  typedef enum logic {
    GEAR_ACQ   = 1'b0,
    GEAR_TRACK = 1'b1
  } gear_e;

  // Ternary symbol, two's complement: +1 = 2'b01, 0 = 2'b00, -1 = 2'b11
  typedef logic signed [1:0] symbol_t;
  localparam symbol_t SYM_POS = 2'sb01;
  localparam symbol_t SYM_ZERO = 2'sb00;
  localparam symbol_t SYM_NEG = 2'sb11;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [EQ_W-1:0] eq_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [DFE_W-1:0] dfe_coef_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [MSE_W-1:0] mse_t;
  typedef logic [NCO_W-1:0] freq_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic [EQ_TAPS-1:0] tap_mask_t;  // FFE taps 0..15, then DFE taps 1..10

  // Register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_MSE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_GAIN_PHASE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LEVEL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_TAP_MASK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_TONE_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TONE0_FREQ = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_TONE1_FREQ = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SAT_FLAGS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_BETA = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_TAP_WRITE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_CTRL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_LEVEL = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_MSE = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_TONE0_FREQ = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_TONE0_W = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_TONE1_FREQ = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_TONE1_W = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_FFE = 12'h0C0;  // 16 words
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_DFE = 12'h100;  // 10 words
  localparam logic [APB_ADDR_W-1:0] REG_MU_FFE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_MU_DFE = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_MU_LEVEL = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_MU_BLW = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_MU_RFI = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_TR_GAIN = 12'h214;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_PLL = 12'h218;
  localparam logic [APB_ADDR_W-1:0] REG_DECIM = 12'h21C;
  localparam logic [APB_ADDR_W-1:0] REG_TR_LIMIT = 12'h220;
  localparam logic [APB_ADDR_W-1:0] REG_TR_HOLD = 12'h224;
  localparam logic [APB_ADDR_W-1:0] REG_OFFSET_CFG = 12'h228;
  localparam logic [APB_ADDR_W-1:0] REG_MSE_HANDOVER = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_MSE_LOCK = 12'h244;
  localparam logic [APB_ADDR_W-1:0] REG_MSE_ALARM = 12'h248;
  localparam logic [APB_ADDR_W-1:0] REG_MSE_CFG = 12'h24C;
  localparam logic [APB_ADDR_W-1:0] REG_HANDOVER_DWELL = 12'h250;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_DWELL = 12'h254;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_DWELL = 12'h258;
  localparam logic [APB_ADDR_W-1:0] REG_BLIND_TIMEOUT = 12'h25C;
  localparam logic [APB_ADDR_W-1:0] REG_SETTLE_DWELL = 12'h260;
  localparam logic [APB_ADDR_W-1:0] REG_PRUNE_THR = 12'h264;
  localparam logic [APB_ADDR_W-1:0] REG_PRUNE_GUARD = 12'h268;
  localparam logic [APB_ADDR_W-1:0] REG_PRUNE_WINDOW = 12'h26C;
  localparam logic [APB_ADDR_W-1:0] REG_PRUNE_SETTLE = 12'h270;
  localparam logic [APB_ADDR_W-1:0] REG_PRESET_CLASS = 12'h274;
  localparam logic [APB_ADDR_W-1:0] REG_ACTIVITY = 12'h278;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_TARGET = 12'h280;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_DEADBAND = 12'h284;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_WINDOW = 12'h288;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_CLIP = 12'h28C;
  localparam logic [APB_ADDR_W-1:0] REG_SD_THRESHOLD = 12'h290;
  localparam logic [APB_ADDR_W-1:0] REG_SD_DWELL = 12'h294;
  localparam logic [APB_ADDR_W-1:0] REG_ERASE_ABS = 12'h2A0;
  localparam logic [APB_ADDR_W-1:0] REG_ERASE_CFG = 12'h2A4;
  localparam logic [APB_ADDR_W-1:0] REG_RUN_CFG = 12'h2AC;
  localparam logic [APB_ADDR_W-1:0] REG_RUN_HOLDOFF = 12'h2B0;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_DET_THR = 12'h2C0;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_REL_THR = 12'h2C4;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_REL_DWELL = 12'h2C8;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_PULLIN_TIMEOUT = 12'h2CC;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_DUP_DIST = 12'h2D0;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_DUP_DWELL = 12'h2D4;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_PHASE_THR = 12'h2D8;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_CFG = 12'h2E0;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_DET_THR = 12'h2E4;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_REST = 12'h2EC;
  localparam logic [APB_ADDR_W-1:0] REG_ORDER_LIMIT = 12'h320;
  localparam logic [APB_ADDR_W-1:0] REG_LOSS_DWELL = 12'h324;
  localparam logic [APB_ADDR_W-1:0] REG_ACTIVITY_MAX = 12'h328;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_CONFIRM = 12'h360;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_FREEZE = 12'h364;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_CROSS = 12'h368;
  localparam logic [APB_ADDR_W-1:0] REG_RFI_CROSS_PLL = 12'h36C;
  localparam logic [APB_ADDR_W-1:0] REG_LOSS_HOLDOFF = 12'h330;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_RELEASE = 12'h340;
  localparam logic [APB_ADDR_W-1:0] REG_BLW_CORNER = 12'h3A0;
  localparam logic [APB_ADDR_W-1:0] REG_BLW_GAIN = 12'h3A4;
  localparam logic [APB_ADDR_W-1:0] REG_BLW_TRIM = 12'h3A8;

  localparam logic [31:0] ID_VALUE = 32'h414D_5101;

  // Interrupt and status bit positions
  localparam int IRQ_LOCK_GAINED = 0;
  localparam int IRQ_LOCK_LOST = 1;
  localparam int IRQ_SIGNAL_LOST = 2;
  localparam int IRQ_RETRAIN = 3;
  localparam int IRQ_TONE0_ACQUIRED = 4;
  localparam int IRQ_TONE0_LOST = 5;
  localparam int IRQ_TONE1_ACQUIRED = 6;
  localparam int IRQ_TONE1_LOST = 7;
  localparam int IRQ_SATURATION = 8;
  localparam int IRQ_AGC_LIMIT = 9;
  localparam int IRQ_W = 10;

  // Sticky saturation flags, one per narrowing point group
  localparam int SAT_FE = 0;
  localparam int SAT_FFE_OUT = 1;
  localparam int SAT_FFE_COEF = 2;
  localparam int SAT_RFI = 3;
  localparam int SAT_DFE_OUT = 4;
  localparam int SAT_DFE_COEF = 5;
  localparam int SAT_TR = 6;
  localparam int SAT_BLW = 7;
  localparam int SAT_ACQ = 8;
  localparam int SAT_W = 9;

  // Software configuration, one field per register field
  typedef struct packed {
    // CTRL
    logic enable;
    logic manual;
    logic freeze;
    logic acq_en;
    logic rfi_en;
    logic prune_en;
    logic blw_en;
    logic tr_en;
    logic agc_en;
    // step shifts, larger is slower
    logic [SHIFT_W-1:0] mu_ffe_acq;
    logic [SHIFT_W-1:0] mu_ffe_track;
    logic [SHIFT_W-1:0] mu_dfe_acq;
    logic [SHIFT_W-1:0] mu_dfe_track;
    logic [SHIFT_W-1:0] mu_level_acq;
    logic [SHIFT_W-1:0] mu_level_track;
    logic [SHIFT_W-1:0] mu_blw_gain_fast;
    logic [SHIFT_W-1:0] mu_blw_gain_slow;
    logic [SHIFT_W-1:0] mu_blw_trim;
    logic [SHIFT_W-1:0] blw_corner_a;
    logic [SHIFT_W-1:0] blw_corner_b;
    logic [SHIFT_W-1:0] mu_w_pullin;
    logic [SHIFT_W-1:0] mu_w_track;
    logic [SHIFT_W-1:0] rfi_leak;
    logic [SHIFT_W-1:0] tr_kp_acq;
    logic [SHIFT_W-1:0] tr_ki_acq;
    logic [SHIFT_W-1:0] tr_kp_track;
    logic [SHIFT_W-1:0] tr_ki_track;
    logic [SHIFT_W-1:0] pll_kp_pullin;
    logic [SHIFT_W-1:0] pll_ki_pullin;
    logic [SHIFT_W-1:0] pll_kp_track;
    logic [SHIFT_W-1:0] pll_ki_track;
    logic [7:0] decim;
    logic [7:0] tr_interval;
    logic [15:0] tr_hold_len;
    logic [SHIFT_W-1:0] mu_offset;
    // sequencer
    logic [MSE_W-1:0] mse_handover;
    logic [MSE_W-1:0] mse_lock;
    logic [MSE_W-1:0] mse_alarm;
    logic [3:0] mse_shift;
    logic [DWELL_W-1:0] handover_dwell;
    logic [DWELL_W-1:0] lock_dwell;
    logic [DWELL_W-1:0] alarm_dwell;
    logic [DWELL_W-1:0] blind_timeout;
    logic [DWELL_W-1:0] settle_dwell;
    logic [PRUNE_SHIFT_W-1:0] prune_start;
    logic [PRUNE_SHIFT_W-1:0] prune_ceiling;
    logic [PRUNE_SHIFT_W-1:0] prune_step;
    logic [MSE_W-1:0] prune_guard;
    logic [PRUNE_SHIFT_W-1:0] prune_average;
    logic [DWELL_W-1:0] prune_readapt;
    logic [DWELL_W-1:0] prune_settle;
    logic [PGA_W-1:0] class_gain1;
    logic [PGA_W-1:0] class_gain2;
    logic [PGA_W-1:0] class_gain3;
    logic class_force;
    logic [CLASS_W-1:0] class_forced;
    logic [15:0] activity_dwell;
    logic [ORDER_COUNT_W-1:0] activity_min;
    logic [ORDER_COUNT_W-1:0] activity_max;
    logic [ORDER_COUNT_W-1:0] order_limit;
    logic [DWELL_W-1:0] loss_dwell;
    logic [DWELL_W-1:0] loss_holdoff;
    logic [DWELL_W-1:0] alarm_release;
    // AGC and signal detect
    logic [7:0] agc_target;
    logic [7:0] agc_deadband;
    logic [7:0] agc_track_deadband;
    logic [3:0] agc_window;
    logic [3:0] agc_settle;
    logic [7:0] agc_clip_limit;
    logic [15:0] sd_threshold;
    logic [15:0] sd_dwell;
    // erasure and run detector
    logic [EQ_W-2:0] erase_abs;
    logic [3:0] erase_ratio;
    logic [7:0] erase_guard;
    logic [7:0] run_thr;
    logic [3:0] run_shift;
    logic [15:0] run_holdoff;
    // tone cells
    logic [POWER_W-1:0] rfi_det_thr;
    logic [POWER_W-1:0] rfi_rel_thr;
    logic [15:0] rfi_rel_dwell;
    logic [DWELL_W-1:0] rfi_pullin_timeout;
    logic [15:0] rfi_dup_dist;
    logic [DWELL_W-1:0] rfi_dup_dwell;
    logic [11:0] rfi_phase_thr;
    logic [DWELL_W-1:0] rfi_confirm;
    logic [DWELL_W-1:0] rfi_freeze;
    logic [15:0] rfi_cross_dist;
    logic [SHIFT_W-1:0] pll_kp_cross;
    logic [SHIFT_W-1:0] pll_ki_cross;
    logic [SHIFT_W-1:0] rfi_drift_shift;
    // tone acquisition
    logic [2:0] acq_avg;
    logic [5:0] acq_floor_ratio;
    logic [2:0] acq_level_guard;
    logic [ACQ_POWER_W-1:0] acq_det_thr;
    logic [15:0] acq_rest;
  } cfg_t;

  // Reset values of every configuration field
  localparam cfg_t CFG_RESET = '{
      enable: 1'b1,
      manual: 1'b0,
      freeze: 1'b0,
      acq_en: 1'b1,
      rfi_en: 1'b1,
      prune_en: 1'b1,
      blw_en: 1'b1,
      tr_en: 1'b1,
      agc_en: 1'b1,
      mu_ffe_acq: 5'd9,
      mu_ffe_track: 5'd13,
      mu_dfe_acq: 5'd9,
      mu_dfe_track: 5'd13,
      mu_level_acq: 5'd9,
      mu_level_track: 5'd13,
      mu_blw_gain_fast: 5'd8,
      mu_blw_gain_slow: 5'd8,
      mu_blw_trim: 5'd10,
      blw_corner_a: 5'd8,  // 2^-8 + 2^-10 is 97 kHz, the nominal corner
      blw_corner_b: 5'd10,
      mu_w_pullin: 5'd5,
      mu_w_track: 5'd8,
      rfi_leak: 5'd16,
      tr_kp_acq: 5'd6,
      tr_ki_acq: 5'd14,
      tr_kp_track: 5'd8,
      tr_ki_track: 5'd19,
      pll_kp_pullin: 5'd10,
      pll_ki_pullin: 5'd17,
      pll_kp_track: 5'd12,
      pll_ki_track: 5'd20,
      decim: 8'd16,
      tr_interval: 8'd16,
      tr_hold_len: 16'(LATENCY + 16),
      mu_offset: 5'd16,
      mse_handover: 16'd6554,  // -16 dB
      mse_lock: 16'd2621,  // -20 dB
      mse_alarm: 16'd8250,  // -15 dB
      mse_shift: 4'd8,
      handover_dwell: 20'd4096,
      lock_dwell: 20'd8192,
      alarm_dwell: 20'd65536,
      blind_timeout: 20'd49152,
      settle_dwell: 20'd32768,
      prune_start: 4'd7,
      prune_ceiling: 4'd5,
      prune_step: 4'd1,
      prune_guard: 16'd128,
      prune_average: 4'd12,
      prune_readapt: 20'd16384,
      prune_settle: 20'd4096,
      class_gain1: 5'd4,
      class_gain2: 5'd6,
      class_gain3: 5'd7,
      class_force: 1'b0,
      class_forced: 2'd0,
      activity_dwell: 16'd2048,
      activity_min: 12'd256,
      activity_max: 12'd1792,
      order_limit: 12'd64,
      loss_dwell: 20'd81920,
      loss_holdoff: 20'd65536,
      alarm_release: 20'd4096,
      agc_target: 8'd18,
      agc_deadband: 8'd3,
      agc_track_deadband: 8'd10,
      agc_window: 4'd8,
      agc_settle: 4'd4,
      agc_clip_limit: 8'd4,
      sd_threshold: 16'd1024,
      sd_dwell: 16'd2048,
      erase_abs: 13'd512,
      erase_ratio: 4'd6,
      erase_guard: 8'd8,
      run_thr: 8'd224,
      run_shift: 4'd3,
      run_holdoff: 16'd1024,
      rfi_det_thr: 16'd32,
      rfi_rel_thr: 16'd16,
      rfi_rel_dwell: 16'd2048,
      rfi_pullin_timeout: 20'd16384,
      rfi_dup_dist: 16'd293,
      rfi_dup_dwell: 20'd16384,
      rfi_phase_thr: 12'd256,
      rfi_confirm: 20'd4096,
      rfi_freeze: 20'd8192,
      rfi_cross_dist: 16'd10430,  // 2^(24 - W_TRACK) / (2 pi)
      pll_kp_cross: 5'd16,
      pll_ki_cross: 5'd24,
      rfi_drift_shift: 5'd12,
      acq_avg: 3'd1,
      acq_floor_ratio: 6'd12,
      acq_level_guard: 3'd1,
      acq_det_thr: 24'd2048,
      acq_rest: 16'd1024
  };

endpackage
