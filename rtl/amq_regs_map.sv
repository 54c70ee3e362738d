// Register map decode

module amq_regs_map
  import amq_pkg::*;
(
    input  logic           [ APB_ADDR_W-1:0] register_address,
    input  logic           [ APB_DATA_W-1:0] byte_mask,
    input  logic           [ APB_DATA_W-1:0] strobed_data,
    // live status
           amq_reg_if.regs                   regbus,
    // register contents
    input  cfg_t                             config_q,
    input  logic           [      IRQ_W-1:0] irq_enable,
    input  logic           [      IRQ_W-1:0] irq_status,
    input  logic           [      SAT_W-1:0] sat_flags,
    input  logic           [TAP_INDEX_W-1:0] tap_index,
    input  logic           [ TAP_DATA_W-1:0] tap_data,
    input  coef_t                            shadow_ffe       [FFE_TAPS],
    input  dfe_coef_t                        shadow_dfe       [DFE_TAPS],
    input  level_t                           shadow_level,
    input  mse_t                             shadow_mse,
    input  freq_t                            shadow_freq      [   CELLS],
    input  weight_t                          shadow_weight_re [   CELLS],
    input  weight_t                          shadow_weight_im [   CELLS],
    // decode
    output logic                             mapped,
    output logic                             read_only,
    output logic           [ APB_DATA_W-1:0] read_word,
    output cfg_t                             config_next,
    output logic           [      IRQ_W-1:0] irq_enable_next,
    output logic           [      SAT_W-1:0] sat_clear_request,
    output logic           [      IRQ_W-1:0] irq_clear_request,
    output logic                             restart_request,
    output logic                             capture_request,
    output logic                             tap_request,
    output logic           [TAP_INDEX_W-1:0] tap_index_next,
    output logic           [ TAP_DATA_W-1:0] tap_data_next
);

  localparam int FFE_SELECT_W = $clog2(FFE_TAPS);
  localparam int DFE_SELECT_W = $clog2(DFE_TAPS);
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_FFE_LAST =
      REG_SHADOW_FFE + APB_ADDR_W'(4 * (FFE_TAPS - 1));
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_DFE_LAST =
      REG_SHADOW_DFE + APB_ADDR_W'(4 * (DFE_TAPS - 1));

  // Action bits and the byte that carries them
  localparam int RESTART_BIT = 16;
  localparam int CAPTURE_BIT = 0;
  localparam int TAP_ACTION_BYTE = 2;

  logic [  APB_DATA_W-1:0] write_word;
  logic [FFE_SELECT_W-1:0] ffe_select;
  logic [DFE_SELECT_W-1:0] dfe_select;

  // The top bits of a written word belong to no field
  logic                    unused_bits;

  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_word,
                                                        input logic [APB_DATA_W-1:0] mask,
                                                        input logic [APB_DATA_W-1:0] new_bits);
    logic [APB_DATA_W-1:0] merged;
    merged = (old_word & ~mask) | new_bits;
    return merged;
  endfunction

  assign unused_bits = ^write_word[APB_DATA_W-1:30];

  // Index the shadow tap words
  assign ffe_select  = FFE_SELECT_W'((register_address - REG_SHADOW_FFE) >> 2);
  assign dfe_select  = DFE_SELECT_W'((register_address - REG_SHADOW_DFE) >> 2);

  // Place every field. Fields not written keep their value through config_next.
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_word = '0;
    write_word = '0;
    config_next = config_q;
    irq_enable_next = irq_enable;
    sat_clear_request = '0;
    irq_clear_request = '0;
    restart_request = 1'b0;
    capture_request = 1'b0;
    tap_request = 1'b0;
    tap_index_next = tap_index;
    tap_data_next = tap_data;

    case (register_address) inside
      REG_ID: begin
        read_only = 1'b1;
        read_word = ID_VALUE;
      end

      REG_CTRL: begin
        read_word[0] = config_q.enable;
        read_word[1] = config_q.manual;
        read_word[2] = config_q.freeze;
        read_word[3] = config_q.acq_en;
        read_word[4] = config_q.rfi_en;
        read_word[5] = config_q.prune_en;
        read_word[6] = config_q.blw_en;
        read_word[7] = config_q.tr_en;
        read_word[8] = config_q.agc_en;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.enable = write_word[0];
        config_next.manual = write_word[1];
        config_next.freeze = write_word[2];
        config_next.acq_en = write_word[3];
        config_next.rfi_en = write_word[4];
        config_next.prune_en = write_word[5];
        config_next.blw_en = write_word[6];
        config_next.tr_en = write_word[7];
        config_next.agc_en = write_word[8];
        restart_request = strobed_data[RESTART_BIT];
      end

      REG_STATUS: begin
        read_only = 1'b1;
        read_word[2:0] = regbus.state;
        read_word[4] = regbus.lock;
        read_word[5] = regbus.signal_detect;
        read_word[6] = regbus.dec_valid;
        read_word[7] = regbus.gear;
        read_word[9:8] = regbus.cable_class;
        read_word[10] = regbus.run_flag;
        read_word[11] = regbus.tr_hold;
        read_word[12] = regbus.blw_fast;
        read_word[13] = regbus.tap_write_ok;
      end

      REG_MSE: begin
        read_only = 1'b1;
        read_word[15:0] = regbus.mse;
      end

      REG_GAIN_PHASE: begin
        read_only = 1'b1;
        read_word[4:0] = regbus.pga_gain;
        read_word[14:8] = regbus.pi_code;
      end

      REG_LEVEL: begin
        read_only = 1'b1;
        read_word[12:0] = regbus.level;
      end

      REG_TAP_MASK: begin
        read_only = 1'b1;
        read_word[25:0] = regbus.live_mask;
      end

      REG_TONE_STATUS: begin
        read_only = 1'b1;
        read_word[0] = regbus.tone_lock[0];
        read_word[1] = regbus.tone_busy[0];
        read_word[2] = regbus.tone_track[0];
        read_word[8] = regbus.tone_lock[1];
        read_word[9] = regbus.tone_busy[1];
        read_word[10] = regbus.tone_track[1];
        read_word[16] = regbus.acq_busy;
      end

      REG_TONE0_FREQ: begin
        read_only = 1'b1;
        read_word[23:0] = regbus.tone_freq[0];
      end

      REG_TONE1_FREQ: begin
        read_only = 1'b1;
        read_word[23:0] = regbus.tone_freq[1];
      end

      REG_SAT_FLAGS: begin
        read_word[8:0] = sat_flags;
        sat_clear_request = strobed_data[8:0];
      end

      REG_IRQ_STATUS: begin
        read_word[9:0] = irq_status;
        irq_clear_request = strobed_data[9:0];
      end

      REG_IRQ_ENABLE: begin
        read_word[9:0] = irq_enable;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        irq_enable_next = write_word[9:0];
      end

      REG_BETA: begin
        read_only = 1'b1;
        read_word[9:0] = regbus.beta;
      end

      REG_TAP_WRITE: begin
        read_word[13:0] = tap_data;
        read_word[20:16] = tap_index;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        tap_data_next = write_word[13:0];
        tap_index_next = write_word[20:16];
        tap_request = byte_mask[8*TAP_ACTION_BYTE];
      end

      REG_SHADOW_CTRL: begin
        capture_request = strobed_data[CAPTURE_BIT];
      end

      REG_SHADOW_LEVEL: begin
        read_only = 1'b1;
        read_word[12:0] = shadow_level;
      end

      REG_SHADOW_MSE: begin
        read_only = 1'b1;
        read_word[15:0] = shadow_mse;
      end

      REG_SHADOW_TONE0_FREQ: begin
        read_only = 1'b1;
        read_word[23:0] = shadow_freq[0];
      end

      REG_SHADOW_TONE0_W: begin
        read_only = 1'b1;
        read_word[15:0] = shadow_weight_re[0];
        read_word[31:16] = shadow_weight_im[0];
      end

      REG_SHADOW_TONE1_FREQ: begin
        read_only = 1'b1;
        read_word[23:0] = shadow_freq[1];
      end

      REG_SHADOW_TONE1_W: begin
        read_only = 1'b1;
        read_word[15:0] = shadow_weight_re[1];
        read_word[31:16] = shadow_weight_im[1];
      end

      [REG_SHADOW_FFE : REG_SHADOW_FFE_LAST]: begin
        read_only = 1'b1;
        read_word = APB_DATA_W'(shadow_ffe[ffe_select]);
      end

      [REG_SHADOW_DFE : REG_SHADOW_DFE_LAST]: begin
        read_only = 1'b1;
        for (int k = 0; k < DFE_TAPS; k++) begin
          if (dfe_select == DFE_SELECT_W'(k)) read_word = APB_DATA_W'(shadow_dfe[k]);
        end
      end

      REG_MU_FFE: begin
        read_word[4:0] = config_q.mu_ffe_acq;
        read_word[12:8] = config_q.mu_ffe_track;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mu_ffe_acq = write_word[4:0];
        config_next.mu_ffe_track = write_word[12:8];
      end

      REG_MU_DFE: begin
        read_word[4:0] = config_q.mu_dfe_acq;
        read_word[12:8] = config_q.mu_dfe_track;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mu_dfe_acq = write_word[4:0];
        config_next.mu_dfe_track = write_word[12:8];
      end

      REG_MU_LEVEL: begin
        read_word[4:0] = config_q.mu_level_acq;
        read_word[12:8] = config_q.mu_level_track;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mu_level_acq = write_word[4:0];
        config_next.mu_level_track = write_word[12:8];
      end

      REG_MU_BLW: begin
        read_word[4:0] = config_q.mu_blw_gain_fast;
        read_word[12:8] = config_q.mu_blw_gain_slow;
        read_word[20:16] = config_q.mu_blw_trim;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mu_blw_gain_fast = write_word[4:0];
        config_next.mu_blw_gain_slow = write_word[12:8];
        config_next.mu_blw_trim = write_word[20:16];
      end

      REG_MU_RFI: begin
        read_word[4:0] = config_q.mu_w_pullin;
        read_word[12:8] = config_q.mu_w_track;
        read_word[20:16] = config_q.rfi_leak;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mu_w_pullin = write_word[4:0];
        config_next.mu_w_track = write_word[12:8];
        config_next.rfi_leak = write_word[20:16];
      end

      REG_TR_GAIN: begin
        read_word[4:0] = config_q.tr_kp_acq;
        read_word[12:8] = config_q.tr_ki_acq;
        read_word[20:16] = config_q.tr_kp_track;
        read_word[28:24] = config_q.tr_ki_track;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.tr_kp_acq = write_word[4:0];
        config_next.tr_ki_acq = write_word[12:8];
        config_next.tr_kp_track = write_word[20:16];
        config_next.tr_ki_track = write_word[28:24];
      end

      REG_RFI_PLL: begin
        read_word[4:0] = config_q.pll_kp_pullin;
        read_word[12:8] = config_q.pll_ki_pullin;
        read_word[20:16] = config_q.pll_kp_track;
        read_word[28:24] = config_q.pll_ki_track;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.pll_kp_pullin = write_word[4:0];
        config_next.pll_ki_pullin = write_word[12:8];
        config_next.pll_kp_track = write_word[20:16];
        config_next.pll_ki_track = write_word[28:24];
      end

      REG_DECIM: begin
        read_word[7:0] = config_q.decim;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.decim = write_word[7:0];
      end

      REG_TR_LIMIT: begin
        read_word[7:0] = config_q.tr_interval;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.tr_interval = write_word[7:0];
      end

      REG_TR_HOLD: begin
        read_word[15:0] = config_q.tr_hold_len;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.tr_hold_len = write_word[15:0];
      end

      REG_OFFSET_CFG: begin
        read_word[4:0] = config_q.mu_offset;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mu_offset = write_word[4:0];
      end

      REG_MSE_HANDOVER: begin
        read_word[15:0] = config_q.mse_handover;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mse_handover = write_word[15:0];
      end

      REG_MSE_LOCK: begin
        read_word[15:0] = config_q.mse_lock;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mse_lock = write_word[15:0];
      end

      REG_MSE_ALARM: begin
        read_word[15:0] = config_q.mse_alarm;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mse_alarm = write_word[15:0];
      end

      REG_MSE_CFG: begin
        read_word[3:0] = config_q.mse_shift;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.mse_shift = write_word[3:0];
      end

      REG_HANDOVER_DWELL: begin
        read_word[19:0] = config_q.handover_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.handover_dwell = write_word[19:0];
      end

      REG_LOCK_DWELL: begin
        read_word[19:0] = config_q.lock_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.lock_dwell = write_word[19:0];
      end

      REG_ALARM_DWELL: begin
        read_word[19:0] = config_q.alarm_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.alarm_dwell = write_word[19:0];
      end

      REG_BLIND_TIMEOUT: begin
        read_word[19:0] = config_q.blind_timeout;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.blind_timeout = write_word[19:0];
      end

      REG_SETTLE_DWELL: begin
        read_word[19:0] = config_q.settle_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.settle_dwell = write_word[19:0];
      end

      REG_PRUNE_THR: begin
        read_word[3:0] = config_q.prune_start;
        read_word[11:8] = config_q.prune_ceiling;
        read_word[19:16] = config_q.prune_step;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.prune_start = write_word[3:0];
        config_next.prune_ceiling = write_word[11:8];
        config_next.prune_step = write_word[19:16];
      end

      REG_PRUNE_GUARD: begin
        read_word[15:0] = config_q.prune_guard;
        read_word[19:16] = config_q.prune_average;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.prune_guard = write_word[15:0];
        config_next.prune_average = write_word[19:16];
      end

      REG_PRUNE_WINDOW: begin
        read_word[19:0] = config_q.prune_readapt;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.prune_readapt = write_word[19:0];
      end

      REG_PRUNE_SETTLE: begin
        read_word[19:0] = config_q.prune_settle;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.prune_settle = write_word[19:0];
      end

      REG_PRESET_CLASS: begin
        read_word[4:0] = config_q.class_gain1;
        read_word[12:8] = config_q.class_gain2;
        read_word[20:16] = config_q.class_gain3;
        read_word[24] = config_q.class_force;
        read_word[29:28] = config_q.class_forced;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.class_gain1 = write_word[4:0];
        config_next.class_gain2 = write_word[12:8];
        config_next.class_gain3 = write_word[20:16];
        config_next.class_force = write_word[24];
        config_next.class_forced = write_word[29:28];
      end

      REG_ACTIVITY: begin
        read_word[15:0] = config_q.activity_dwell;
        read_word[27:16] = config_q.activity_min;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.activity_dwell = write_word[15:0];
        config_next.activity_min = write_word[27:16];
      end

      REG_AGC_TARGET: begin
        read_word[7:0] = config_q.agc_target;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.agc_target = write_word[7:0];
      end

      REG_AGC_DEADBAND: begin
        read_word[7:0] = config_q.agc_deadband;
        read_word[15:8] = config_q.agc_track_deadband;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.agc_deadband = write_word[7:0];
        config_next.agc_track_deadband = write_word[15:8];
      end

      REG_AGC_WINDOW: begin
        read_word[3:0] = config_q.agc_window;
        read_word[7:4] = config_q.agc_settle;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.agc_window = write_word[3:0];
        config_next.agc_settle = write_word[7:4];
      end

      REG_AGC_CLIP: begin
        read_word[7:0] = config_q.agc_clip_limit;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.agc_clip_limit = write_word[7:0];
      end

      REG_SD_THRESHOLD: begin
        read_word[15:0] = config_q.sd_threshold;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.sd_threshold = write_word[15:0];
      end

      REG_SD_DWELL: begin
        read_word[15:0] = config_q.sd_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.sd_dwell = write_word[15:0];
      end

      REG_ERASE_ABS: begin
        read_word[12:0] = config_q.erase_abs;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.erase_abs = write_word[12:0];
      end

      REG_ERASE_CFG: begin
        read_word[3:0] = config_q.erase_ratio;
        read_word[15:8] = config_q.erase_guard;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.erase_ratio = write_word[3:0];
        config_next.erase_guard = write_word[15:8];
      end

      REG_RUN_CFG: begin
        read_word[7:0] = config_q.run_thr;
        read_word[11:8] = config_q.run_shift;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.run_thr = write_word[7:0];
        config_next.run_shift = write_word[11:8];
      end

      REG_RUN_HOLDOFF: begin
        read_word[15:0] = config_q.run_holdoff;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.run_holdoff = write_word[15:0];
      end

      REG_RFI_DET_THR: begin
        read_word[15:0] = config_q.rfi_det_thr;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_det_thr = write_word[15:0];
      end

      REG_RFI_REL_THR: begin
        read_word[15:0] = config_q.rfi_rel_thr;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_rel_thr = write_word[15:0];
      end

      REG_RFI_REL_DWELL: begin
        read_word[15:0] = config_q.rfi_rel_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_rel_dwell = write_word[15:0];
      end

      REG_RFI_PULLIN_TIMEOUT: begin
        read_word[19:0] = config_q.rfi_pullin_timeout;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_pullin_timeout = write_word[19:0];
      end

      REG_RFI_DUP_DIST: begin
        read_word[15:0] = config_q.rfi_dup_dist;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_dup_dist = write_word[15:0];
      end

      REG_RFI_DUP_DWELL: begin
        read_word[19:0] = config_q.rfi_dup_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_dup_dwell = write_word[19:0];
      end

      REG_RFI_PHASE_THR: begin
        read_word[11:0] = config_q.rfi_phase_thr;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_phase_thr = write_word[11:0];
      end

      REG_ACQ_CFG: begin
        read_word[2:0] = config_q.acq_avg;
        read_word[9:4] = config_q.acq_floor_ratio;
        read_word[14:12] = config_q.acq_level_guard;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.acq_avg = write_word[2:0];
        config_next.acq_floor_ratio = write_word[9:4];
        config_next.acq_level_guard = write_word[14:12];
      end

      REG_ACQ_DET_THR: begin
        read_word[23:0] = config_q.acq_det_thr;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.acq_det_thr = write_word[23:0];
      end

      REG_ACQ_REST: begin
        read_word[15:0] = config_q.acq_rest;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.acq_rest = write_word[15:0];
      end

      REG_ORDER_LIMIT: begin
        read_word[11:0] = config_q.order_limit;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.order_limit = write_word[11:0];
      end

      REG_ACTIVITY_MAX: begin
        read_word[11:0] = config_q.activity_max;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.activity_max = write_word[11:0];
      end

      REG_LOSS_DWELL: begin
        read_word[DWELL_W-1:0] = config_q.loss_dwell;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.loss_dwell = write_word[DWELL_W-1:0];
      end

      REG_RFI_CONFIRM: begin
        read_word[19:0] = config_q.rfi_confirm;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_confirm = write_word[19:0];
      end

      REG_RFI_FREEZE: begin
        read_word[19:0] = config_q.rfi_freeze;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_freeze = write_word[19:0];
      end

      REG_RFI_CROSS: begin
        read_word[15:0] = config_q.rfi_cross_dist;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.rfi_cross_dist = write_word[15:0];
      end

      REG_RFI_CROSS_PLL: begin
        read_word[4:0] = config_q.pll_kp_cross;
        read_word[12:8] = config_q.pll_ki_cross;
        read_word[20:16] = config_q.rfi_drift_shift;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.pll_kp_cross = write_word[4:0];
        config_next.pll_ki_cross = write_word[12:8];
        config_next.rfi_drift_shift = write_word[20:16];
      end

      REG_LOSS_HOLDOFF: begin
        read_word[DWELL_W-1:0] = config_q.loss_holdoff;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.loss_holdoff = write_word[DWELL_W-1:0];
      end

      REG_ALARM_RELEASE: begin
        read_word[DWELL_W-1:0] = config_q.alarm_release;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.alarm_release = write_word[DWELL_W-1:0];
      end

      REG_BLW_CORNER: begin
        read_word[4:0] = config_q.blw_corner_a;
        read_word[12:8] = config_q.blw_corner_b;
        write_word = merge_bytes(read_word, byte_mask, strobed_data);
        config_next.blw_corner_a = write_word[4:0];
        config_next.blw_corner_b = write_word[12:8];
      end

      REG_BLW_GAIN: begin
        read_only = 1'b1;
        read_word[BLW_READ_W-1:0] = regbus.blw_gain;
      end

      REG_BLW_TRIM: begin
        read_only = 1'b1;
        read_word[BLW_READ_W-1:0] = regbus.blw_trim;
      end

      default: begin
        mapped = 1'b0;
      end
    endcase
  end

endmodule
