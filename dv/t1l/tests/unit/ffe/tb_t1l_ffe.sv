// FFE unit testbench

`ifndef FFE_UPDATE
`define FFE_UPDATE u_ffe.coef_update
`endif

module tb_t1l_ffe;
  import amq_t1l_pkg::*;
  import amq_t1l_unit_rng_pkg::amq_t1l_unit_rng;

  localparam int RING = 256;
  localparam int X_SLOT = 3;
  localparam int F_SLOT = 6;
  localparam int ACC_EXT = FFE_ACC_W - FFE_COEF_W;
  localparam int PRODUCT_SHIFT = FFE_COEF_FRAC + SAMPLE_FRAC - EQ_FRAC;
  localparam int PAIRS = FFE_TAPS / 2;
  localparam int SAMPLE_HIGH = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_LOW = -(2 ** (SAMPLE_W - 1));
  localparam int EQ_HIGH = 2 ** (EQ_W - 1) - 1;
  localparam int EQ_LOW = -(2 ** (EQ_W - 1));
  localparam int COEF_HIGH = 2 ** (FFE_COEF_W - 1) - 1;
  localparam int COEF_LOW = -(2 ** (FFE_COEF_W - 1));
  localparam longint ACC_HIGH = 2 ** (FFE_ACC_W - 1) - 1;
  localparam longint ACC_LOW = -(2 ** (FFE_ACC_W - 1));

  // Bits of regbus.sat_ffe
  localparam int FFE_SAT_OUT = 0;
  localparam int FFE_SAT_COEF = 1;

  // A pass may start once three slot-0 cycles have passed since the last squash
  localparam int SQUASH_FRAMES = 3;

  // Leaky average of |x_c| behind the preset scale, and the margin kept from
  // a boundary of the scale, which covers the rounding of the average
  localparam real MEAN_LEAK = 1.0 / 256.0;
  localparam real MEAN_MARGIN = 0.05;

  // An update pass writes pair p (taps p and p + 8) in slot 7 - p of its frame
  function automatic int write_offset(int pair);
    return PAIRS - 1 - pair;
  endfunction

  typedef struct {
    int start;
    int frame;
    gear_e gear;
    bit [FFE_TAPS-1:0] taps;
    longint step[FFE_TAPS];
  } pass_t;

  logic clk;
  logic rst_n;
  amq_t1l_unit_rng rng;

  amq_t1l_sample_if sample ();
  amq_t1l_eq_if equalized ();
  amq_t1l_dec_if decision ();
  amq_t1l_ctrl_if ctrl ();
  amq_t1l_reg_if regbus ();

  amq_t1l_ffe u_ffe (
      .clk      (clk),
      .rst_n    (rst_n),
      .sample   (sample),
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
  gear_e drive_gear;
  logic drive_adapt;
  logic drive_valid;
  int decim;
  int x_mode;  // 0 random, 1 channel, 2 impulse, 3 constant magnitude
  int x_amplitude;
  int error_mode;  // 0 random, 1 closed loop, 2 impulse
  int error_amplitude;
  int impulse_x_frame;
  int impulse_error_frame;
  int impulse_x;
  int impulse_error;
  int level;
  real channel[4];  // h(-1), h(0), h(1), h(2) on the far-end symbols
  real noise_sigma;

  // One-cycle events at a slot of the next frame (-1 for none)
  int load_slot;
  int load_class;
  int flush_slot;
  int write_slot;
  int write_index;
  int write_data;
  int freeze_slot;
  int unfreeze_slot;
  int unalign_slot;

  // Alignment, and the whole frames that stay unaligned after the frame that loses it
  bit aligned;
  int unaligned_frames;

  // Frame state
  int frame;
  int cycle;
  int errors;
  int x_ring[RING];
  int symbol_ring[RING];
  int error_ring[RING];
  int f_coef[RING][FFE_TAPS];

  // Bit-exact model of the documented datapath
  longint acc_model[FFE_TAPS];
  pass_t passes[$];
  int slot0_since_squash;
  int round_robin;
  int samples_in;
  bit sat_coef_next;
  bit sat_coef_pulse_due;

  // Mean |x_c| from both ends of the unknown reset value, and the scale
  // latched at the last load
  real mean_low;
  real mean_high;
  int scale;
  int scale_loads;

  // Observations
  int passes_started;
  int landings;
  int landings_of[FFE_TAPS];
  int sat_out_pulses;
  int sat_coef_pulses;
  int sat_out_expected;
  int sat_coef_expected;
  int filter_checked;
  int track_sequence[$];
  real error_power;
  int error_count;

  function automatic void fail(string message);
    errors++;
    $error("t1l_ffe: frame %0d cycle %0d: %s", frame, cycle, message);
  endfunction

  function automatic int ring_index(int at);
    return ((at % RING) + RING) % RING;
  endfunction

  function automatic longint saturate(longint value, longint high, longint low);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic int coef_of(longint acc);
    return int'(acc >>> ACC_EXT);
  endfunction

  function automatic int random_symbol();
    return rng.range(-1, 1);
  endfunction

  // Free taps in round robin order after tap
  function automatic int next_free(int tap);
    int next = (tap + 1) % FFE_TAPS;
    if (next == FFE_CURSOR) next = (next + 1) % FFE_TAPS;
    return next;
  endfunction

  // Preset scale of a mean |x_c|, the power of two nearest to PRESET_MEAN / mean within
  // SCALE_MIN to SCALE_MAX
  function automatic int scale_of(real mean);
    for (int shift = SCALE_MAX; shift > SCALE_MIN; shift--)
    if (mean <= real'(amq_t1l_preset_pkg::PRESET_MEAN) * 2.0 ** (0.5 - shift)) return shift;
    return SCALE_MIN;
  endfunction

  // The scale is decided when both ends of the mean, widened by the margin, give the same one
  function automatic bit scale_decided();
    return scale_of(mean_high * (1.0 + MEAN_MARGIN)) == scale_of(mean_low * (1.0 - MEAN_MARGIN));
  endfunction

  function automatic int scale_measured();
    if (!scale_decided())
      fail($sformatf(
           "preset load with the scale undecided, mean |x_c| %.1f to %.1f", mean_low, mean_high));
    return scale_of(mean_high * (1.0 + MEAN_MARGIN));
  endfunction

  // Step shift of a pass, the gear's MU_FFE field less twice the preset scale within 0 to 31
  function automatic int step_shift(gear_e gear);
    int shift = ((gear == GEAR_TRACK) ? cfg.mu_ffe_track : cfg.mu_ffe_train) - 2 * scale;
    return (shift < 0) ? 0 : (shift > 31) ? 31 : shift;
  endfunction

  // Sample x_c(n) and far-end symbol of frame n, before its slot 0
  function automatic void open_frame();
    int  x;
    real value;
    if (!aligned && unaligned_frames > 0) unaligned_frames--;
    else aligned = 1'b1;
    symbol_ring[ring_index(frame+1)] = random_symbol();
    case (x_mode)
      1: begin
        value = 0.0;
        for (int i = 0; i < 4; i++) value += channel[i] * real'(symbol_ring[ring_index(frame+1-i)]);
        value += noise_sigma * rng.gaussian();
        x = int'(saturate(longint'($floor(value * 1024.0 + 0.5)), SAMPLE_HIGH, SAMPLE_LOW));
      end
      2: x = (frame == impulse_x_frame) ? impulse_x : 0;
      3: x = (rng.range(0, 1) == 1) ? x_amplitude : -x_amplitude;
      default: x = rng.range(-x_amplitude, x_amplitude);
    endcase
    // Drive no sample in reset, so the history after reset holds only zeros
    x_ring[ring_index(frame)] = rst_n ? x : 0;
    if (error_mode != 1) error_ring[ring_index(frame-DEC_LAG)] = error_of(frame - DEC_LAG);
  endfunction

  // Error of symbol m, broadcast in slot 0 of frame m + 6
  function automatic int error_of(int m);
    case (error_mode)
      2: return (m == impulse_error_frame) ? impulse_error : 0;
      default: return rng.range(-error_amplitude, error_amplitude);
    endcase
  endfunction

  function automatic void drive_slot(int slot);
    int m = frame - DEC_LAG;
    if (slot == unalign_slot) aligned = 1'b0;
    sample.slot = slot_t'(slot);
    sample.aligned = aligned;
    sample.frame_error = 1'b0;
    sample.tx_symbol = '0;
    sample.tx_active = 1'b0;
    sample.x_valid = (slot == X_SLOT) && aligned;
    if (slot == X_SLOT && !aligned) x_ring[ring_index(frame)] = 0;
    if (slot == X_SLOT) sample.x_c = sample_t'(x_ring[ring_index(frame)]);

    decision.valid = (slot == 0) && drive_valid;
    if (slot == 0) begin
      decision.error = eq_t'(error_ring[ring_index(m)]);
      decision.symbol = symbol_t'(symbol_ring[ring_index(m)]);
      decision.level = level_t'(level);
      decision.mse = '0;
      decision.activity_low = 1'b0;
    end

    ctrl.state = drive_state;
    ctrl.gear = drive_gear;
    ctrl.strobe = (slot == 0) && ((decim <= 1) || (frame % decim == 0));
    ctrl.adapt_ffe = drive_adapt;
    ctrl.preset_load = slot == load_slot;
    ctrl.preset_class = CLASS_W'(load_class);
    ctrl.flush = slot == flush_slot;
    if (slot == freeze_slot) cfg.freeze = 1'b1;
    if (slot == unfreeze_slot) cfg.freeze = 1'b0;

    regbus.cfg = cfg;
    regbus.restart = 1'b0;
    regbus.update_stop = 1'b0;
    regbus.tap_write = slot == write_slot;
    regbus.tap_index = TAP_INDEX_W'(write_index);
    regbus.tap_data = TAP_DATA_W'(write_data);
  endfunction

  // Filter output f(n) on the taps that its pass multiplied
  function automatic longint filter_sum(int n);
    longint sum = 0;
    for (int j = 0; j < FFE_TAPS; j++)
    sum += longint'(f_coef[ring_index(n)][j]) * x_ring[ring_index(n-j)];
    return (sum + (longint'(1) << (PRODUCT_SHIFT - 1))) >>> PRODUCT_SHIFT;
  endfunction

  // Start an update pass in slot 0: error e(k - 6), regressor x(k - 3 - j)
  function automatic void start_pass();
    int m = frame - DEC_LAG;
    int shift = step_shift(drive_gear);
    pass_t pass;
    pass.start = cycle;
    pass.frame = frame;
    pass.gear  = drive_gear;
    pass.taps  = '0;
    for (int j = 0; j < FFE_TAPS; j++) begin
      longint product = longint'(error_ring[ring_index(m)]) * x_ring[ring_index(m+FFE_CURSOR-j)];
      pass.step[j] = (((product <<< 3) >>> shift) + 1) >>> 1;
      if (drive_gear == GEAR_ACQ && j != FFE_CURSOR) pass.taps[j] = 1'b1;
    end
    if (drive_gear == GEAR_TRACK) begin
      pass.taps[round_robin] = 1'b1;
      round_robin = next_free(round_robin);
    end
    passes.push_back(pass);
    passes_started++;
  endfunction

  // Check the block against the model in one cycle, then step the model
  function automatic void observe_slot(int slot);
    logic [FFE_TAPS-1:0] update = `FFE_UPDATE;
    logic [FFE_TAPS-1:0] expected = '0;
    bit squash;
    longint sum;

    // Coefficients, readback and the live copy
    for (int j = 0; j < FFE_TAPS; j++) begin
      if (int'(regbus.ffe_coef[j]) != coef_of(acc_model[j])) begin
        fail($sformatf("tap %0d reads %0d, model %0d", j, regbus.ffe_coef[j], coef_of(acc_model[j])
             ));
        acc_model[j] = (longint'(regbus.ffe_coef[j]) <<< ACC_EXT) |
            (acc_model[j] & ((longint'(1) <<< ACC_EXT) - 1));
      end
      if (equalized.coef[j] !== regbus.ffe_coef[j])
        fail($sformatf(
             "tap %0d: live copy %0d, readback %0d", j, equalized.coef[j], regbus.ffe_coef[j]));
    end

    // Take the pair that the filter multiplies in this slot, pairs 7 to 4 of f(n) in slots 4
    // to 7 of frame n and pairs 3 to 0 in slots 0 to 3 of frame n + 1
    begin
      int pair = (X_SLOT - slot + FRAME_CYCLES) % FRAME_CYCLES;
      int n = (slot > X_SLOT) ? frame : frame - 1;
      f_coef[ring_index(n)][pair] = coef_of(acc_model[pair]);
      f_coef[ring_index(n)][pair+PAIRS] = coef_of(acc_model[pair+PAIRS]);
    end

    // Output strobe and value in slot 6 of frame n + 1 for f(n), never while unaligned, since
    // every stage after the front end runs only while sample.aligned is high
    if (!sample.aligned) samples_in = 0;
    if (slot == F_SLOT) begin
      int n = frame - 1;
      bit due = samples_in >= FFE_TAPS + 1;
      if (equalized.f_valid !== due && !sample.aligned)
        fail($sformatf("f_valid %b while sample.aligned is low", equalized.f_valid));
      else if (equalized.f_valid !== due)
        fail($sformatf(
             "f_valid %b for f(n) with %0d samples up to x(n) in the history",
             equalized.f_valid,
             samples_in - 1
             ));
      if (due) begin
        sum = filter_sum(n);
        if (int'(equalized.f) != int'(saturate(sum, EQ_HIGH, EQ_LOW)))
          fail($sformatf("f(%0d) = %0d, model %0d", n, equalized.f, saturate(sum, EQ_HIGH, EQ_LOW)
               ));
        if (regbus.sat_ffe[FFE_SAT_OUT] !== (sum > EQ_HIGH || sum < EQ_LOW))
          fail($sformatf("SAT_FFE_OUT %b for f(%0d) = %0d", regbus.sat_ffe[0], n, sum));
        if (sum > EQ_HIGH || sum < EQ_LOW) sat_out_expected++;
        filter_checked++;
      end
      if (due && error_mode == 1) begin
        error_ring[ring_index(
            n-FFE_CURSOR
        )] = int'(saturate(
            longint'(equalized.f) - longint'(level) * symbol_ring[ring_index(
                n-FFE_CURSOR
            )],
            EQ_HIGH,
            EQ_LOW
        ));
        if (frame > 1000) begin
          error_power += real'(error_ring[ring_index(n-FFE_CURSOR)]) ** 2;
          error_count++;
        end
      end
    end
    if (slot != F_SLOT && equalized.f_valid !== 1'b0)
      fail($sformatf("f_valid %b in slot %0d", equalized.f_valid, slot));
    if (slot != F_SLOT && regbus.sat_ffe[FFE_SAT_OUT] !== 1'b0)
      fail($sformatf("SAT_FFE_OUT in slot %0d", slot));
    if (regbus.sat_ffe[FFE_SAT_OUT]) sat_out_pulses++;
    if (sample.x_valid) begin
      int  x = x_ring[ring_index(frame)];
      real magnitude = (x < 0) ? -x : x;
      samples_in++;
      mean_low += (magnitude - mean_low) * MEAN_LEAK;
      mean_high += (magnitude - mean_high) * MEAN_LEAK;
    end

    // Squash on a load, flush, freeze, adaptation off, lost alignment or any accepted tap write
    squash = ctrl.preset_load || ctrl.flush || cfg.freeze || !ctrl.adapt_ffe || !sample.aligned ||
        regbus.tap_write;
    if (squash) passes.delete();

    // Start a pass in slot 0
    if (slot == 0) begin
      if (!squash && ctrl.strobe && decision.valid && slot0_since_squash >= SQUASH_FRAMES)
        start_pass();
      if (!squash && slot0_since_squash < SQUASH_FRAMES) slot0_since_squash++;
    end
    if (squash) slot0_since_squash = 0;

    // Land the writes of every pass that fall in this cycle
    for (int i = 0; i < passes.size(); i++) begin
      for (int j = 0; j < FFE_TAPS; j++) begin
        if (passes[i].taps[j] && cycle - passes[i].start == write_offset(j % PAIRS)) begin
          expected[j] = 1'b1;
          sum = acc_model[j] - passes[i].step[j];
          if (sum > ACC_HIGH || sum < ACC_LOW) sat_coef_next = 1'b1;
          acc_model[j] = saturate(sum, ACC_HIGH, ACC_LOW);
          landings++;
          landings_of[j]++;
          if (passes[i].gear == GEAR_TRACK) track_sequence.push_back(j);
        end
      end
    end
    while (passes.size() > 0 && cycle - passes[0].start >= write_offset(
        0
    ))
    void'(passes.pop_front());
    if (update !== expected)
      fail($sformatf("coef_update %h in slot %0d, model %h", update, slot, expected));

    // Coefficient saturation pulses one cycle after the clipped write
    if (regbus.sat_ffe[FFE_SAT_COEF] !== sat_coef_pulse_due)
      fail($sformatf("SAT_FFE_COEF %b, model %b", regbus.sat_ffe[1], sat_coef_pulse_due));
    if (regbus.sat_ffe[FFE_SAT_COEF]) sat_coef_pulses++;
    if (sat_coef_pulse_due) sat_coef_expected++;
    sat_coef_pulse_due = sat_coef_next;
    sat_coef_next = 1'b0;

    // Apply a load, else a write, at the end of the cycle. A load also latches the scale and
    // restarts the round robin.
    if (ctrl.preset_load) begin
      for (int j = 0; j < FFE_TAPS; j++)
      acc_model[j] = longint'(amq_t1l_preset_pkg::PRESETS[ctrl.preset_class].ffe[j]) <<< ACC_EXT;
      scale = scale_measured();
      scale_loads++;
    end else if (regbus.tap_write && regbus.tap_index >= TAP_FFE_BASE &&
                 regbus.tap_index < TAP_FFE_BASE + FFE_TAPS) begin
      acc_model[regbus.tap_index-TAP_FFE_BASE] = longint'(ffe_coef_t'(regbus.tap_data)) <<< ACC_EXT;
    end
    if (ctrl.preset_load || ctrl.flush) round_robin = 0;
  endfunction

  // Check and model at the falling edge of every cycle that the frame process
  // drives. The check runs from one place, so that the simulator builds its
  // code once.
  int observe_slot_now = -1;

  always @(negedge clk) begin
    if (observe_slot_now >= 0 && rst_n) observe_slot(observe_slot_now);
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
    load_slot = -1;
    flush_slot = -1;
    write_slot = -1;
    freeze_slot = -1;
    unfreeze_slot = -1;
    unalign_slot = -1;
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

  // Reset the block and the model
  task automatic reset_all();
    cfg = CFG_RESET;
    drive_state = ST_IDLE;
    drive_gear = GEAR_ACQ;
    drive_adapt = 1'b0;
    drive_valid = 1'b1;
    decim = 1;
    x_mode = 0;
    // A mean |x_c| near 768 lies in the middle of preset scale -2
    x_amplitude = 1536;
    error_mode = 0;
    error_amplitude = 400;
    impulse_x_frame = -1;
    impulse_error_frame = -1;
    level = 1 << LEVEL_FRAC;
    noise_sigma = 0.0;
    channel = '{0.0, 1.0, 0.0, 0.0};
    load_slot = -1;
    load_class = 0;
    flush_slot = -1;
    write_slot = -1;
    write_index = 0;
    write_data = 0;
    freeze_slot = -1;
    unfreeze_slot = -1;
    unalign_slot = -1;
    aligned = 1'b1;
    unaligned_frames = 0;
    for (int i = 0; i < RING; i++) begin
      x_ring[i] = 0;
      symbol_ring[i] = 0;
      error_ring[i] = 0;
      for (int j = 0; j < FFE_TAPS; j++) f_coef[i][j] = 0;
    end
    foreach (acc_model[j]) acc_model[j] = 0;
    passes.delete();
    slot0_since_squash = 0;
    round_robin = 0;
    samples_in = 0;
    mean_low = 0.0;
    mean_high = real'(2 ** (SAMPLE_W - 1));
    scale = 0;
    sat_coef_next = 1'b0;
    sat_coef_pulse_due = 1'b0;
    rst_n = 1'b0;
    run_frames(4);
    rst_n = 1'b1;
  endtask

  // Software write of one tap
  task automatic write_tap(int index, int value, int slot);
    write_index = index;
    write_data  = value & 16'hFFFF;
    write_slot  = slot;
    run_frame();
  endtask

  task automatic write_taps(int taps[FFE_TAPS]);
    for (int j = 0; j < FFE_TAPS; j++) write_tap(TAP_FFE_BASE + j, taps[j], j % FRAME_CYCLES);
  endtask

  // Run until the scale measurement has settled on the present samples, for at
  // least eight time constants of the average
  task automatic settle_scale();
    int frames = 0;
    while ((frames < 2048 || !scale_decided()) && frames < 16384) begin
      run_frames(64);
      frames += 64;
    end
    if (!scale_decided())
      fail($sformatf("mean |x_c| still %.1f to %.1f after %0d symbols", mean_low, mean_high, frames
           ));
    $display("t1l_ffe: scale measurement on %0d after %0d symbols, mean |x_c| %.1f", scale_of(
             mean_high), frames, mean_high);
  endtask

  // Start adapting in the acquisition gear as in TRAIN
  task automatic start_train();
    drive_state = ST_TRAIN;
    drive_gear = GEAR_ACQ;
    drive_adapt = 1'b1;
    decim = 1;
  endtask

  // Filter output on random taps and samples, with the output saturating at times
  task automatic test_filter();
    int taps[FFE_TAPS];
    run_frames(FFE_TAPS + 4);
    for (int round = 0; round < 8; round++) begin
      for (int j = 0; j < FFE_TAPS; j++) begin
        case (round)
          0: taps[j] = (j == FFE_CURSOR) ? 4096 : 0;
          1: taps[j] = rng.range(-500, 500);
          2: taps[j] = rng.range(-32768, 32767);
          3: taps[j] = (j % 2 == 0) ? COEF_HIGH : COEF_LOW;
          4: taps[j] = COEF_HIGH;
          5: taps[j] = COEF_LOW;
          default: taps[j] = rng.range(-8000, 8000);
        endcase
      end
      write_taps(taps);
      x_amplitude = (round >= 3 && round <= 5) ? SAMPLE_HIGH : (round < 2) ? 8000 : 2000;
      run_frames(300);
      $display("t1l_ffe: filter round %0d: %0d outputs checked", round, filter_checked);
    end
    $display("t1l_ffe: %0d outputs checked, %0d saturated", filter_checked, sat_out_expected);
    if (filter_checked < 2000) fail($sformatf("only %0d outputs checked", filter_checked));
    if (sat_out_expected == 0) fail("no saturated output");
  endtask

  // Every class of the preset table, and a load that meets a write of the same tap
  task automatic test_preset();
    settle_scale();
    for (int k = 0; k < CLASSES; k++) begin
      load_class = k;
      load_slot  = k % FRAME_CYCLES;
      run_frames(2);
      for (int j = 0; j < FFE_TAPS; j++)
      if (int'(regbus.ffe_coef[j]) != int'(amq_t1l_preset_pkg::PRESETS[k].ffe[j]))
        fail($sformatf(
             "class %0d tap %0d reads %0d, table %0d",
             k,
             j,
             regbus.ffe_coef[j],
             amq_t1l_preset_pkg::PRESETS[k].ffe[j]
             ));
      $display("t1l_ffe: preset class %0d loaded, cursor %0d", k, regbus.ffe_coef[FFE_CURSOR]);
    end
    for (int k = 0; k < CLASSES; k++) begin
      load_class  = k;
      load_slot   = 5;
      write_slot  = 5;
      write_index = TAP_FFE_BASE + k;
      write_data  = 16'h0ABC;
      run_frames(2);
    end
    $display("t1l_ffe: a load in the cycle of a tap write wins");

    $display("t1l_ffe: cursor held through adaptation after a load");
    load_class = 2;
    load_slot  = 3;
    run_frame();
    start_train();
    error_amplitude = 4000;
    run_frames(500);
    drive_state = ST_TRACK;
    drive_gear = GEAR_TRACK;
    decim = 2;
    run_frames(500);
    if (int'(regbus.ffe_coef[FFE_CURSOR]) != int'(amq_t1l_preset_pkg::PRESETS[2].ffe[FFE_CURSOR]))
      fail("cursor moved");
  endtask

  // Every free tap once per strobe frame in the acquisition gear
  task automatic test_train();
    int earlier [FFE_TAPS];
    int started;
    start_train();
    run_frames(20);
    for (int round = 0; round < 3; round++) begin
      earlier = landings_of;
      started = passes_started;
      for (int n = 0; n < 400; n++) begin
        if (round == 1) decim = rng.range(1, 4);
        if (round == 2) drive_valid = rng.range(0, 9) != 0;
        run_frame();
      end
      drive_valid = 1'b1;
      decim = 1;
      started = passes_started - started;
      run_frames(2);
      for (int j = 0; j < FFE_TAPS; j++) begin
        int count = landings_of[j] - earlier[j];
        if (j == FFE_CURSOR && count != 0) fail("cursor updated");
        if (j != FFE_CURSOR && count != started + 2)
          fail($sformatf("tap %0d updated %0d times in %0d passes", j, count, started + 2));
      end
      $display("t1l_ffe: acquisition gear round %0d: every free tap updated in each of %0d passes",
               round, started);
      if (round == 0 && started != 400) fail($sformatf("%0d passes on 400 strobes", started));
    end
  endtask

  // One tap per strobe in TRACK, round robin over the free taps from tap 0
  task automatic test_track();
    start_train();
    run_frames(20);
    settle_scale();
    drive_state = ST_TRACK;
    drive_gear  = GEAR_TRACK;
    for (int round = 0; round < 4; round++) begin
      if (round == 1) load_slot = 2;
      if (round == 2) flush_slot = 6;
      run_frame();
      track_sequence.delete();
      for (int n = 0; n < 16 * 60; n++) begin
        decim = (round == 1) ? rng.range(1, 4) : (round == 3) ? 1 : cfg.decim;
        run_frame();
      end
      if (track_sequence.size() < 50)
        fail($sformatf("only %0d updates in TRACK", track_sequence.size()));
      if (round == 1 && track_sequence[0] != 0)
        fail($sformatf("first update after a load on tap %0d", track_sequence[0]));
      if (round == 2 && track_sequence[0] != 0)
        fail($sformatf("first update after a flush on tap %0d", track_sequence[0]));
      for (int i = 1; i < track_sequence.size(); i++) begin
        if (track_sequence[i] != next_free(track_sequence[i-1])) begin
          fail(
              $sformatf(
              "TRACK update %0d on tap %0d after tap %0d", i, track_sequence[i], track_sequence[i-1]
              ));
          break;
        end
      end
      $display("t1l_ffe: tracking gear round %0d: %0d updates in round robin from tap %0d", round,
               track_sequence.size(), track_sequence[0]);
    end
  endtask

  // LMS alignment: an error impulse on symbol m and a sample impulse at x_c(p)
  // move exactly tap j = m + 3 - p
  task automatic test_align();
    int taps[FFE_TAPS];
    foreach (taps[j]) taps[j] = (j == FFE_CURSOR) ? 4096 : 0;
    write_taps(taps);
    x_mode = 2;
    error_mode = 2;
    impulse_x = 3000;
    impulse_error = 2000;
    cfg.mu_ffe_train = 5'd0;
    start_train();
    run_frames(2 * FFE_TAPS);
    for (int j = 0; j < FFE_TAPS; j++) begin
      int earlier[FFE_TAPS];
      foreach (earlier[k]) earlier[k] = regbus.ffe_coef[k];
      impulse_x_frame = frame + 10;
      impulse_error_frame = impulse_x_frame + j - FFE_CURSOR;
      run_frames(40);
      for (int k = 0; k < FFE_TAPS; k++) begin
        bit moved = int'(regbus.ffe_coef[k]) != earlier[k];
        if (moved != (k == j && j != FFE_CURSOR))
          fail($sformatf("impulse for tap %0d moved tap %0d", j, k));
      end
      $display("t1l_ffe: error of symbol %0d times x_c(%0d) checked on tap %0d",
               impulse_error_frame, impulse_x_frame, j);
    end
    $display("t1l_ffe: error of symbol m times x_c(m + 3 - j) moved exactly tap j, each free tap");
  endtask

  // Load, flush, freeze, adaptation off and tap writes in every slot with updates in flight
  task automatic test_squash();
    start_train();
    error_amplitude = 2000;
    run_frames(20);
    settle_scale();
    for (int gear = 0; gear < 2; gear++) begin
      drive_state = gear == 1 ? ST_TRACK : ST_TRAIN;
      drive_gear  = gear == 1 ? GEAR_TRACK : GEAR_ACQ;
      for (int slot = 0; slot < FRAME_CYCLES; slot++) begin
        load_class = slot % CLASSES;
        load_slot  = slot;
        run_frames(6);
        flush_slot = slot;
        run_frames(6);
        freeze_slot = slot;
        run_frames(3);
        unfreeze_slot = (slot + 5) % FRAME_CYCLES;
        run_frames(6);
        write_tap(TAP_DFE_BASE + slot, 100, slot);
        run_frames(6);
        drive_adapt = 1'b0;
        run_frame();
        drive_adapt = 1'b1;
        run_frames(6);
      end
      $display("t1l_ffe: %s: every squash in every slot, %0d updates checked so far",
               drive_gear.name(), landings);
    end
    $display(
        "t1l_ffe: load, flush, freeze, adaptation off and tap writes in every slot: %0d updates checked",
        landings);
  endtask

  // Tap writes and readback, and writes outside the FFE
  task automatic test_write();
    int values[FFE_TAPS];
    foreach (values[j]) begin
      values[j] = rng.range(-32768, 32767);
      write_tap(TAP_FFE_BASE + j, values[j], j % FRAME_CYCLES);
    end
    for (int index = 0; index <= TAP_LAST + 20; index++) begin
      if (index >= TAP_FFE_BASE && index < TAP_FFE_BASE + FFE_TAPS) continue;
      write_tap(index, 16'h5A5A, index % FRAME_CYCLES);
    end
    run_frames(2);
    foreach (values[j])
      if (int'(regbus.ffe_coef[j]) != values[j])
        fail($sformatf("tap %0d reads %0d, written %0d", j, regbus.ffe_coef[j], values[j]));
    $display("t1l_ffe: 16 taps written and read back, writes of other indices ignored");
    start_train();
    error_amplitude = 300;
    x_amplitude = 1000;
    for (int n = 0; n < 60; n++) begin
      int tap = rng.range(0, FFE_TAPS - 1);
      int value = rng.range(-4000, 4000);
      write_tap(TAP_FFE_BASE + tap, value, rng.range(0, FRAME_CYCLES - 1));
      run_frames(rng.range(2, 8));
    end
  endtask

  // Saturate the accumulators with a large step
  task automatic test_saturate();
    start_train();
    cfg.mu_ffe_train = 5'd0;
    error_amplitude = EQ_HIGH;
    x_amplitude = SAMPLE_HIGH;
    run_frames(300);
    $display("t1l_ffe: acquisition gear at step 2^0: %0d SAT_FFE_COEF pulses expected",
             sat_coef_expected);
    drive_state = ST_TRACK;
    drive_gear = GEAR_TRACK;
    cfg.mu_ffe_track = 5'd0;
    run_frames(300);
    $display("t1l_ffe: %0d SAT_FFE_COEF pulses expected, %0d seen, in %0d updates",
             sat_coef_expected, sat_coef_pulses, landings);
    if (sat_coef_expected < 20) fail("too few saturated updates");
  endtask

  // Converge on a channel with pre- and postcursor, the loop closed through
  // the block's output. The cursor is held, so it is written at 1.137, the
  // cursor of the unconstrained 16-tap MMSE solution for this channel, which
  // reaches -51 dB of the level at this noise.
  task automatic test_converge();
    // Wiener solution of the 16-tap FFE for this channel and noise, from NumPy, in s3.12
    int wiener[FFE_TAPS] = '{
        -17,
        117,
        -742,
        4658,
        -1921,
        1347,
        -773,
        475,
        -285,
        172,
        -104,
        62,
        -37,
        22,
        -12,
        5
    };
    int taps[FFE_TAPS];
    foreach (taps[j]) taps[j] = (j == FFE_CURSOR) ? 4657 : 0;
    write_taps(taps);
    channel = '{0.15, 1.0, 0.35, -0.12};
    noise_sigma = 0.002;
    x_mode = 1;
    error_mode = 1;
    level = 4096;
    cfg.mu_ffe_train = 5'd7;
    start_train();
    for (int block = 0; block < 6; block++) begin
      error_power = 0.0;
      error_count = 0;
      run_frames(1000);
      $display("t1l_ffe: acquisition gear, %0d symbols: error power %.1f dB of the level", frame,
               10.0 * $log10(error_power / error_count / real'(level) ** 2 + 1.0e-12));
    end
    drive_state = ST_TRACK;
    drive_gear = GEAR_TRACK;
    decim = cfg.decim;
    cfg.mu_ffe_track = 5'd6;
    error_power = 0.0;
    error_count = 0;
    run_frames(8000);
    $display("t1l_ffe: tracking gear: error power %.1f dB of the level", 10.0 * $log10
             (error_power / error_count / real'(level) ** 2 + 1.0e-12));
    for (int j = 0; j < FFE_TAPS; j++) begin
      $display("t1l_ffe: tap %2d = %6d, Wiener solution %6d", j, regbus.ffe_coef[j], wiener[j]);
      if (j != FFE_CURSOR && (regbus.ffe_coef[j] > wiener[j] + 8 || regbus.ffe_coef[j] < wiener[j] - 8))
        fail($sformatf("tap %0d more than 8 LSB off the Wiener solution", j));
    end
    if (error_power / error_count / real'(level) ** 2 > 10.0 ** (-3.5))
      fail("error power above -35 dB of the level");
  endtask

  // Gear changes between two strobe frames, with very different steps, so the
  // last pair of the pass before the change shows which step it used
  task automatic test_gear();
    start_train();
    cfg.mu_ffe_train = 5'd6;
    cfg.mu_ffe_track = 5'd14;
    error_amplitude = 3000;
    x_amplitude = 3000;
    run_frames(20);
    for (int n = 0; n < 20; n++) begin
      drive_gear  = drive_gear == GEAR_ACQ ? GEAR_TRACK : GEAR_ACQ;
      drive_state = drive_gear == GEAR_ACQ ? ST_TRAIN : ST_TRACK;
      run_frames(1 + n % 3);
      if (n % 5 == 4) $display("t1l_ffe: %0d gear changes, %0d updates checked", n + 1, landings);
    end
    $display("t1l_ffe: 20 gear changes between strobe frames, %0d updates checked", landings);
  endtask

  // Load on a settled scale and run passes in both gears at small, reset and large fields
  task automatic load_and_adapt(int expected, int slot);
    int fields[3] = '{2, CFG_RESET.mu_ffe_train, 29};
    int started = passes_started;
    string shifts = "";
    load_class = (expected - SCALE_MIN) % CLASSES;
    load_slot  = slot;
    run_frame();
    if (scale != expected)
      fail($sformatf("stimulus meant for scale %0d measures %0d", expected, scale));
    foreach (fields[i]) begin
      cfg.mu_ffe_train = shift_t'(fields[i]);
      cfg.mu_ffe_track = shift_t'(fields[i]);
      shifts = $sformatf("%s %0d", shifts, step_shift(GEAR_ACQ));
      drive_gear = GEAR_ACQ;
      run_frames(12);
      drive_gear = GEAR_TRACK;
      run_frames(12);
    end
    drive_gear = GEAR_ACQ;
    $display("t1l_ffe: scale %0d: %0d passes at step fields 2, %0d and 29, shifts%s", scale,
             passes_started - started, CFG_RESET.mu_ffe_train, shifts);
  endtask

  // Check that the step shift follows the scale of the last load in both gears within 0 to
  // 31 and keeps it through tap writes and flushes, and check the scale on both sides of
  // every boundary
  task automatic test_scale();
    start_train();
    error_amplitude = 2000;
    for (int target = SCALE_MIN; target <= SCALE_MAX; target++) begin
      x_amplitude = int'(2.0 * real'(amq_t1l_preset_pkg::PRESET_MEAN) * 2.0 ** (-target));
      settle_scale();
      load_and_adapt(target, (target - SCALE_MIN) % FRAME_CYCLES);
    end

    x_amplitude = 2 * amq_t1l_preset_pkg::PRESET_MEAN;
    settle_scale();
    load_and_adapt(0, 3);
    x_amplitude = 16 * amq_t1l_preset_pkg::PRESET_MEAN;
    settle_scale();
    write_tap(TAP_FFE_BASE + 5, 100, 2);
    run_frames(8);
    flush_slot = 6;
    run_frames(8);
    write_tap(TAP_DFE_BASE, 100, 4);
    run_frames(8);
    if (scale != 0) fail($sformatf("scale %0d after writes and a flush", scale));
    $display("t1l_ffe: scale 0 kept through tap writes and a flush on samples of scale %0d",
             scale_of(mean_high));
    load_and_adapt(SCALE_MIN, 1);

    x_mode = 3;
    for (int lower = SCALE_MIN; lower < SCALE_MAX; lower++) begin
      real boundary = real'(amq_t1l_preset_pkg::PRESET_MEAN) * 2.0 ** (-0.5 - lower);
      x_amplitude = int'(boundary * 1.08);
      settle_scale();
      load_and_adapt(lower, lower - SCALE_MIN);
      x_amplitude = int'(boundary * 0.92);
      settle_scale();
      load_and_adapt(lower + 1, lower + 2 - SCALE_MIN);
      $display("t1l_ffe: boundary of scales %0d and %0d at mean |x_c| %.1f", lower, lower + 1,
               boundary);
    end
    $display("t1l_ffe: %0d loads, %0d updates checked", scale_loads, landings);
  endtask

  // Lose alignment in every slot for up to three frames. The pass is squashed and the first
  // output waits for 16 new samples. The history holds only zeros when alignment is lost, so
  // the check does not depend on what the lost frames leave in it.
  task automatic test_aligned();
    start_train();
    error_amplitude = 2000;
    run_frames(40);
    for (int gap = 0; gap < 4 * FRAME_CYCLES; gap++) begin
      int checked = filter_checked;
      int started = passes_started;
      x_mode = 2;
      run_frames(FFE_TAPS + 4);
      unalign_slot = gap % FRAME_CYCLES;
      unaligned_frames = gap / FRAME_CYCLES;
      run_frames(1 + unaligned_frames);
      x_mode = 0;
      run_frames(FFE_TAPS + 8);
      $display("t1l_ffe: alignment lost in slot %0d for %0d more frames: %0d passes, %0d outputs",
               gap % FRAME_CYCLES, gap / FRAME_CYCLES, passes_started - started,
               filter_checked - checked);
    end
  endtask

  // Random control, every update and output checked against the model
  task automatic test_random();
    start_train();
    x_amplitude = 3000;
    error_amplitude = 800;
    settle_scale();
    for (int n = 0; n < 20000; n++) begin
      if (rng.range(0, 299) == 0) begin
        drive_gear  = drive_gear == GEAR_ACQ ? GEAR_TRACK : GEAR_ACQ;
        drive_state = drive_gear == GEAR_ACQ ? ST_TRAIN : ST_TRACK;
      end
      decim = rng.range(0, 3) == 0 ? 16 : rng.range(1, 3);
      drive_valid = rng.range(0, 19) != 0;
      if (rng.range(0, 499) == 0) drive_adapt = !drive_adapt;
      if (rng.range(0, 199) == 0) begin
        load_class = rng.range(0, CLASSES - 1);
        load_slot  = rng.range(0, FRAME_CYCLES - 1);
      end
      if (rng.range(0, 199) == 0) flush_slot = rng.range(0, FRAME_CYCLES - 1);
      if (!cfg.freeze && rng.range(0, 149) == 0) freeze_slot = rng.range(0, FRAME_CYCLES - 1);
      else if (cfg.freeze && rng.range(0, 4) == 0) unfreeze_slot = rng.range(0, FRAME_CYCLES - 1);
      if (rng.range(0, 99) == 0) begin
        write_index = rng.range(0, TAP_LAST);
        write_data  = rng.range(-4000, 4000) & 16'hFFFF;
        write_slot  = rng.range(0, FRAME_CYCLES - 1);
      end
      if (rng.range(0, 999) == 0) cfg.mu_ffe_train = shift_t'(rng.range(0, 31));
      if (n % 5000 == 4999)
        $display(
            "t1l_ffe: %0d symbols, %0d passes, %0d updates and %0d outputs checked",
            n + 1,
            passes_started,
            landings,
            filter_checked
        );
      run_frame();
    end
    if (landings < 10000) fail($sformatf("only %0d updates", landings));
  endtask

  initial begin
    string name;
    int seed;
    frame = 0;
    cycle = 0;
    errors = 0;
    landings = 0;
    passes_started = 0;
    landings_of = '{default: 0};
    sat_out_pulses = 0;
    sat_coef_pulses = 0;
    sat_out_expected = 0;
    sat_coef_expected = 0;
    filter_checked = 0;
    scale_loads = 0;
    error_power = 0.0;
    error_count = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "filter";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(seed);
    $display("t1l_ffe: test %s", name);
    @(posedge clk);
    #1;
    reset_all();
    case (name)
      "filter": test_filter();
      "preset": test_preset();
      "train": test_train();
      "track": test_track();
      "align": test_align();
      "squash": test_squash();
      "write": test_write();
      "saturate": test_saturate();
      "converge": test_converge();
      "gear": test_gear();
      "scale": test_scale();
      "aligned": test_aligned();
      "random": test_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display("t1l_ffe: %0d updates and %0d outputs checked against the bit-exact model", landings,
             filter_checked);
    if (errors == 0) $display("TEST t1l_ffe_%s PASSED", name);
    else $display("TEST t1l_ffe_%s FAILED with %0d errors", name, errors);
    $finish;
  end

endmodule
