// Tone cell unit testbench

module tb;
  import amq_pkg::*;
  import rfi_cell_model_pkg::*;

  localparam real LEVEL = 0.5;
  localparam int LEVEL_CODE = 512;
  localparam real EQ_SCALE = 1024.0;
  localparam int BCAST_DELAY = BCAST_LAT - (FE_LAT + FFE_CURSOR + FFE_LAT);
  localparam real BIN = 1.0 / 128.0;
  localparam real WORD = 16777216.0;
  localparam real DRIFT = 1.28e-9;  // 20 kHz/ms in cycles per symbol per symbol
  localparam int WINDOW = 4096;
  localparam int EQ_MAX_CODE = 2 ** (EQ_W - 1) - 1;
  localparam int EQ_MIN_CODE = -(2 ** (EQ_W - 1));
  localparam int CLIP_JUMP = 2 ** (EQ_W - 1);

  logic                      clk;
  logic                      rst_n;
  cfg_t                      cfg;
  logic                      free_all;
  logic                      hold;
  logic                      blind;
  logic                      preset_load;
  logic                      handover;
  freq_t                     handover_freq;
  logic                      duplicate;
  logic                      pair_near;
  logic                      pair_merged;
  logic                      pair_coast;
  logic                      pair_shared;
  logic signed [SLOPE_W-1:0] slope_rate;
  logic                      slope_valid;
  eq_t                       canceller_out;
  eq_t                       slicer_error;
  level_t                    level;
  logic                      adapt_ok;
  logic                      run_active;
  eq_t                       estimate;
  freq_t                     freq_word;
  weight_t                   weight_re;
  weight_t                   weight_im;
  logic        [POWER_W-1:0] power;
  logic                      busy;
  logic                      pullin;
  logic                      track;
  logic                      freezing;
  logic                      lock;
  logic                      acquired;
  logic                      lost;
  logic                      clip;

  amq_rfi_cell dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .free_all     (free_all),
      .hold         (hold),
      .blind        (blind),
      .preset_load  (preset_load),
      .handover     (handover),
      .handover_freq(handover_freq),
      .duplicate    (duplicate),
      .pair_near    (pair_near),
      .pair_merged  (pair_merged),
      .pair_coast   (pair_coast),
      .pair_shared  (pair_shared),
      .canceller_out(canceller_out),
      .slicer_error (slicer_error),
      .level        (level),
      .adapt_ok     (adapt_ok),
      .run_active   (run_active),
      .estimate     (estimate),
      .freq_word    (freq_word),
      .weight_re    (weight_re),
      .weight_im    (weight_im),
      .power        (power),
      .busy         (busy),
      .pullin       (pullin),
      .track        (track),
      .freezing     (freezing),
      .lock         (lock),
      .acquired     (acquired),
      .lost         (lost),
      .clip         (clip),
      .slope_rate   (slope_rate),
      .slope_valid  (slope_valid)
  );

  initial clk = 1'b0;
  always #4 clk = ~clk;

  rfi_cell_model model;

  // Plant
  real tone_amp;
  real tone_freq;
  real tone_drift;
  real tone_phase;
  bit tone_on;
  real noise_sigma;
  int line_level;
  int line_state;
  eq_t v_pipe[BCAST_DELAY];
  eq_t e_pipe[BCAST_DELAY];
  int symbol;

  // Measurements
  real design_residual;
  real model_residual;
  real tone_power;
  int residual_count;
  int lock_events;
  int lost_events;
  int clip_count;
  int failures;

  // Detector scoreboard
  localparam int GRADIENT_FRAC = 14;
  localparam int RAW_FRAC = WEIGHT_FRAC + GRADIENT_FRAC;
  localparam int POWER_FRAC = 12;
  localparam int DETECTOR_FRAC = 20;
  localparam longint POWER_TOP = 2 ** POWER_W - 1;
  localparam longint POWER_FLOOR = 2 ** (POWER_FRAC - 8);
  localparam longint DETECTOR_TOP = 2 ** 28 - 1;
  localparam longint DETECTOR_BOTTOM = -(2 ** 28);
  localparam longint DETECTOR_LIMIT = 182 * 2 ** DETECTOR_FRAC;
  bit check_detector;
  bit formed_keep;
  bit formed_due;
  longint formed_value;
  bit held_keep;
  bit held_due;
  longint held_value;
  int detector_checks;
  int detector_dropped;
  int detector_mismatches;
  int detector_floor;
  longint detector_largest;

  // Form the expected detector from the weight in the product and the gradient.
  // The power is |w|^2 rounded down to U4.12 and saturated, computed here and
  // never read from a power register of the design.
  function automatic longint expected_detector(longint weight_re_code, longint weight_im_code,
                                               longint gradient_re_code, longint gradient_im_code,
                                               output bit at_floor);
    longint raw;
    longint power_code;
    longint value;
    int exponent;
    raw = gradient_im_code * weight_re_code - gradient_re_code * weight_im_code;
    power_code = (weight_re_code * weight_re_code + weight_im_code * weight_im_code) >>>
        (2 * WEIGHT_FRAC - POWER_FRAC);
    if (power_code > POWER_TOP) power_code = POWER_TOP;
    at_floor = power_code < 2 * POWER_FLOOR;
    if (power_code < POWER_FLOOR) power_code = POWER_FLOOR;
    exponent = 0;
    while (2 ** (exponent + 1) <= power_code) exponent++;
    value = (raw <<< (DETECTOR_FRAC + POWER_FRAC - RAW_FRAC)) >>> exponent;
    if (value > DETECTOR_TOP) value = DETECTOR_TOP;
    if (value < DETECTOR_BOTTOM) value = DETECTOR_BOTTOM;
    return value;
  endfunction

  // Follow each detector through its two stages. One formed in a cycle of pause
  // or flush, or still in the pipeline when one starts, must never become valid.
  // Signals are sampled before the edge.
  always @(posedge clk) begin
    bit interrupted;
    bit at_floor;
    if (check_detector) begin
      interrupted = (pullin && run_active) || (busy && preset_load);

      // Compare the detector formed two cycles ago
      if (held_due && held_keep) begin
        detector_checks++;
        if (!dut.detector_valid || longint'(dut.detector) != held_value) begin
          detector_mismatches++;
          if (detector_mismatches <= 5)
            $display(
                "  detector %0d, valid %0b, where %0d is expected",
                longint'(dut.detector),
                dut.detector_valid,
                held_value
            );
        end
        if (held_value > detector_largest) detector_largest = held_value;
        if (-held_value > detector_largest) detector_largest = -held_value;
      end else if (dut.detector_valid) begin
        detector_mismatches++;
        if (detector_mismatches <= 5)
          $display("  detector %0d valid where none is due", longint'(dut.detector));
      end
      if (held_due && !held_keep) detector_dropped++;

      // Advance the pipeline
      held_due   = formed_due;
      held_keep  = formed_keep && !interrupted && busy;
      held_value = formed_value;
      formed_due = dut.gradient_valid && dut.running;
      if (formed_due) begin
        formed_value = expected_detector(
          longint'(weight_re),
          longint'(weight_im),
          longint'(dut.gradient_re),
          longint'(dut.gradient_im),
          at_floor
        );
        formed_keep = !interrupted;
        if (at_floor && !interrupted) detector_floor++;
      end
    end else begin
      formed_due = 1'b0;
      held_due   = 1'b0;
    end
  end

  // Test configuration of the tone fields
  function automatic cfg_t tone_config();
    cfg_t value = CFG_RESET;
    value.rfi_en = 1'b1;
    value.mu_w_pullin = 5'd5;
    value.mu_w_track = 5'd8;
    value.rfi_leak = 5'd16;
    value.pll_kp_pullin = 5'd10;
    value.pll_ki_pullin = 5'd17;
    value.pll_kp_track = 5'd12;
    value.pll_ki_track = 5'd20;
    value.rfi_det_thr = 16'd32;
    value.rfi_rel_thr = 16'd16;
    value.rfi_rel_dwell = 16'd2048;
    value.rfi_pullin_timeout = 20'd16384;
    value.rfi_dup_dist = 16'd293;
    value.rfi_dup_dwell = 20'd16384;
    value.rfi_phase_thr = 12'd256;
    value.rfi_confirm = 20'd4096;
    value.rfi_freeze = 20'd8192;
    return value;
  endfunction

  // Thresholds in |w|^2 and the phase limit in radians
  function automatic void configure_model();
    model.configure('{int'(cfg.mu_w_pullin), int'(cfg.mu_w_track)}, int'(cfg.rfi_leak),
                    '{
                        int'(cfg.pll_kp_pullin),
                        int'(cfg.pll_ki_pullin),
                        int'(cfg.pll_kp_track),
                        int'(cfg.pll_ki_track)
                    },
                    '{real'(cfg.rfi_det_thr) / 4096.0, real'(cfg.rfi_rel_thr) / 4096.0},
                    '{int'(cfg.rfi_rel_dwell), int'(cfg.rfi_pullin_timeout), int'(cfg.rfi_confirm)},
                    real'(cfg.rfi_phase_thr) / 4096.0);
  endfunction

  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic int saturate_eq(int value);
    if (value > 8191) return 8191;
    if (value < -8192) return -8192;
    return value;
  endfunction

  function automatic int slice_code(int value);
    if (value > LEVEL_CODE / 2) return 1;
    if (value < -(LEVEL_CODE / 2)) return -1;
    return 0;
  endfunction

  function automatic real slice_real(real value);
    if (value > LEVEL / 2.0) return 1.0;
    if (value < -LEVEL / 2.0) return -1.0;
    return 0.0;
  endfunction

  function automatic real to_db(real ratio);
    return 10.0 * $log10(ratio + 1.0e-30);
  endfunction

  function automatic real word_error();
    return (real'(freq_word) - tone_freq * WORD);
  endfunction

  // One symbol: plant, design loop, model loop
  task automatic step();
    real data;
    real noise;
    real tone;
    real ffe;
    int  ffe_code;
    int  v_code;
    eq_t e_code;
    real model_v;
    real model_e;

    // MLT-3 line with a random bit per symbol
    if ($urandom_range(1, 0) == 1) begin
      line_state = (line_state + 1) % 4;
      line_level = (line_state == 1) ? 1 : (line_state == 3) ? -1 : 0;
    end
    data = LEVEL * real'(line_level);
    noise = noise_sigma * gauss();
    tone = tone_on ? tone_amp * $cos(tone_phase) : 0.0;
    ffe = data + noise + tone;
    ffe_code = saturate_eq(int'($floor(ffe * EQ_SCALE + 0.5)));

    // The estimate on the port belongs to the FFE output of this cycle
    v_code = saturate_eq(ffe_code - int'(estimate));
    e_code = eq_t'(v_code - LEVEL_CODE * slice_code(v_code));
    canceller_out = v_pipe[BCAST_DELAY-1];
    slicer_error = e_pipe[BCAST_DELAY-1];
    for (int k = BCAST_DELAY - 1; k > 0; k--) begin
      v_pipe[k] = v_pipe[k-1];
      e_pipe[k] = e_pipe[k-1];
    end
    v_pipe[0] = eq_t'(v_code);
    e_pipe[0] = e_code;

    model_v   = ffe - model.estimate();
    model_e   = model_v - LEVEL * slice_real(model_v);
    model.step(model_v, model_e, LEVEL, run_active, blind);

    // Residual tone at the slicer input, data and noise taken out
    design_residual += (real'(v_code) / EQ_SCALE - data - noise) ** 2;
    model_residual += (model_v - data - noise) ** 2;
    tone_power += tone * tone;
    residual_count++;

    tone_phase = tone_phase + TWO_PI * tone_freq;
    tone_phase = tone_phase - TWO_PI * $floor(tone_phase / TWO_PI);
    tone_freq  = tone_freq + tone_drift;
    symbol++;

    @(posedge clk);
    #1;
    handover = 1'b0;
    preset_load = 1'b0;
    if (acquired) lock_events++;
    if (lost) lost_events++;
    if (clip) clip_count++;
  endtask

  task automatic run(int count);
    repeat (count) step();
  endtask

  task automatic clear_measure();
    design_residual = 0.0;
    model_residual = 0.0;
    tone_power = 0.0;
    residual_count = 0;
  endtask

  task automatic start_test(real amp, real freq, real drift, real sigma);
    rst_n = 1'b0;
    cfg = tone_config();
    free_all = 1'b0;
    hold = 1'b0;
    blind = 1'b0;
    preset_load = 1'b0;
    handover = 1'b0;
    handover_freq = '0;
    duplicate = 1'b0;
    pair_near = 1'b0;
    pair_merged = 1'b0;
    pair_coast = 1'b0;
    pair_shared = 1'b0;
    canceller_out = '0;
    slicer_error = '0;
    adapt_ok = 1'b1;
    run_active = 1'b0;
    level = level_t'(LEVEL_CODE);
    for (int k = 0; k < BCAST_DELAY; k++) begin
      v_pipe[k] = '0;
      e_pipe[k] = '0;
    end
    model = new();
    configure_model();
    tone_amp = amp;
    tone_freq = freq;
    tone_drift = drift;
    tone_phase = TWO_PI * real'($urandom_range(1000, 0)) / 1000.0;
    tone_on = 1'b1;
    noise_sigma = sigma;
    line_level = 0;
    line_state = 0;
    symbol = 0;
    lock_events = 0;
    lost_events = 0;
    clip_count = 0;
    clear_measure();
    repeat (8) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
  endtask

  // Hand bin k to the design and the model
  task automatic give_bin(int bin);
    handover = 1'b1;
    handover_freq = freq_t'(bin) << ACQ_FREQ_SHIFT;
    model.handover(real'(bin) * BIN);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      failures++;
      $display("  FAIL: %s", what);
    end
  endtask

  // Run until the design tracks or the limit passes, return the symbol count
  task automatic wait_track(int limit, output int design_at, output int model_at);
    design_at = -1;
    model_at  = -1;
    for (int n = 0; n < limit; n++) begin
      step();
      if (track && design_at < 0) design_at = symbol;
      if (model.state == MODEL_TRACK && model_at < 0) model_at = symbol;
      if (design_at >= 0 && model_at >= 0) break;
    end
  endtask

  // Pull-in from half a bin off
  task automatic test_pullin();
    int design_at;
    int model_at;
    start_test(0.25, 10.5 * BIN, 0.0, 0.02);
    give_bin(10);
    wait_track(16384, design_at, model_at);
    $display("  pull-in from half a bin: model tracks at %0d, design at %0d", model_at, design_at);
    expect_true(model_at > 0, "model reaches its tracking gear");
    expect_true(design_at > 0 && design_at <= model_at + 6000,
                "design tracks within 6000 symbols of the model");
    run(8192);
    $display("  frequency error: design %0.1f LSB, model %0.1f LSB", word_error(),
             model.freq * WORD - tone_freq * WORD);
    expect_true(word_error() < 256.0 && word_error() > -256.0,
                "design word within 256 LSB of the tone");
    expect_true(lock && dut.held && model.lock, "design and model report lock");
    expect_true(lock_events == 1 && lost_events == 0, "one acquired event and no lost event");
  endtask

  // Drift of 20 kHz/ms through 40,000 symbols
  task automatic test_drift();
    int  design_at;
    int  model_at;
    real worst;
    start_test(0.25, 20.3 * BIN, DRIFT, 0.02);
    give_bin(20);
    wait_track(16384, design_at, model_at);
    run(20000 - symbol);
    worst = 0.0;
    for (int n = 0; n < 20000; n++) begin
      step();
      if (word_error() > worst) worst = word_error();
      if (-word_error() > worst) worst = -word_error();
    end
    $display(
        "  drift: model tracks at %0d, design at %0d, worst word error over the last 20000 symbols %0.1f LSB",
        model_at, design_at, worst);
    expect_true(worst < 512.0, "design follows the drift within 512 LSB");
    expect_true(lock && lost_events == 0, "lock held through the drift");
  endtask

  // Crossing gear on a lone drifting tone, against the plant's frequency
  task automatic test_cross_gear();
    int  design_at;
    int  model_at;
    int  engaged;
    real worst;
    real design_db;
    start_test(0.25, 20.3 * BIN, DRIFT, 0.02);
    give_bin(20);
    wait_track(16384, design_at, model_at);
    run(24576);
    pair_near = 1'b1;
    engaged = 0;
    worst = 0.0;
    for (int n = 0; n < 40000; n++) begin
      if (n == 20000) clear_measure();
      step();
      if (dut.crossing) engaged++;
      if (word_error() > worst) worst = word_error();
      if (-word_error() > worst) worst = -word_error();
    end
    design_db = to_db(tone_power / design_residual);
    pair_near = 1'b0;
    $display("  crossing gear: %0d of 40000 symbols engaged, worst word error %0.1f LSB, %0.1f dB",
             engaged, worst, design_db);
    expect_true(engaged == 40000, "crossing gear engaged on every symbol");
    expect_true(worst < 512.0, "design follows the drift within 512 LSB in the crossing gear");
    expect_true(design_db >= 25.0, "tone suppressed by 25 dB in the crossing gear");
    expect_true(lock && lost_events == 0, "lock held in the crossing gear");
  endtask

  // Coast on the measured slope with the PLL held, as two passing cells do
  task automatic test_coast();
    int  design_at;
    int  model_at;
    int  engaged;
    int  corrections;
    real expected;
    real worst;
    real design_db;
    start_test(0.25, 20.3 * BIN, DRIFT, 0.02);
    give_bin(20);
    wait_track(16384, design_at, model_at);
    run(2 * 65536 + 4096);
    expected = DRIFT * WORD * 65536.0;
    $display("  slope %0d, expected %0.0f (2^-16 LSB per symbol), valid %0b", slope_rate, expected,
             slope_valid);
    expect_true(slope_valid, "slope valid after two blocks of tracking");
    expect_true(real'(slope_rate) > 0.9 * expected && real'(slope_rate) < 1.1 * expected,
                "slope within 10 % of the tone's drift");
    pair_coast = 1'b1;
    pair_shared = 1'b1;
    engaged = 0;
    corrections = 0;
    worst = 0.0;
    for (int n = 0; n < 40000; n++) begin
      if (n == 20000) clear_measure();
      step();
      if (dut.coasting) engaged++;
      if (dut.u_nco.correct) corrections++;
      if (word_error() > worst) worst = word_error();
      if (-word_error() > worst) worst = -word_error();
    end
    design_db   = to_db(tone_power / design_residual);
    pair_coast  = 1'b0;
    pair_shared = 1'b0;
    $display("  coast: %0d of 40000 symbols, %0d PLL steps, worst word error %0.1f LSB, %0.1f dB",
             engaged, corrections, worst, design_db);
    expect_true(engaged == 40000, "coast engaged on every symbol");
    expect_true(corrections == 0, "no PLL step while coasting");
    expect_true(worst < 512.0, "word follows the tone within 512 LSB on its slope");
    expect_true(design_db >= 25.0, "tone suppressed by 25 dB while coasting");
    expect_true(lock && lost_events == 0, "lock held while coasting");
  endtask

  // Suppression against the model, at the weakest and the strongest target level
  task automatic suppression_case(real amp, real freq, int bin);
    real design_db;
    real model_db;
    real worst_db;
    start_test(amp, freq, DRIFT, 0.02);
    give_bin(bin);
    run(16384);
    worst_db = -100.0;
    for (int w = 0; w < 6; w++) begin
      clear_measure();
      run(WINDOW);
      design_db = to_db(design_residual / tone_power);
      if (design_db > worst_db) worst_db = design_db;
    end
    model_db = to_db(model_residual / tone_power);
    $display("  amplitude %0.2f: design %0.1f dB (worst window %0.1f dB), model %0.1f dB", amp,
             design_db, worst_db, model_db);
    expect_true(worst_db <= -25.0, "design suppresses the tone by 25 dB in every window");
    expect_true(design_db <= model_db + 3.0, "design within 3 dB of the model");
  endtask

  task automatic test_suppression();
    suppression_case(0.17, 7.5 * BIN, 7);
    suppression_case(0.47, 31.5 * BIN, 31);
  endtask

  // Release once the tone goes away
  task automatic test_release();
    int design_free;
    int model_free;
    int gone;
    start_test(0.25, 12.4 * BIN, 0.0, 0.02);
    give_bin(12);
    run(16384);
    expect_true(lock, "design locked before the tone goes");
    tone_on = 1'b0;
    gone = symbol;
    design_free = -1;
    model_free = -1;
    for (int n = 0; n < 16384; n++) begin
      step();
      expect_true(!lock || power >= cfg.rfi_det_thr, "lock only above the detection threshold");
      if (!busy && design_free < 0) design_free = symbol - gone;
      if (model.state == MODEL_FREE && model_free < 0) model_free = symbol - gone;
      if (design_free >= 0 && model_free >= 0) break;
    end
    $display("  tone removed: model frees after %0d symbols, design after %0d", model_free,
             design_free);
    expect_true(design_free > 0 && design_free <= model_free + 2048,
                "design frees within 2048 symbols of the model");
    expect_true(lost_events == 1, "one lost event");
    expect_true(estimate == '0 && weight_re == '0 && weight_im == '0, "free cell contributes zero");
  endtask

  // Preset load zeroes the weight and restarts pull-in
  task automatic test_preset();
    freq_t word_before;
    int design_at;
    int model_at;
    start_test(0.25, 15.5 * BIN, 0.0, 0.02);
    give_bin(15);
    run(16384);
    expect_true(lock, "design locked before the preset load");
    word_before = freq_word;
    preset_load = 1'b1;
    model.preset_load();
    step();
    $display("  preset load: weight %0d %0d, estimate %0d, lock %0b, pull-in %0b", weight_re,
             weight_im, estimate, lock, pullin);
    expect_true(weight_re == '0 && weight_im == '0 && estimate == '0, "weight and estimate zero");
    expect_true(!lock && pullin, "lock dropped and pull-in restarted");
    expect_true(freq_word == word_before, "frequency word kept");
    wait_track(16384, design_at, model_at);
    run(8192);
    $display("  relock: model tracks at %0d, design at %0d, lock %0b", model_at, design_at, lock);
    expect_true(lock, "design locks again");
  endtask

  // IDLE or AGC parks the cell, signal loss frees it
  task automatic test_hold();
    freq_t word_before;
    start_test(0.25, 25.5 * BIN, 0.0, 0.02);
    give_bin(25);
    run(16384);
    word_before = freq_word;
    hold = 1'b1;
    model.hold(1'b1);
    run(256);
    $display("  hold: busy %0b, pull-in %0b, track %0b, weight %0d %0d", busy, pullin, track,
             weight_re, weight_im);
    expect_true(busy && !pullin && !track && !lock, "cell parked");
    expect_true(estimate == '0 && weight_re == '0 && weight_im == '0,
                "parked cell contributes zero");
    expect_true(freq_word == word_before, "frequency word kept while parked");
    hold = 1'b0;
    model.hold(1'b0);
    run(16384);
    expect_true(lock, "design locks again after the hold");
    free_all = 1'b1;
    model.release_cell();
    run(4);
    expect_true(!busy && estimate == '0, "signal loss frees the cell");
  endtask

  // No tone: the cell must never report lock and must free itself
  task automatic test_noise();
    int freed_at;
    start_test(0.25, 40.0 * BIN, 0.0, 0.02);
    tone_on = 1'b0;
    give_bin(40);
    freed_at = -1;
    for (int n = 0; n < 40000; n++) begin
      step();
      if (!busy && freed_at < 0) freed_at = symbol;
    end
    $display("  no tone: lock events %0d, design frees at %0d", lock_events, freed_at);
    expect_true(lock_events == 0, "no lock without a tone");
    expect_true(freed_at > 0, "cell frees itself");
  endtask

  // Pull-in noise strong enough to carry the weight over the threshold into
  // the tracking gear, where it must decay before the confirmation dwell ends.
  // Only a pull-in in BLIND adapts from v(n) throughout, so the case runs there.
  task automatic test_pullin_noise();
    int tracked;
    int freed_at;
    int lock_cycles;
    start_test(0.25, 33.0 * BIN, 0.0, 0.35);
    blind   = 1'b1;
    tone_on = 1'b0;
    give_bin(33);
    tracked = 0;
    freed_at = -1;
    lock_cycles = 0;
    for (int n = 0; n < 60000; n++) begin
      step();
      if (track) tracked++;
      if (lock) lock_cycles++;
      if (busy && track && dut.u_lock.held) begin
        expect_true(0, "retention flag set without a tone");
        break;
      end
      if (!busy) begin
        if (freed_at < 0) freed_at = symbol;
        give_bin(33);
      end
    end
    $display("  pull-in noise: %0d symbols in tracking, %0d with lock, first free at %0d", tracked,
             lock_cycles, freed_at);
    expect_true(tracked > 0, "noise carried the cell into its tracking gear");
    expect_true(lock_cycles == 0 && lock_events == 0 && !model.lock, "no lock without a tone");
  endtask

  // A flagged run pauses the pull-in, which then resumes and locks
  task automatic test_run();
    int design_at;
    int model_at;
    start_test(0.25, 18.3 * BIN, 0.0, 0.02);
    cfg.rfi_freeze = 20'd4000;
    run_active = 1'b1;
    give_bin(18);
    run(3000);
    $display("  handover in a run: pull-in %0b, weight %0d %0d, dwell %0d", pullin, weight_re,
             weight_im, dut.dwell_count);
    expect_true(pullin && weight_re == '0 && weight_im == '0, "pull-in paused with a zero weight");
    expect_true(dut.dwell_count >= 2990 && !dut.settled, "timeout counts, settle test waits");
    expect_true(freq_word == freq_t'(18) << ACQ_FREQ_SHIFT, "word held");
    run_active = 1'b0;
    run(300);
    expect_true(freezing, "pull-in freezes the equalizer");
    wait_track(16384, design_at, model_at);
    $display("  after the run: model tracks at %0d, design at %0d", model_at, design_at);
    expect_true(design_at > 0, "design reaches its tracking gear");
    run(8192);
    expect_true(lock && model.lock, "design and model lock after the run");
  endtask

  // The freeze ends after RFI_FREEZE symbols while the pull-in goes on
  task automatic test_freeze();
    int freeze_end;
    start_test(0.25, 22.5 * BIN, 0.0, 0.02);
    cfg.rfi_freeze = 20'd300;
    cfg.rfi_pullin_timeout = 20'd2000;
    tone_on = 1'b0;
    give_bin(22);
    step();
    freeze_end = -1;
    for (int n = 0; n < 1000; n++) begin
      step();
      if (!freezing && freeze_end < 0) freeze_end = n + 1;
    end
    $display("  freeze ends after %0d symbols of pull-in, pull-in %0b", freeze_end, pullin);
    expect_true(freeze_end >= 299 && freeze_end <= 301, "freeze lasts RFI_FREEZE symbols");
    expect_true(pullin, "pull-in continues after the freeze");
  endtask

  // Estimate held at the bounds of s3.10
  //
  // The FFE output clips a tone of amplitude 12, and its fundamental of about 10 takes the
  // weight past the equalized range. The estimate then saturates at the bounds, and a wrap
  // shows as a jump of nearly the full range between two symbols, where the tone moves it by
  // at most 2 pi f |w|.
  task automatic test_clip();
    int previous;
    int jumps = 0;
    int at_low = 0;
    int at_high = 0;
    int largest = 0;
    start_test(12.0, 7.0 * BIN, 0.0, 0.02);
    give_bin(7);
    run(16384);
    previous = int'(estimate);
    for (int n = 0; n < WINDOW; n++) begin
      step();
      if (int'(estimate) == int'(EQ_MIN_CODE)) at_low++;
      if (int'(estimate) == int'(EQ_MAX_CODE)) at_high++;
      if ((int'(estimate) - previous) ** 2 > largest) largest = (int'(estimate) - previous) ** 2;
      if ((int'(estimate) - previous) ** 2 > CLIP_JUMP ** 2) jumps++;
      previous = int'(estimate);
    end
    $display("  estimate at the lower bound %0d times, at the upper %0d, %0d jumps, largest %0d",
             at_low, at_high, jumps, int'($sqrt(real'(largest))));
    expect_true(at_low > 0 && at_high > 0, "estimate reaches both bounds");
    expect_true(jumps == 0, "estimate never wraps");
  endtask

  // A tone 1 dB above the detection threshold locks
  task automatic test_weak();
    int locked_at;
    start_test($sqrt(40.0 / 4096.0), 27.25 * BIN, DRIFT, 0.02);
    give_bin(27);
    locked_at = -1;
    for (int n = 0; n < 40000 && locked_at < 0; n++) begin
      step();
      if (lock) locked_at = symbol;
      if (symbol % 1000 == 0)
        $display(
            "    %0d: busy %0b track %0b power %0d word error %0.1f",
            symbol,
            busy,
            track,
            power,
            word_error()
        );
      if (!busy) give_bin(27);
    end
    $display("  tone at 40 LSB of |w|^2: lock at %0d, power %0d", locked_at, power);
    expect_true(locked_at > 0, "weak tone locks within 40000 symbols");
  endtask

  // A weak tone with a short release dwell is acquired
  //
  // The weight starts at zero and needs some 50 to 90 symbols to pass the release threshold,
  // so a release count from the first symbol would free every such pull-in. The count starts
  // with the pull-in's 512th symbol. After the turn to v(n) the noise of v(n) can still take
  // the weight below the threshold for the short dwell, so a freed cell is handed the bin
  // again, as the scan would.
  task automatic test_weak_short_dwell();
    int locked_at;
    int handovers;
    int age;
    start_test($sqrt(40.0 / 4096.0), 27.25 * BIN, 0.0, 0.02);
    cfg.rfi_rel_dwell = 16'd32;
    configure_model();
    give_bin(27);
    locked_at = -1;
    handovers = 1;
    age = 0;
    for (int n = 0; n < 40000 && locked_at < 0; n++) begin
      step();
      age++;
      if (lock) locked_at = symbol;
      if (!busy) begin
        $display("    %0d: freed after %0d symbols", symbol, age);
        expect_true(age >= 512 + 32, "no release before the count starts");
        give_bin(27);
        handovers++;
        age = 0;
      end
    end
    $display("  release dwell 32: %0d handovers, lock at %0d", handovers, locked_at);
    expect_true(locked_at > 0, "weak tone locks within 40000 symbols");
  endtask

  // Detector across pauses and flushes of a pull-in
  //
  // A tone of amplitude 3.5 with the detection threshold at its maximum keeps the cell in
  // pull-in with a large weight. Runs of 1 to 64 symbols and a few preset loads cut the
  // pull-in, whose weight then grows again from zero through the floor of the normalization.
  task automatic test_detector_bound();
    start_test(3.5, 9.0 * BIN, 0.0, 0.02);
    cfg.rfi_det_thr = '1;
    cfg.rfi_pullin_timeout = '1;
    detector_checks = 0;
    detector_dropped = 0;
    detector_mismatches = 0;
    detector_floor = 0;
    detector_largest = 0;
    check_detector = 1'b1;
    give_bin(9);
    for (int k = 0; k < 400; k++) begin
      run($urandom_range(350, 250));
      if (k % 50 == 49) begin
        preset_load = 1'b1;
        model.preset_load();
        step();
        continue;
      end
      run_active = 1'b1;
      run($urandom_range(64, 1));
      run_active = 1'b0;
      if (k % 100 == 0)
        $display(
            "  pause %0d: %0d detectors checked, %0d dropped, %0d mismatches",
            k,
            detector_checks,
            detector_dropped,
            detector_mismatches
        );
    end
    check_detector = 1'b0;
    $display(
        "  %0d detectors checked, %0d at the floor of |w|^2, %0d dropped, largest %0.2f, %0d mismatches",
        detector_checks, detector_floor, detector_dropped,
        real'(detector_largest) / 2.0 ** DETECTOR_FRAC, detector_mismatches);
    expect_true(busy && !track, "cell stays in pull-in");
    expect_true(detector_floor > 0, "detector formed at the floor of the normalization");
    expect_true(detector_dropped >= 400, "detectors across pauses and flushes dropped");
    expect_true(detector_mismatches == 0, "every detector normalized by |w|^2 of its own weight");
    expect_true(detector_largest < DETECTOR_LIMIT, "every detector below 182 in magnitude");
    expect_true(clip_count == 0, "no saturation");
  endtask

  task automatic report(string name);
    if (failures == 0) $display("TEST rfi_cell_%s PASSED", name);
    else $display("TEST rfi_cell_%s FAILED", name);
  endtask

  task automatic run_test(string name);
    failures = 0;
    $display("rfi_cell_%s: running", name);
    case (name)
      "pullin": test_pullin();
      "drift": test_drift();
      "suppression": test_suppression();
      "release": test_release();
      "preset": test_preset();
      "hold": test_hold();
      "noise": test_noise();
      "pullin_noise": test_pullin_noise();
      "run": test_run();
      "freeze": test_freeze();
      "weak": test_weak();
      "weak_short_dwell": test_weak_short_dwell();
      "clip": test_clip();
      "cross_gear": test_cross_gear();
      "coast": test_coast();
      "detector_bound": test_detector_bound();
      default: begin
        $display("  unknown test %s", name);
        failures++;
      end
    endcase
    if (clip_count != 0) $display("  note: %0d saturation pulses", clip_count);
    report(name);
  endtask

  localparam string TESTS[16] = '{
      "pullin",
      "drift",
      "suppression",
      "release",
      "preset",
      "hold",
      "noise",
      "pullin_noise",
      "run",
      "freeze",
      "weak",
      "weak_short_dwell",
      "clip",
      "cross_gear",
      "coast",
      "detector_bound"
  };

  initial begin
    string name;
    int seed;
    int total;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    total = 0;
    if (name == "all") begin
      foreach (TESTS[k]) begin
        run_test(TESTS[k]);
        total += failures;
      end
      failures = total;
      report("all");
    end else begin
      run_test(name);
    end
    $finish;
  end

endmodule
