// Echo canceller unit testbench

`ifndef EC_UPDATE
`define EC_UPDATE u_ec.coef_update
`endif

module tb_t1l_ec;
  import amq_t1l_pkg::*;
  import amq_t1l_unit_rng_pkg::amq_t1l_unit_rng;
  import amq_t1l_ec_model_pkg::*;

  localparam real SAMPLE_LSB = 2.0 ** (-SAMPLE_FRAC);
  localparam real COEF_LSB = 2.0 ** (-EC_COEF_FRAC);
  localparam real EQ_LSB = 2.0 ** (-EQ_FRAC);
  localparam int SAMPLE_HIGH = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_LOW = -(2 ** (SAMPLE_W - 1));
  localparam int EQ_HIGH = 2 ** (EQ_W - 1) - 1;
  localparam int EQ_LOW = -(2 ** (EQ_W - 1));
  localparam int COEF_HIGH = 2 ** (EC_COEF_W - 1) - 1;
  localparam int COEF_LOW = -(2 ** (EC_COEF_W - 1));
  localparam int ACC_EXT = EC_ACC_W - EC_COEF_W;
  localparam longint ACC_HIGH = 2 ** (EC_ACC_W - 1) - 1;
  localparam longint ACC_LOW = -(2 ** (EC_ACC_W - 1));
  localparam int STEP_LIMIT = 26;
  localparam int X_SLOT = 3;
  localparam int SAT_MATCH_CYCLES = 2;

  // Bits of regbus.sat_ec
  localparam int EC_SAT_COEF = 0;
  localparam int EC_SAT_TAIL = 1;

  // Worst difference between two cancellers that hold the same taps: one
  // coefficient LSB on each of the 64 taps and the tail, whether they are
  // rounded or truncated, and one LSB of the estimate, in sample units
  localparam real FORMAT_TOLERANCE = COEF_LSB * (EC_TAPS + 1) + SAMPLE_LSB;

  // Tail gain step of the convergence tests. The low-pass of the symbols has
  // a variance near 2^-6.6 at the reset pole, so the gain settles in a few
  // thousand symbols at this step.
  localparam shift_t TAIL_SHIFT = 5'd4;

  logic clk;
  logic rst_n;
  amq_t1l_unit_rng rng;

  amq_t1l_sample_if sample ();
  amq_t1l_echo_if echo ();
  amq_t1l_eq_if equalized ();
  amq_t1l_dec_if decision ();
  amq_t1l_ctrl_if ctrl ();
  amq_t1l_reg_if regbus ();

  amq_t1l_ec u_ec (
      .clk      (clk),
      .rst_n    (rst_n),
      .sample   (sample),
      .echo     (echo),
      .equalized(equalized),
      .decision (decision),
      .ctrl     (ctrl),
      .regbus   (regbus)
  );

  initial clk = 1'b0;
  always #8 clk = ~clk;

  // Stimulus held by the tests
  cfg_t cfg;
  state_e drive_state;
  logic drive_adapt;
  logic drive_dd;
  logic drive_every;
  logic drive_tx;
  logic drive_valid;
  int decim;  // strobe on one frame in decim, 1 for every frame
  real far_amplitude;
  real noise_sigma;
  int ffe_int[FFE_TAPS];
  real ffe[FFE_TAPS];
  int symbol_mode;  // 0 random, else the constant symbol
  bit x_fixed_on;
  int x_fixed;

  // One-cycle events at a slot of the next frame (-1 for none)
  int clear_slot;
  int frame_error_slot;
  int flush_slot;
  int write_slot;
  int write_index;
  int write_data;
  int freeze_slot;
  int unfreeze_slot;

  // Frame state
  int frame;
  int cycle;
  int errors;
  int strobe_frames;
  symbol_history history;
  echo_path path;
  ec_model model;
  int x_int[RING];
  int far_int[RING];
  int xc_int[RING];
  int est_int[RING];
  int error_int[RING];
  real echo_true[RING];
  real xc_model[RING];
  real est_model[RING];
  real error_model[RING];
  bit strobe_of[RING];
  bit active_of[RING];
  int far_symbol[RING];

  // Bit-exact model of the documented datapath
  longint acc[EC_TAPS];
  longint tail_acc;
  int lane_tap[EC_TAPS];  // taps as the lanes read them in the previous frame
  int lane_tap_next[EC_TAPS];
  int estimate_expected;
  bit estimate_check;
  bit frame_active;
  bit frame_dd;
  int frame_shift;
  longint frame_error;
  longint frame_tail_error;
  int frame_first_dropped;
  bit frame_cleared;
  bit direct_error_ok;
  int tx_count;
  int sat_coef_due[$];
  int sat_tail_due[$];

  // Observations
  int update_cycles;
  int update_bursts;
  int update_frames;
  bit update_last;
  int estimates_checked;
  int sat_coef_pulses;
  int sat_tail_pulses;
  int full_rise_frame;
  bit full_last;
  int coef_now[EC_TAPS+1];
  real residual_power;
  real model_residual_power;
  real difference_power;
  real difference_worst;
  real echo_power;
  int compared;

  function automatic void fail(string message);
    errors++;
    $error("t1l_ec: frame %0d cycle %0d: %s", frame, cycle, message);
  endfunction

  function automatic longint saturate(longint value, longint high, longint low);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic int quantize(real value, real lsb, int high, int low);
    return int'(saturate(longint'($floor(value / lsb + 0.5)), high, low));
  endfunction

  function automatic int random_symbol();
    return rng.range(-1, 1);
  endfunction

  function automatic real step_of(int shift);
    if (shift > STEP_LIMIT) return 0.0;
    return 1.0 / real'(longint'(1) << shift);
  endfunction

  // Names for the progress lines, held as strings so that every simulator prints them unpadded
  function automatic string gear_name(bit dd);
    string name = "direct";
    if (dd) name = "decision-directed";
    return name;
  endfunction

  function automatic string direction(int sign);
    string name = "down";
    if (sign > 0) name = "up";
    return name;
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio + 1.0e-30);
  endfunction

  // Step of the documented update: X / 2^mu rounded half up, 0 past the limit
  function automatic longint step_code(longint value, int shift);
    if (shift == 0) return value;
    if (shift > STEP_LIMIT) shift = STEP_LIMIT;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic real tap_of(int k);
    return real'(coef_now[k]) * COEF_LSB;
  endfunction

  function automatic bit is_ec_index(int index);
    return index < TAP_EC_BASE + EC_TAPS || index == TAP_EC_TAIL;
  endfunction

  // Apply the FFE taps given in s3.12
  function automatic void set_ffe(int taps[FFE_TAPS]);
    for (int j = 0; j < FFE_TAPS; j++) begin
      ffe_int[j] = taps[j];
      ffe[j] = real'(taps[j]) * COEF_LSB;
    end
  endfunction

  // Prepare the stimulus of frame n before its slot 0
  function automatic void open_frame();
    int  symbol;
    real echo_value;
    symbol = !drive_tx ? 0 : (symbol_mode != 0) ? symbol_mode : random_symbol();
    history.put(frame, symbol, cfg.ec_delay, cfg.tail_pole_ec, ffe_int);
    active_of[ring_index(frame)] = drive_tx;
    strobe_of[ring_index(frame)] = (decim <= 1) || (frame % decim == 0);
    far_symbol[ring_index(frame)] = random_symbol();
    echo_value = path.echo(history, frame);
    echo_true[ring_index(frame)] = echo_value;
    far_int[ring_index(frame)] = quantize(far_amplitude * real'(far_symbol[ring_index(frame)]),
                                          SAMPLE_LSB, SAMPLE_HIGH, SAMPLE_LOW);
    x_int[ring_index(
        frame
    )] = int'(saturate(
        longint'(far_int[ring_index(
            frame
        )]) + quantize(
            echo_value + noise_sigma * rng.gaussian(), SAMPLE_LSB, SAMPLE_HIGH, SAMPLE_LOW
        ),
        SAMPLE_HIGH,
        SAMPLE_LOW
    ));
    if (x_fixed_on) x_int[ring_index(frame)] = x_fixed;
  endfunction

  // Slicer error of symbol m through the FFE, on the block's x_c and on the model's
  function automatic void form_error(int m);
    longint sum = 0;
    real model_sum = 0.0;
    for (int j = 0; j < FFE_TAPS; j++) begin
      sum += longint'(ffe_int[j]) * (xc_int[ring_index(
          m+FFE_CURSOR-j
      )] - far_int[ring_index(
          m+FFE_CURSOR-j
      )]);
      model_sum += ffe[j] * (xc_model[ring_index(
          m+FFE_CURSOR-j
      )] - real'(far_int[ring_index(
          m+FFE_CURSOR-j
      )]) * SAMPLE_LSB);
    end
    sum = (sum + (longint'(1) << (EC_COEF_FRAC + SAMPLE_FRAC - EQ_FRAC - 1))) >>>
        (EC_COEF_FRAC + SAMPLE_FRAC - EQ_FRAC);
    error_int[ring_index(m)] = int'(saturate(sum, EQ_HIGH, EQ_LOW));
    error_model[ring_index(m)] = model_sum;
  endfunction

  // Drive the ports of one slot
  function automatic void drive_slot(int slot);
    int m = frame - DEC_LAG;
    sample.slot = slot_t'(slot);
    sample.aligned = 1'b1;
    sample.frame_error = slot == frame_error_slot;
    sample.tx_symbol = symbol_t'(history.at(frame));
    sample.tx_active = active_of[ring_index(frame)];
    sample.x_valid = slot == X_SLOT;
    if (slot == X_SLOT) sample.x_c = sample_t'(xc_int[ring_index(frame)]);

    decision.valid = (slot == 0) && drive_valid;
    if (slot == 0) begin
      decision.symbol = symbol_t'(far_symbol[ring_index(m)]);
      decision.error = eq_t'(error_int[ring_index(m)]);
      decision.level = level_t'(1 << LEVEL_FRAC);
      decision.mse = '0;
      decision.activity_low = 1'b0;
    end

    ctrl.state = drive_state;
    ctrl.strobe = (slot == 0) && strobe_of[ring_index(frame)];
    ctrl.adapt_ec = drive_adapt;
    ctrl.ec_dd = drive_dd;
    ctrl.ec_every = drive_every;
    ctrl.ec_clear = slot == clear_slot;
    ctrl.flush = slot == flush_slot;
    if (slot == freeze_slot) cfg.freeze = 1'b1;
    if (slot == unfreeze_slot) cfg.freeze = 1'b0;

    regbus.cfg = cfg;
    regbus.restart = 1'b0;
    regbus.update_stop = 1'b0;
    regbus.tap_write = slot == write_slot;
    regbus.tap_index = TAP_INDEX_W'(write_index);
    regbus.tap_data = TAP_DATA_W'(write_data);
    for (int j = 0; j < FFE_TAPS; j++) equalized.coef[j] = ffe_coef_t'(ffe_int[j]);
  endfunction

  // Expected estimate of frame n from the taps the lanes read in frame n - 1
  function automatic void expect_estimate();
    longint sum = 0;
    longint tail = 0;
    for (int k = 0; k < EC_TAPS; k++) sum += longint'(lane_tap[k]) * history.r(frame - k);
    if (cfg.tail_en) begin
      tail = (longint'(coef_now[EC_TAPS]) * history.lowpass_code_at(frame)) >>> TAIL_STATE_FRAC;
      if (tail > COEF_HIGH || tail < COEF_LOW) note_clip(sat_tail_due);
      tail = saturate(tail, COEF_HIGH, COEF_LOW);
    end
    sum = (sum + tail + 2) >>> 2;
    if (cfg.ec_en && (sum > SAMPLE_HIGH || sum < SAMPLE_LOW)) note_clip(sat_coef_due);
    estimate_expected = cfg.ec_en ? int'(saturate(sum, SAMPLE_HIGH, SAMPLE_LOW)) : 0;
    estimate_check = 1'b1;
  endfunction

  // Note a clip of this cycle, one per cycle, since one pulse covers every clip of its cycle
  function automatic void note_clip(ref int due[$]);
    if (due.size() == 0 || due[$] != cycle) due.push_back(cycle);
  endfunction

  // Match the saturation pulses with the clips of the model
  function automatic void match_pulses(string name, ref int due[$], input bit pulse);
    if (pulse) begin
      if (due.size() == 0) fail($sformatf("%s pulse without a clip", name));
      else void'(due.pop_front());
    end
    if (due.size() > 0 && cycle - due[0] > SAT_MATCH_CYCLES) begin
      fail($sformatf("no %s pulse for the clip of cycle %0d", name, due[0]));
      void'(due.pop_front());
    end
  endfunction

  // Check the block against the bit-exact model in one cycle, then step the model
  function automatic void observe_slot(int slot);
    bit update = `EC_UPDATE !== '0;
    bit squash;
    bit running;
    int expected_full;
    longint sum;

    // Coefficients
    for (int k = 0; k < EC_TAPS; k++) coef_now[k] = regbus.ec_coef[k];
    coef_now[EC_TAPS] = regbus.ec_tail_gain;
    for (int k = 0; k < EC_TAPS; k++) begin
      if (coef_now[k] != int'(acc[k] >>> ACC_EXT))
        fail($sformatf("tap %0d reads %0d, model %0d", k, coef_now[k], acc[k] >>> ACC_EXT));
    end
    if (coef_now[EC_TAPS] != int'(tail_acc >>> ACC_EXT))
      fail($sformatf("tail gain reads %0d, model %0d", coef_now[EC_TAPS], tail_acc >>> ACC_EXT));

    // Estimate of this frame, registered at the end of slot 0
    if (slot == 1 && estimate_check) begin
      if (int'(echo.estimate) != estimate_expected)
        fail($sformatf("estimate %0d, model %0d", echo.estimate, estimate_expected));
      estimates_checked++;
    end
    if (slot == 0) begin
      lane_tap = lane_tap_next;
      expect_estimate();
    end
    for (int l = 0; l < EC_LANES; l++) lane_tap_next[slot*EC_LANES+l] = coef_now[slot*EC_LANES+l];

    // Transmit history count, taken at the end of slot 0
    expected_full = tx_count >= EC_TAPS + cfg.ec_delay;
    if (ctrl.history_full !== expected_full[0])
      fail($sformatf(
           "history_full %b in slot %0d, model %0d (count %0d)",
           ctrl.history_full,
           slot,
           expected_full,
           tx_count
           ));
    if (slot == 0) tx_count = sample.tx_active ? ((tx_count < 127) ? tx_count + 1 : 127) : 0;
    if (slot == 1 && ctrl.history_full && !full_last) full_rise_frame = frame;
    if (slot == 1) full_last = ctrl.history_full;

    // Update enable of this cycle
    squash = ctrl.flush || ctrl.ec_clear || sample.frame_error ||
        (regbus.tap_write && is_ec_index(regbus.tap_index));
    running = ctrl.adapt_ec && sample.tx_active && cfg.ec_en && !cfg.freeze && !squash;
    if (slot == 0) begin
      frame_dd = ctrl.ec_dd;
      frame_active = running && (ctrl.strobe || ctrl.ec_every) &&
          (frame_dd ? decision.valid : direct_error_ok);
      frame_shift = !frame_dd ? cfg.mu_ec_direct : (drive_state == ST_TRACK) ? cfg.mu_ec_track :
          cfg.mu_ec_dd;
      frame_error = frame_dd ? longint'(decision.error) <<< 10 : longint'(sample.x_c) <<< 12;
      frame_tail_error = frame_dd ? longint'(decision.error) : longint'(sample.x_c) <<< 2;
      frame_first_dropped = frame_active ? FRAME_CYCLES : 0;
      frame_cleared = 1'b0;
    end else if (frame_active && !running) begin
      frame_active = 1'b0;
      frame_first_dropped = slot;
    end
    // The direct gear's error is in flight from the end of slot 2 of the frame before
    if (slot == 2) direct_error_ok = !squash && !cfg.freeze;
    else if (squash || cfg.freeze) direct_error_ok = 1'b0;

    if (update !== frame_active)
      fail($sformatf("coef_update %b in slot %0d, model %b", update, slot, frame_active));
    if (update) update_cycles++;
    if (update && !update_last) update_bursts++;
    if (update && slot == 0) update_frames++;
    update_last = update;

    // Land this slot's group of taps and, in slot 1, the tail gain
    if (frame_active) begin
      longint step = step_code(frame_error, frame_shift);
      for (int l = 0; l < EC_LANES; l++) begin
        int k = slot * EC_LANES + l;
        int regressor = frame_dd ? history.sign_at(
            frame - FFE_CURSOR - k
        ) : history.r(
            frame - 1 - k
        );
        sum = acc[k] + regressor * step;
        if (sum > ACC_HIGH || sum < ACC_LOW) note_clip(sat_coef_due);
        acc[k] = saturate(sum, ACC_HIGH, ACC_LOW);
      end
      if (slot == 1 && cfg.tail_en) begin
        longint regressor = frame_dd ? history.sign_lowpass_code_at(
            frame
        ) : history.lowpass_code_at(
            frame - 1
        );
        sum = tail_acc + ((frame_tail_error * regressor) >>> (8 + cfg.mu_tail_ec));
        if (sum > ACC_HIGH || sum < ACC_LOW) note_clip(sat_tail_due);
        tail_acc = saturate(sum, ACC_HIGH, ACC_LOW);
      end
    end

    // Saturation pulses, in the cycle of the clip or up to two cycles later
    match_pulses("SAT_EC_COEF", sat_coef_due, regbus.sat_ec[EC_SAT_COEF]);
    match_pulses("SAT_TAIL", sat_tail_due, regbus.sat_ec[EC_SAT_TAIL]);
    if (regbus.sat_ec[EC_SAT_COEF]) sat_coef_pulses++;
    if (regbus.sat_ec[EC_SAT_TAIL]) sat_tail_pulses++;

    // Software write, then clear, at the end of the cycle
    if (regbus.tap_write && regbus.tap_index < EC_TAPS) begin
      acc[regbus.tap_index] = longint'(ec_coef_t'(regbus.tap_data)) <<< ACC_EXT;
      model.tap[regbus.tap_index] = real'(ec_coef_t'(regbus.tap_data)) * COEF_LSB;
    end
    if (regbus.tap_write && regbus.tap_index == TAP_EC_TAIL) begin
      tail_acc = longint'(tail_gain_t'(regbus.tap_data)) <<< ACC_EXT;
      model.tail_gain = real'(tail_gain_t'(regbus.tap_data)) * COEF_LSB;
    end
    if (ctrl.ec_clear) begin
      foreach (acc[k]) acc[k] = 0;
      tail_acc = 0;
      model.clear();
      frame_cleared = 1'b1;
    end
  endfunction

  // Read the estimate in slot 2 and form x_c as the front end does, on the
  // block and on the model
  function automatic void sample_frame();
    real difference;
    est_int[ring_index(frame)] = echo.estimate;
    xc_int[ring_index(frame)] =
        int'(saturate(longint'(x_int[ring_index(frame)]) - echo.estimate, SAMPLE_HIGH, SAMPLE_LOW));
    model.tail_on = cfg.tail_en;
    est_model[ring_index(frame)] = cfg.ec_en ? model.estimate(history, frame) : 0.0;
    xc_model[ring_index(frame)] = real'(x_int[ring_index(frame)]) * SAMPLE_LSB -
        est_model[ring_index(frame)];
    form_error(frame - FFE_CURSOR);

    difference = real'(est_int[ring_index(frame)]) * SAMPLE_LSB - est_model[ring_index(frame)];
    residual_power += (real'(est_int[ring_index(
        frame
    )]) * SAMPLE_LSB - echo_true[ring_index(
        frame
    )]) ** 2;
    model_residual_power += (est_model[ring_index(frame)] - echo_true[ring_index(frame)]) ** 2;
    difference_power += difference ** 2;
    if (difference < 0.0) difference = -difference;
    if (difference > difference_worst) difference_worst = difference;
    echo_power += echo_true[ring_index(frame)] ** 2;
    compared++;
  endfunction

  // Step the real-valued model at the end of the frame, with the update
  // groups that the documented enables let through
  function automatic void close_frame();
    real step = step_of(frame_shift);
    real tail_step = step_of(cfg.mu_tail_ec);
    model.close_frame();
    if (frame_first_dropped > 0 && !frame_cleared) begin
      if (frame_dd)
        model.update_dd(history, frame, error_model[ring_index(frame-DEC_LAG)], step, tail_step,
                        frame_first_dropped);
      else
        model.update_direct(history, frame, xc_model[ring_index(frame-1)], step, tail_step,
                            frame_first_dropped);
    end
    if (strobe_of[ring_index(frame)]) strobe_frames++;
  endfunction

  function automatic void clear_comparison();
    residual_power = 0.0;
    model_residual_power = 0.0;
    difference_power = 0.0;
    difference_worst = 0.0;
    echo_power = 0.0;
    compared = 0;
  endfunction

  // Observe and step the models at the falling edge of every cycle that the
  // frame process drives. This runs from one place, so that the simulator
  // builds its code once.
  int observe_slot_now = -1;

  always @(negedge clk) begin
    if (observe_slot_now >= 0 && rst_n) begin
      observe_slot(observe_slot_now);
      if (observe_slot_now == 2) sample_frame();
      if (observe_slot_now == SLOT_LAST) close_frame();
    end
  end

  // Run the requested frames from one process. Each cycle is driven just after
  // its rising edge.
  int frame_requests = 0;

  task automatic frame_cycles();
    open_frame();
    for (int slot = 0; slot < FRAME_CYCLES; slot++) begin
      drive_slot(slot);
      observe_slot_now = slot;
      @(posedge clk);
      observe_slot_now = -1;
      #1;
      cycle++;
    end
    clear_slot = -1;
    frame_error_slot = -1;
    flush_slot = -1;
    write_slot = -1;
    freeze_slot = -1;
    unfreeze_slot = -1;
    frame++;
  endtask

  always begin
    wait (frame_requests > 0);
    frame_cycles();
    frame_requests--;
  end

  task automatic run_frames(int count);
    frame_requests = count;
    wait (frame_requests == 0);
  endtask

  task automatic run_frame();
    run_frames(1);
  endtask

  // Reset the block and both models, with the canceller idle
  task automatic reset_all();
    int unity[FFE_TAPS];
    cfg = CFG_RESET;
    drive_state = ST_IDLE;
    drive_adapt = 1'b0;
    drive_dd = 1'b0;
    drive_every = 1'b0;
    drive_tx = 1'b0;
    drive_valid = 1'b1;
    decim = 1;
    far_amplitude = 0.0;
    noise_sigma = 0.0;
    clear_slot = -1;
    frame_error_slot = -1;
    flush_slot = -1;
    write_slot = -1;
    write_index = 0;
    write_data = 0;
    freeze_slot = -1;
    unfreeze_slot = -1;
    symbol_mode = 0;
    x_fixed_on = 1'b0;
    x_fixed = 0;
    full_last = 1'b0;
    full_rise_frame = -1;
    history = new();
    path = new();
    model = new();
    foreach (x_int[i]) begin
      x_int[i] = 0;
      far_int[i] = 0;
      xc_int[i] = 0;
      est_int[i] = 0;
      error_int[i] = 0;
      echo_true[i] = 0.0;
      xc_model[i] = 0.0;
      est_model[i] = 0.0;
      error_model[i] = 0.0;
      strobe_of[i] = 1'b0;
      active_of[i] = 1'b0;
      far_symbol[i] = 0;
    end
    foreach (acc[k]) begin
      acc[k] = 0;
      lane_tap[k] = 0;
      lane_tap_next[k] = 0;
    end
    tail_acc = 0;
    estimate_check = 1'b0;
    frame_active = 1'b0;
    frame_first_dropped = 0;
    direct_error_ok = 1'b0;
    tx_count = 0;
    sat_coef_due.delete();
    sat_tail_due.delete();
    foreach (unity[j]) unity[j] = (j == FFE_CURSOR) ? (1 << EC_COEF_FRAC) : 0;
    set_ffe(unity);
    rst_n = 1'b0;
    run_frames(4);
    rst_n = 1'b1;
    clear_comparison();
  endtask

  // Compare the block with the model and with the echo over the frames since the last clear
  function automatic void report_comparison(string name, real tolerance, real depth_db);
    real residual_db = db(residual_power / echo_power);
    real model_db = db(model_residual_power / echo_power);
    real rms = $sqrt(difference_power / real'(compared));
    $display(
        "t1l_ec: %s: residual echo %.1f dB, model %.1f dB, estimate off the model by %.4f rms and %.4f at worst (tolerance %.4f)",
        name, residual_db, model_db, rms, difference_worst, tolerance);
    if (difference_worst > tolerance)
      fail($sformatf(
           "%s: estimate %.4f off the model, tolerance %.4f", name, difference_worst, tolerance));
    if (residual_db > depth_db)
      fail($sformatf("%s: residual echo %.1f dB, limit %.1f dB", name, residual_db, depth_db));
    if (model_db > depth_db)
      fail($sformatf("%s: model residual echo %.1f dB, limit %.1f dB", name, model_db, depth_db));
  endfunction

  // Excess estimate error of LMS at a step: mu N var(s) var(error) / 2
  function automatic real jitter_of(int shift, real error_variance);
    return $sqrt(step_of(shift) * real'(EC_TAPS + 1) * (2.0 / 3.0) * error_variance / 2.0);
  endfunction

  // Compare every tap with the echo path
  function automatic void check_taps(string name, real tolerance);
    real worst = 0.0;
    int  worst_tap = 0;
    for (int k = 0; k < EC_TAPS; k++) begin
      real off = tap_of(k) - path.tap[k];
      if (off < 0.0) off = -off;
      if (off > worst) begin
        worst = off;
        worst_tap = k;
      end
    end
    $display("t1l_ec: %s: worst tap %0d is %.5f off the echo path (tolerance %.5f)", name,
             worst_tap, worst, tolerance);
    if (worst > tolerance)
      fail(
          $sformatf(
          "%s: tap %0d is %.5f off the echo path, tolerance %.5f", name, worst_tap, worst, tolerance
          ));
  endfunction

  // Start the direct gear as the sequencer does in ECHO
  task automatic start_direct();
    drive_state = ST_ECHO;
    drive_tx = 1'b1;
    drive_adapt = 1'b1;
    drive_dd = 1'b0;
    drive_every = 1'b0;
    decim = 1;
  endtask

  // Converge on the echo alone, then anneal with a small step
  task automatic test_direct_silent();
    path.draw(1.0, rng);
    path.tail_gain = 0.25;
    noise_sigma = 2.0 * SAMPLE_LSB;
    cfg.mu_tail_ec = TAIL_SHIFT;
    start_direct();
    for (int block = 0; block < 8; block++) begin
      clear_comparison();
      run_frames(2000);
      $display(
          "t1l_ec: direct gear, far end silent, %0d symbols: residual echo %.1f dB, model %.1f dB",
          frame, db(residual_power / echo_power), db(model_residual_power / echo_power));
    end
    cfg.mu_ec_direct = 5'd13;
    cfg.mu_tail_ec   = TAIL_SHIFT + 4;
    run_frames(4000);
    clear_comparison();
    run_frames(2000);
    report_comparison("direct gear, far end silent", FORMAT_TOLERANCE + 4.0 * jitter_of(
                      13, noise_sigma ** 2), -45.0);
    check_taps("direct gear, far end silent", 4.0 * COEF_LSB + jitter_of(13, noise_sigma ** 2));
  endtask

  // Converge with an uncorrelated far-end signal 6 dB under the echo, then anneal
  task automatic test_direct_far();
    real variance;
    path.draw(1.0, rng);
    path.tail_gain = 0.25;
    far_amplitude = 0.35;
    noise_sigma = 4.0 * SAMPLE_LSB;
    variance = far_amplitude ** 2 * 2.0 / 3.0 + noise_sigma ** 2;
    cfg.mu_tail_ec = TAIL_SHIFT;
    start_direct();
    for (int block = 0; block < 8; block++) begin
      clear_comparison();
      run_frames(2500);
      $display(
          "t1l_ec: direct gear, far end present, %0d symbols: residual echo %.1f dB, model %.1f dB",
          frame, db(residual_power / echo_power), db(model_residual_power / echo_power));
    end
    cfg.mu_ec_direct = 5'd11;
    cfg.mu_tail_ec   = TAIL_SHIFT + 2;
    run_frames(10000);
    cfg.mu_ec_direct = 5'd13;
    cfg.mu_tail_ec   = TAIL_SHIFT + 4;
    run_frames(30000);
    clear_comparison();
    run_frames(2000);
    report_comparison("direct gear, far end present", FORMAT_TOLERANCE + 4.0 * jitter_of(
                      13, variance), -28.0);
  endtask

  // Start from a partly converged direct gear, then let the slicer error
  // through an FFE take the residual down
  task automatic test_dd();
    int taps[FFE_TAPS] = '{
        -61,
        184,
        -451,
        4096,
        -1229,
        532,
        -205,
        102,
        -41,
        20,
        8,
        -12,
        6,
        0,
        -4,
        2
    };
    path.draw(1.0, rng);
    path.tail_gain = 0.2;
    far_amplitude = 0.35;
    noise_sigma = 2.0 * SAMPLE_LSB;
    set_ffe(taps);
    cfg.mu_tail_ec = TAIL_SHIFT;
    start_direct();
    run_frames(3000);
    $display("t1l_ec: direct gear for %0d symbols, residual echo %.1f dB", frame, db(
             residual_power / echo_power));

    $display("t1l_ec: decision-directed gear in TRAIN, step 2^-%0d", cfg.mu_ec_dd);
    drive_state = ST_TRAIN;
    drive_dd = 1'b1;
    for (int block = 0; block < 10; block++) begin
      clear_comparison();
      run_frames(3000);
      $display("t1l_ec: decision-directed gear, %0d symbols: residual echo %.1f dB, model %.1f dB",
               frame, db(residual_power / echo_power), db(model_residual_power / echo_power));
    end

    $display("t1l_ec: decision-directed gear in TRACK, one strobe in %0d, step 2^-%0d", cfg.decim,
             cfg.mu_ec_track);
    drive_state = ST_TRACK;
    decim = cfg.decim;
    run_frames(16000);
    clear_comparison();
    run_frames(2000);
    report_comparison("decision-directed gear", FORMAT_TOLERANCE + 4.0 * jitter_of(
                      cfg.mu_ec_track, (noise_sigma ** 2) * 1.6), -40.0);
  endtask

  // Converge briefly in the direct gear, so every later event meets live updates
  task automatic warm_up(int frames);
    path.draw(1.0, rng);
    path.tail_gain = 0.25;
    noise_sigma = 2.0 * SAMPLE_LSB;
    far_amplitude = 0.2;
    cfg.mu_tail_ec = TAIL_SHIFT;
    start_direct();
    run_frames(frames);
  endtask

  // Run frames and check that no coefficient changes and no update enable rises
  task automatic expect_quiet(string name, int frames);
    int cycles;
    int held[EC_TAPS+1];
    run_frames(1);
    cycles = update_cycles;
    held   = coef_now;
    run_frames(frames);
    if (update_cycles != cycles)
      fail($sformatf("%s: update enable high in %0d cycles", name, update_cycles - cycles));
    if (coef_now != held) fail($sformatf("%s: a coefficient moved", name));
    $display("t1l_ec: %s: no update over %0d symbols", name, frames);
  endtask

  // Check that updates run on every frame
  task automatic expect_updates(string name, int frames);
    int counted = update_frames;
    run_frames(frames);
    if (update_frames - counted < frames - 1)
      fail($sformatf("%s: updates in %0d of %0d frames", name, update_frames - counted, frames));
    $display("t1l_ec: %s: updates in %0d of %0d frames", name, update_frames - counted, frames);
  endtask

  // No update while tx_active is low, frozen, not enabled or without a strobe
  task automatic test_quiet();
    warm_up(3000);
    expect_updates("direct gear", 50);

    drive_tx = 1'b0;
    expect_quiet("tx_active low", 300);
    drive_tx = 1'b1;
    expect_updates("tx_active high again", 50);

    cfg.freeze = 1'b1;
    expect_quiet("CTRL.FREEZE set", 300);
    cfg.freeze = 1'b0;
    expect_updates("CTRL.FREEZE cleared", 50);

    drive_adapt = 1'b0;
    expect_quiet("adapt_ec low", 300);
    drive_adapt = 1'b1;
    expect_updates("adapt_ec high again", 50);

    cfg.ec_en = 1'b0;
    expect_quiet("CTRL.EC_EN clear", 300);
    cfg.ec_en = 1'b1;
    expect_updates("CTRL.EC_EN set again", 50);

    cfg.tail_en = 1'b0;
    expect_updates("CTRL.TAIL_EN clear", 300);
    cfg.tail_en = 1'b1;

    drive_dd = 1'b1;
    drive_state = ST_TRAIN;
    drive_valid = 1'b0;
    expect_quiet("decision-directed gear without a broadcast", 300);
    drive_valid = 1'b1;
    expect_updates("decision-directed gear with a broadcast", 50);

    $display("t1l_ec: TRACK with no strobe");
    drive_state = ST_TRACK;
    decim = 1000000;
    expect_quiet("decision-directed gear in TRACK without a strobe", 300);
    drive_dd = 1'b0;
    expect_quiet("direct gear in TRACK without a strobe", 300);
    drive_every = 1'b1;
    expect_updates("direct gear in TRACK with ec_every", 100);
    drive_dd = 1'b1;
    expect_updates("decision-directed gear in TRACK with ec_every", 100);
  endtask

  // One update per strobe in TRACK, DECIM 16
  task automatic test_track();
    int bursts;
    int strobes;
    warm_up(3000);
    drive_state = ST_TRACK;
    for (int gear = 0; gear < 2; gear++) begin
      drive_dd = gear == 1;
      decim = cfg.decim;
      run_frames(32);
      bursts  = update_bursts;
      strobes = strobe_frames;
      run_frames(16 * 200);
      bursts  = update_bursts - bursts;
      strobes = strobe_frames - strobes;
      $display("t1l_ec: %s gear in TRACK: %0d update frames on %0d strobes in %0d symbols",
               gear_name(gear == 1), bursts, strobes, 16 * 200);
      if (bursts != strobes) fail($sformatf("%0d update frames on %0d strobes", bursts, strobes));
    end
  endtask

  // Echo clear and flush in every slot, in both gears, and freeze in every slot
  task automatic test_clear();
    warm_up(3000);
    for (int gear = 0; gear < 2; gear++) begin
      drive_dd = gear == 1;
      drive_state = gear == 1 ? ST_TRAIN : ST_ECHO;
      for (int slot = 0; slot < FRAME_CYCLES; slot++) begin
        run_frames(400);
        flush_slot = slot;
        run_frames(100);
        clear_slot = slot;
        run_frames(1);
      end
      $display("t1l_ec: %s gear: flush and echo clear in every slot", gear_name(gear == 1));
      drive_dd = 1'b0;
      drive_state = ST_ECHO;
      run_frames(3000);
    end
    $display("t1l_ec: clear and a tap write in the same cycle");
    for (int slot = 0; slot < FRAME_CYCLES; slot++) begin
      write_index = (slot == 3) ? TAP_EC_TAIL : slot * 9;
      write_data  = 1234;
      write_slot  = slot;
      clear_slot  = slot;
      run_frames(20);
    end
    $display("t1l_ec: freeze and release in every slot");
    for (int slot = 0; slot < FRAME_CYCLES; slot++) begin
      freeze_slot = slot;
      run_frames(20);
      unfreeze_slot = (slot + 3) % FRAME_CYCLES;
      run_frames(50);
    end
  endtask

  // A frame error in every slot drops the rest of the update, and in the direct gear from slot
  // 2 on the next frame's update as well
  task automatic test_frame_error();
    warm_up(3000);
    for (int gear = 0; gear < 2; gear++) begin
      int frames = update_frames;
      drive_dd = gear == 1;
      drive_state = gear == 1 ? ST_TRAIN : ST_ECHO;
      run_frames(100);
      for (int slot = 0; slot < FRAME_CYCLES; slot++) begin
        frame_error_slot = slot;
        run_frames(30);
        frame_error_slot = slot;
        run_frame();
        frame_error_slot = (slot + 3) % FRAME_CYCLES;
        run_frames(30);
      end
      $display("t1l_ec: %s gear: frame errors in every slot, %0d update frames checked", gear_name(
               gear == 1), update_frames - frames);
    end
  endtask

  // Software write of one coefficient
  task automatic write_tap(int index, int value, int slot);
    write_index = index;
    write_data  = value & 16'hFFFF;
    write_slot  = slot;
    run_frame();
  endtask

  // Every tap and the tail gain written and read back, indices outside the
  // canceller ignored, and writes that meet live updates
  task automatic test_write();
    int values[EC_TAPS+1];
    for (int k = 0; k <= EC_TAPS; k++) begin
      values[k] = rng.range(-32768, 32767);
      write_tap(k == EC_TAPS ? TAP_EC_TAIL : k, values[k], k % FRAME_CYCLES);
    end
    run_frames(2);
    for (int k = 0; k <= EC_TAPS; k++)
      if (coef_now[k] != values[k])
        fail($sformatf("coefficient %0d reads %0d, written %0d", k, coef_now[k], values[k]));
    $display("t1l_ec: wrote and read back 64 taps and the tail gain");
    for (int index = EC_TAPS; index <= TAP_LAST + 20; index++) begin
      if (index == TAP_EC_TAIL) continue;
      write_tap(index, 16'h1234, index % FRAME_CYCLES);
    end
    run_frames(2);
    $display("t1l_ec: writes of indices 64 to 119 outside the canceller changed nothing");

    $display("t1l_ec: writes that meet live updates, in every slot");
    warm_up(2000);
    for (int n = 0; n < 64; n++) begin
      int index = (n % 9 == 8) ? TAP_EC_TAIL : rng.range(0, EC_TAPS - 1);
      write_tap(index, rng.range(-2000, 2000), n % FRAME_CYCLES);
      run_frames(20);
    end
    drive_dd = 1'b1;
    drive_state = ST_TRAIN;
    for (int n = 0; n < 32; n++) begin
      int index = (n % 9 == 8) ? TAP_EC_TAIL : rng.range(0, EC_TAPS - 1);
      write_tap(index, rng.range(-2000, 2000), n % FRAME_CYCLES);
      run_frames(20);
    end
  endtask

  // Bulk delays: the echo path starts EC_DELAY symbols late, and
  // history_full rises in slot 1 of frame a + 63 + D
  task automatic test_delay();
    int delays[4] = '{0, 5, 37, 63};
    foreach (delays[d]) begin
      reset_all();
      cfg.ec_delay = EC_DELAY_W'(delays[d]);
      path.draw(1.0, rng);
      path.tail_gain = 0.25;
      noise_sigma = 2.0 * SAMPLE_LSB;
      cfg.mu_tail_ec = TAIL_SHIFT;
      run_frames(10);
      start_direct();
      begin
        int rise = frame;
        full_rise_frame = -1;
        run_frames(EC_TAPS + delays[d] + 10);
        $display("t1l_ec: bulk delay %0d: history_full rose %0d frames after tx_active", delays[d],
                 full_rise_frame - rise);
        if (full_rise_frame - rise != EC_TAPS - 1 + delays[d])
          fail($sformatf(
               "history_full rose %0d frames after tx_active, expected %0d",
               full_rise_frame - rise,
               EC_TAPS - 1 + delays[d]
               ));
      end
      run_frames(12000);
      cfg.mu_ec_direct = 5'd13;
      cfg.mu_tail_ec   = TAIL_SHIFT + 4;
      run_frames(4000);
      clear_comparison();
      run_frames(2000);
      report_comparison($sformatf("bulk delay %0d", delays[d]), FORMAT_TOLERANCE + 4.0 * jitter_of(
                        13, noise_sigma ** 2), -45.0);
      check_taps($sformatf("bulk delay %0d", delays[d]), 4.0 * COEF_LSB + jitter_of(
                 13, noise_sigma ** 2));
      drive_tx = 1'b0;
      run_frames(2);
    end
  endtask

  // Saturate a tap, the tail gain and the estimate in both directions
  task automatic test_saturate();
    for (int sign = -1; sign <= 1; sign += 2) begin
      reset_all();
      cfg.mu_ec_direct = 5'd0;
      cfg.mu_tail_ec = 5'd31;
      symbol_mode = 1;
      drive_tx = 1'b1;
      drive_state = ST_ECHO;
      run_frames(EC_TAPS + 200);

      $display("t1l_ec: tap 0 pushed %s", direction(sign));
      write_tap(0, sign > 0 ? COEF_HIGH - 2 : COEF_LOW + 2, 4);
      write_tap(1, sign > 0 ? -4096 : 4096, 4);
      x_fixed_on = 1'b1;
      x_fixed = sign > 0 ? SAMPLE_HIGH : SAMPLE_LOW;
      sat_coef_pulses = 0;
      drive_adapt = 1'b1;
      run_frames(6);
      drive_adapt = 1'b0;
      run_frames(2);
      $display("t1l_ec: tap 0 at %0d, %0d SAT_EC_COEF pulses", coef_now[0], sat_coef_pulses);
      if (sat_coef_pulses == 0) fail("no SAT_EC_COEF pulse");
      if (coef_now[0] != (sign > 0 ? COEF_HIGH : COEF_LOW))
        fail($sformatf("tap 0 at %0d after saturation", coef_now[0]));

      $display("t1l_ec: every tap at full scale");
      for (int k = 0; k < EC_TAPS; k++) write_tap(k, sign > 0 ? COEF_HIGH : COEF_LOW, k % 8);
      run_frames(2);
      if (est_int[ring_index(frame-1)] != (sign > 0 ? SAMPLE_HIGH : SAMPLE_LOW))
        fail($sformatf("estimate %0d with every tap at full scale", est_int[ring_index(frame-1)]));
      for (int k = 0; k < EC_TAPS; k++) write_tap(k, 0, k % 8);

      $display("t1l_ec: tail gain pushed %s", direction(sign));
      cfg.mu_ec_direct = 5'd31;
      cfg.mu_tail_ec   = 5'd0;
      write_tap(TAP_EC_TAIL, sign > 0 ? COEF_HIGH - 2 : COEF_LOW + 2, 4);
      write_tap(0, sign > 0 ? -4096 : 4096, 4);
      sat_tail_pulses = 0;
      drive_adapt = 1'b1;
      run_frames(6);
      drive_adapt = 1'b0;
      run_frames(2);
      $display("t1l_ec: tail gain at %0d, %0d SAT_TAIL pulses", coef_now[EC_TAPS], sat_tail_pulses);
      if (sat_tail_pulses == 0) fail("no SAT_TAIL pulse");
      if (coef_now[EC_TAPS] != (sign > 0 ? COEF_HIGH : COEF_LOW))
        fail($sformatf("tail gain at %0d after saturation", coef_now[EC_TAPS]));
    end
  endtask

  // Random control and events, every cycle checked against the bit-exact model
  task automatic test_random();
    warm_up(1000);
    for (int n = 0; n < 30000; n++) begin
      if (rng.range(0, 499) == 0) drive_dd = !drive_dd;
      if (rng.range(0, 299) == 0) begin
        drive_state = state_e'(rng.range(ST_IDLE, ST_TRACK));
        decim = (drive_state == ST_TRACK) ? cfg.decim : 1;
      end
      if (rng.range(0, 199) == 0) drive_tx = !drive_tx;
      if (rng.range(0, 199) == 0) drive_adapt = !drive_adapt;
      if (rng.range(0, 299) == 0) drive_every = !drive_every;
      drive_valid = rng.range(0, 19) != 0;
      if (rng.range(0, 399) == 0) cfg.ec_en = !cfg.ec_en;
      if (rng.range(0, 399) == 0) cfg.tail_en = !cfg.tail_en;
      if (rng.range(0, 999) == 0) cfg.mu_ec_direct = shift_t'(rng.range(0, 31));
      if (rng.range(0, 999) == 0) cfg.mu_ec_dd = shift_t'(rng.range(0, 31));
      if (rng.range(0, 99) == 0) flush_slot = rng.range(0, FRAME_CYCLES - 1);
      if (rng.range(0, 999) == 0) clear_slot = rng.range(0, FRAME_CYCLES - 1);
      if (rng.range(0, 99) == 0) begin
        write_index = rng.range(0, TAP_LAST);
        write_data  = rng.range(-2000, 2000) & 16'hFFFF;
        write_slot  = rng.range(0, FRAME_CYCLES - 1);
      end
      if (!cfg.freeze && rng.range(0, 199) == 0) freeze_slot = rng.range(0, FRAME_CYCLES - 1);
      else if (cfg.freeze && rng.range(0, 9) == 0) unfreeze_slot = rng.range(0, FRAME_CYCLES - 1);
      if (n % 10000 == 9999)
        $display(
            "t1l_ec: %0d symbols, %0d update frames, %0d estimates checked",
            n + 1,
            update_frames,
            estimates_checked
        );
      run_frame();
    end
    if (update_frames < 3000) fail($sformatf("only %0d update frames", update_frames));
  endtask

  initial begin
    string name;
    int seed;
    frame = 0;
    cycle = 0;
    errors = 0;
    update_cycles = 0;
    update_bursts = 0;
    update_frames = 0;
    update_last = 1'b0;
    estimates_checked = 0;
    sat_coef_pulses = 0;
    sat_tail_pulses = 0;
    strobe_frames = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "direct_silent";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(seed);
    $display("t1l_ec: test %s", name);
    @(posedge clk);
    #1;
    reset_all();
    case (name)
      "direct_silent": test_direct_silent();
      "direct_far": test_direct_far();
      "dd": test_dd();
      "quiet": test_quiet();
      "track": test_track();
      "clear": test_clear();
      "write": test_write();
      "delay": test_delay();
      "saturate": test_saturate();
      "frame_error": test_frame_error();
      "random": test_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display("t1l_ec: %0d estimates checked against the bit-exact model", estimates_checked);
    if (estimates_checked == 0) fail("no estimate checked");
    if (errors == 0) $display("TEST t1l_ec_%s PASSED", name);
    else $display("TEST t1l_ec_%s FAILED with %0d errors", name, errors);
    $finish;
  end

endmodule
