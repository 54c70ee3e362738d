// FFE LMS engine unit testbench

module tb_ffe_lms;
  import amq_pkg::*;

  // The broadcast follows the FFE output by the canceller, the slicer and the
  // broadcast register
  localparam int BCAST_DELAY = BCAST_LAT - (FE_LAT + FFE_CURSOR + FFE_LAT);

  // An error is built from the products of FFE_TAPS cycles, the oldest one
  // formed OLDEST cycles before the error arrives
  localparam int OLDEST = BCAST_DELAY + FFE_LAT + FFE_TAPS - 1;
  localparam int LAND_DELAY = 2;
  localparam int RING = 64;
  localparam int EQ_HIGH = 2 ** (EQ_W - 1) - 1;
  localparam int EQ_LOW = -(2 ** (EQ_W - 1));
  localparam longint ACC_HIGH = 2 ** (FFE_ACC_W - 1) - 1;
  localparam longint ACC_LOW = -(2 ** (FFE_ACC_W - 1));
  localparam int SAMPLE_HIGH = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_LOW = -(2 ** (SAMPLE_W - 1));

  // Channel (1 - p z)(1 - q z^-1) in conditioned-sample LSB (2^-9). Its
  // inverse has all taps positive, and the weak low end of the spectrum
  // still leaves MLT-3 enough energy there to converge quickly.
  localparam real PRE = 0.125;
  localparam real POST = 0.5;
  localparam int H_PRE = -64;
  localparam int H_MAIN = 544;
  localparam int H_POST = -256;

  typedef struct {
    int cycle;
    int tap;
    int error;
    int regressor;
    int shift;
    bit alive;
  } pending_t;

  logic clk;
  logic rst_n;

  amq_sample_if sample ();
  amq_eq_if eq_out ();
  amq_dec_if dec ();
  amq_ctrl_if ctrl ();
  amq_reg_if regbus ();

  amq_ffe u_ffe (
      .clk   (clk),
      .rst_n (rst_n),
      .sample(sample),
      .eq_out(eq_out),
      .dec   (dec),
      .ctrl  (ctrl),
      .regbus(regbus)
  );

  initial clk = 1'b0;
  always #4 clk = ~clk;

  // Stimulus of the current cycle
  cfg_t cfg;
  logic drive_adapt;
  logic drive_strobe;
  gear_e drive_gear;
  logic drive_load;
  logic [CLASS_W-1:0] drive_class;
  logic drive_init;
  logic [FFE_TAPS-1:0] drive_live;
  logic drive_write;
  int drive_write_index;
  int drive_write_data;
  logic drive_valid;
  logic drive_adapt_ok;
  int noise_amplitude;
  int level;

  // Model state
  int cycle;
  int first_cycle;
  int errors;
  int sym_ring[RING];
  int x_ring[RING];
  int term_ring[FFE_TAPS][RING];
  int y_ring[RING];
  int error_ring[RING];
  int mlt3_state;
  longint acc_model[FFE_TAPS];
  pending_t pending[$];
  int last_flush;
  int last_tap;
  bit clip_expected;
  bit [FFE_TAPS-1:0] land_model;
  int landings;
  int clips;

  // Observations for the directed checks
  int land_cycle_log[$];
  int land_tap_log[$];
  real error_power;
  int error_count;

  function automatic int saturate(longint value, int high, int low);
    if (value > high) return high;
    if (value < low) return low;
    return int'(value);
  endfunction

  function automatic longint round_shift(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic int coef_of(longint acc);
    return int'(acc >>> FFE_ACC_EXT);
  endfunction

  function automatic int ring_index(int at);
    return ((at % RING) + RING) % RING;
  endfunction

  function automatic bit is_live(int tap);
    return (tap == FFE_CURSOR) || drive_live[tap];
  endfunction

  // Next live tap after the last one in round robin, the cursor excluded
  function automatic int next_live_tap(int last, logic [FFE_TAPS-1:0] live);
    for (int tap = last + 1; tap < FFE_TAPS; tap++) begin
      if (tap != FFE_CURSOR && live[tap]) return tap;
    end
    for (int tap = 0; tap <= last; tap++) begin
      if (tap != FFE_CURSOR && live[tap]) return tap;
    end
    return -1;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("ffe_lms: cycle %0d: %s", cycle, message);
  endfunction

  // Advance the MLT-3 transmitter by one symbol
  function automatic int mlt3_next();
    if ($urandom_range(1, 0) == 1) mlt3_state = (mlt3_state + 1) % 4;
    case (mlt3_state)
      1: return 1;
      3: return -1;
      default: return 0;
    endcase
  endfunction

  // Apply the stimulus of this cycle to the ports
  task automatic drive();
    int future;
    int x;
    future = mlt3_next();
    sym_ring[ring_index(cycle+1)] = future;
    x = H_PRE * future + H_MAIN * sym_ring[ring_index(cycle)] +
        H_POST * sym_ring[ring_index(cycle-1)];
    if (noise_amplitude > 0) x += $urandom_range(2 * noise_amplitude, 0) - noise_amplitude;
    x = saturate(x, SAMPLE_HIGH, SAMPLE_LOW);
    x_ring[ring_index(cycle)] = x;

    sample.x = sample_t'(x);
    regbus.cfg = cfg;
    regbus.restart = 1'b0;
    regbus.tap_write = drive_write;
    regbus.tap_index = TAP_INDEX_W'(drive_write_index);
    regbus.tap_data = TAP_DATA_W'(drive_write_data);
    ctrl.state = drive_adapt ? ST_TRAIN : ST_MANUAL;
    ctrl.gear = drive_gear;
    ctrl.eq_gear = drive_gear;
    ctrl.strobe = drive_strobe;
    ctrl.adapt_eq = drive_adapt;
    ctrl.adapt_level = drive_adapt;
    ctrl.preset_load = drive_load;
    ctrl.preset_class = drive_class;
    ctrl.live_mask = {{DFE_TAPS{1'b1}}, drive_live};
    ctrl.init = drive_init;
    dec.valid = drive_valid;
    dec.adapt_ok = drive_adapt_ok;
    dec.erase = 1'b0;
    dec.error = eq_t'(error_ring[ring_index(cycle)]);
    dec.symbol = symbol_t'(sym_ring[ring_index(cycle-BCAST_DELAY-FFE_LAT-FFE_CURSOR)]);
    dec.slicer_in = '0;
    dec.level = level_t'(level);
  endtask

  // Compare the block with the model, then advance the model by this cycle
  task automatic model_cycle();
    bit flush;
    int tap;
    longint step;
    longint sum;
    int y;
    int truth;
    pending_t entry;

    // Check the coefficients, their update enables and the flags
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (longint'(u_ffe.coef_acc[k]) != acc_model[k])
        fail($sformatf("tap %0d accumulator %0d, model %0d", k, u_ffe.coef_acc[k], acc_model[k]));
      if (int'(regbus.ffe_coef[k]) != coef_of(acc_model[k]))
        fail($sformatf(
             "tap %0d coefficient %0d, model %0d", k, regbus.ffe_coef[k], coef_of(acc_model[k])));
    end
    if (regbus.sat_ffe[1] !== clip_expected)
      fail($sformatf("coefficient saturation flag %b, model %b", regbus.sat_ffe[1], clip_expected));
    if (cycle >= first_cycle + FFE_TAPS + FFE_LAT && int'(eq_out.data) != y_ring[ring_index(cycle)])
      fail($sformatf("FFE output %0d, model %0d", eq_out.data, y_ring[ring_index(cycle)]));

    // Form this cycle's products with the coefficients of this cycle
    for (int k = 0; k < FFE_TAPS; k++) begin
      term_ring[k][ring_index(
          cycle
      )] = is_live(
          k
      ) ? int'(round_shift(
          longint'(coef_of(
              acc_model[k]
          )) * x_ring[ring_index(
              cycle
          )],
          COEF_FRAC + SAMPLE_FRAC - EQ_FRAC
      )) : 0;
    end

    // Sum the products of the output FFE_LAT cycles ahead and derive its error
    sum = 0;
    for (int k = 0; k < FFE_TAPS; k++) sum += term_ring[k][ring_index(cycle-k)];
    y = saturate(sum, EQ_HIGH, EQ_LOW);
    y_ring[ring_index(cycle+FFE_LAT)] = y;
    truth = sym_ring[ring_index(cycle-FFE_CURSOR)];
    error_ring[ring_index(cycle+FFE_LAT+BCAST_DELAY)] =
        saturate(y - level * truth, EQ_HIGH, EQ_LOW);
    if (cycle > first_cycle + OLDEST) begin
      error_power += real'(y - level * truth) ** 2;
      error_count++;
    end

    // Drop every update in flight on a flush, and each one whose tap is dead
    flush = drive_load || drive_write || drive_init || cfg.freeze || !drive_adapt;
    if (flush) last_flush = cycle;
    foreach (pending[i]) begin
      if (flush || !is_live(pending[i].tap)) pending[i].alive = 0;
    end

    // Land the update issued LAND_DELAY cycles ago
    land_model = '0;
    clip_expected = 0;
    while (pending.size() > 0 && pending[0].cycle <= cycle - LAND_DELAY) begin
      entry = pending.pop_front();
      if (entry.alive && entry.cycle == cycle - LAND_DELAY) begin
        step = round_shift(
            longint'(entry.error) * entry.regressor * (longint'(1) << (FFE_ACC_EXT +
            COEF_FRAC - EQ_FRAC - SAMPLE_FRAC)),
            entry.shift
        );
        sum = acc_model[entry.tap] - step;
        if (sum > ACC_HIGH || sum < ACC_LOW) begin
          clip_expected = 1;
          clips++;
        end
        acc_model[entry.tap]  = (sum > ACC_HIGH) ? ACC_HIGH : (sum < ACC_LOW) ? ACC_LOW : sum;
        land_model[entry.tap] = 1'b1;
        landings++;
      end
    end
    if (u_ffe.coef_update !== land_model)
      fail($sformatf("update enables %h, model %h", u_ffe.coef_update, land_model));
    for (int k = 0; k < FFE_TAPS; k++) begin
      if (u_ffe.coef_update[k]) begin
        land_cycle_log.push_back(cycle);
        land_tap_log.push_back(k);
      end
    end

    // Issue an update on a usable strobe once no flush lies within the
    // products of this error
    if (drive_strobe && drive_valid && drive_adapt_ok && !flush && cycle - last_flush > OLDEST) begin
      tap = next_live_tap(last_tap, drive_live);
      if (tap >= 0) begin
        entry.cycle = cycle;
        entry.tap = tap;
        entry.error = error_ring[ring_index(cycle)];
        entry.regressor = x_ring[ring_index(cycle-BCAST_DELAY-FFE_LAT-tap)];
        entry.shift = (drive_gear == GEAR_TRACK) ? cfg.mu_ffe_track : cfg.mu_ffe_acq;
        entry.alive = 1;
        pending.push_back(entry);
        last_tap = tap;
      end
    end

    // Load, then write, at the end of the cycle
    if (drive_load) begin
      for (int k = 0; k < FFE_TAPS; k++)
      acc_model[k] = longint'(amq_preset_pkg::PRESET_FFE[drive_class][k]) <<< FFE_ACC_EXT;
    end else if (drive_write && drive_write_index < FFE_TAPS) begin
      acc_model[drive_write_index] = longint'(coef_t'(drive_write_data)) <<< FFE_ACC_EXT;
    end
    if (drive_load || drive_init) last_tap = FFE_TAPS - 1;
  endtask

  // Clear the model as a synchronous reset clears the block
  function automatic void model_reset();
    foreach (acc_model[k]) acc_model[k] = 0;
    pending.delete();
    clip_expected = 0;
    last_tap = FFE_TAPS - 1;
    last_flush = cycle;
    first_cycle = cycle + 1;
  endfunction

  // Run one cycle: drive after the rising edge, check and model at the falling edge
  // Step the model at the falling edge of every cycle that run_cycle drives. The
  // model runs from one place, so that the simulator builds its code once.
  bit model_step = 1'b0;

  always @(negedge clk) begin
    if (model_step) begin
      if (rst_n) model_cycle();
      else model_reset();
    end
  end

  task automatic run_cycle();
    drive();
    model_step = 1'b1;
    @(posedge clk);
    model_step = 1'b0;
    #1;
    cycle++;
    drive_load  = 1'b0;
    drive_write = 1'b0;
    drive_init  = 1'b0;
  endtask

  task automatic run_cycles(int count);
    repeat (count) run_cycle();
  endtask

  // Reset the block and the model with adaptation off
  task automatic reset_all();
    cfg = CFG_RESET;
    drive_adapt = 1'b0;
    drive_strobe = 1'b0;
    drive_gear = GEAR_ACQ;
    drive_load = 1'b0;
    drive_class = '0;
    drive_init = 1'b0;
    drive_live = '1;
    drive_write = 1'b0;
    drive_write_index = 0;
    drive_write_data = 0;
    drive_valid = 1'b1;
    drive_adapt_ok = 1'b1;
    noise_amplitude = 0;
    level = 960;
    mlt3_state = 0;
    foreach (sym_ring[i]) sym_ring[i] = 0;
    foreach (x_ring[i]) x_ring[i] = 0;
    foreach (error_ring[i]) error_ring[i] = 0;
    foreach (y_ring[i]) y_ring[i] = 0;
    foreach (term_ring[k, i]) term_ring[k][i] = 0;
    foreach (acc_model[k]) acc_model[k] = 0;
    pending.delete();
    clip_expected = 0;
    last_tap = FFE_TAPS - 1;
    rst_n = 1'b0;
    run_cycles(10);
    rst_n = 1'b1;
    first_cycle = cycle;
    last_flush = cycle - 1;
  endtask

  // Write one FFE tap by software, adaptation off
  task automatic write_tap(int tap, int value);
    drive_write = 1'b1;
    drive_write_index = tap;
    drive_write_data = value & 16'h3FFF;
    run_cycle();
  endtask

  // Wait for the next landing and return its tap
  task automatic next_landing(output int tap, output int at);
    int start = land_tap_log.size();
    int limit = cycle + 200;
    while (land_tap_log.size() == start && cycle < limit) run_cycle();
    if (land_tap_log.size() == start) begin
      fail("no landing within 200 cycles");
      tap = -1;
      at  = -1;
    end else begin
      tap = land_tap_log[start];
      at  = land_cycle_log[start];
    end
  endtask

  // Check the round robin, the held cursor and pruned taps
  task automatic test_round_robin();
    int tap;
    int at;
    int expected;
    logic [FFE_TAPS-1:0] masks[4];
    masks[0] = '1;
    masks[1] = 16'b1000_0010_0010_1001;
    masks[2] = 16'b0000_0000_1000_0000;
    masks[3] = 16'b0000_0000_0000_1000;

    drive_class = 2'd1;
    drive_load = 1'b1;
    run_cycle();
    cfg.mu_ffe_acq = 5'd12;
    drive_adapt = 1'b1;
    drive_strobe = 1'b1;

    for (int m = 0; m < 3; m++) begin
      $display("ffe_lms: round robin over live taps %b", masks[m]);
      drive_live = masks[m];
      expected   = next_live_tap(FFE_TAPS - 1, masks[m]);
      if (m > 0) expected = next_live_tap(land_tap_log[land_tap_log.size()-1], masks[m]);
      for (int n = 0; n < 40; n++) begin
        next_landing(tap, at);
        if (tap != expected)
          fail($sformatf("landing %0d on tap %0d, expected %0d", n, tap, expected));
        if (tap == FFE_CURSOR) fail("cursor updated");
        expected = next_live_tap(tap, masks[m]);
      end

      // Pause the strobes, so that no update is in flight at the mask change
      drive_strobe = 1'b0;
      run_cycles(4);
      drive_strobe = 1'b1;
    end

    $display("ffe_lms: only the cursor live, no update may land");
    drive_live = masks[3];
    begin
      int landed_before = land_tap_log.size();
      run_cycles(200);
      if (land_tap_log.size() != landed_before) fail("update landed with only the cursor live");
    end

    $display("ffe_lms: preset load restarts the round robin at tap 0");
    drive_live = '1;
    drive_load = 1'b1;
    run_cycle();
    next_landing(tap, at);
    if (tap != 0) fail($sformatf("first landing after a load on tap %0d", tap));
  endtask

  // Run a strobe stream and apply one flush event, then check the window
  task automatic squash_event(string name);
    longint acc_before[FFE_TAPS];
    int event_cycle;
    int logged;
    int tap;
    int at;

    // Let the stream settle so that both engine stages are busy
    run_cycles(40);
    if (pending.size() != 2) fail($sformatf("%s: %0d updates in flight", name, pending.size()));
    case (name)
      "load": begin
        drive_class = drive_class + 2'd1;
        drive_load  = 1'b1;
      end
      "freeze": cfg.freeze = 1'b1;
      "adapt":  drive_adapt = 1'b0;
      "write": begin
        drive_write = 1'b1;
        drive_write_index = 9;
        drive_write_data = 321;
      end
      "write_dfe": begin
        drive_write = 1'b1;
        drive_write_index = TAP_DFE_BASE + 2;
        drive_write_data = 55;
      end
      "init":   drive_init = 1'b1;
      "reset":  rst_n = 1'b0;
      default:  fail("unknown event");
    endcase
    event_cycle = cycle;
    logged = land_tap_log.size();
    for (int k = 0; k < FFE_TAPS; k++) acc_before[k] = u_ffe.coef_acc[k];
    run_cycle();
    cfg.freeze = 1'b0;
    drive_adapt = 1'b1;
    rst_n = 1'b1;

    // Check what the event left in the bank
    for (int k = 0; k < FFE_TAPS; k++) begin
      longint expected = acc_before[k];
      if (name == "load")
        expected = longint'(amq_preset_pkg::PRESET_FFE[drive_class][k]) <<< FFE_ACC_EXT;
      if (name == "write" && k == 9) expected = longint'(321) <<< FFE_ACC_EXT;
      if (name == "reset") expected = 0;
      if (longint'(u_ffe.coef_acc[k]) != expected)
        fail($sformatf(
             "%s: tap %0d holds %0d after the event, expected %0d",
             name,
             k,
             u_ffe.coef_acc[k],
             expected
             ));
    end

    // No update may land until the first error built after the event
    next_landing(tap, at);
    if (land_tap_log.size() != logged + 1) fail($sformatf("%s: update landed too early", name));
    if (at != event_cycle + OLDEST + 1 + LAND_DELAY)
      fail($sformatf(
           "%s: first landing %0d cycles after the event, expected %0d",
           name,
           at - event_cycle,
           OLDEST + 1 + LAND_DELAY
           ));
    $display("ffe_lms: %s squashed two updates in flight, next landing %0d cycles later", name,
             at - event_cycle);
  endtask

  task automatic test_squash();
    drive_class = 2'd2;
    drive_load  = 1'b1;
    run_cycle();
    cfg.mu_ffe_acq = 5'd8;
    drive_adapt = 1'b1;
    drive_strobe = 1'b1;
    squash_event("load");
    squash_event("load");
    squash_event("freeze");
    squash_event("adapt");
    squash_event("write");
    squash_event("write_dfe");
    squash_event("init");
    squash_event("reset");
  endtask

  // Prune a tap while its update is in flight
  task automatic test_prune();
    int victim;
    longint kept;
    int pruned = 0;

    drive_class = 2'd3;
    drive_load  = 1'b1;
    run_cycle();
    cfg.mu_ffe_acq = 5'd8;
    drive_adapt = 1'b1;
    drive_strobe = 1'b1;
    run_cycles(40);

    // Prune through the landing, through the multiply stage, and in the
    // multiply stage alone
    for (int variant = 0; variant < 3; variant++) begin
      for (int n = 0; n < 8; n++) begin
        victim = pending[variant==0?0 : 1].tap;
        kept = acc_model[victim];
        drive_live[victim] = 1'b0;
        run_cycle();
        if (variant == 2) drive_live[victim] = 1'b1;
        if (u_ffe.coef_acc[victim] != kept) fail($sformatf("pruned tap %0d changed", victim));
        run_cycle();
        if (u_ffe.coef_acc[victim] != kept) fail($sformatf("pruned tap %0d changed", victim));
        begin
          int count = 0;
          foreach (land_tap_log[i])
          if (land_tap_log[i] == victim && land_cycle_log[i] >= cycle - 2) count++;
          if (count != 0) fail($sformatf("update of pruned tap %0d landed", victim));
        end
        if (variant != 2) begin
          run_cycles(30);
          if (u_ffe.coef_acc[victim] != kept) fail($sformatf("pruned tap %0d changed", victim));
          drive_live[victim] = 1'b1;
        end
        run_cycles(40);
        pruned++;
      end
      case (variant)
        0: $display("ffe_lms: pruned %0d taps in the cycle their update lands", pruned);
        1: $display("ffe_lms: pruned %0d taps with their update in the multiply stage", pruned);
        default: $display("ffe_lms: pruned %0d taps for the multiply cycle alone", pruned);
      endcase
      pruned = 0;
    end
  endtask

  // Converge on a known channel from the cursor alone
  task automatic test_converge();
    int expected;
    int worst = 0;
    for (int k = 0; k < FFE_TAPS; k++) write_tap(k, (k == FFE_CURSOR) ? 2048 : 0);

    $display("ffe_lms: acquisition gear, step 2^-4, every symbol");
    cfg.mu_ffe_acq = 5'd4;
    cfg.mu_ffe_track = 5'd6;
    drive_adapt = 1'b1;
    drive_strobe = 1'b1;
    for (int block = 0; block < 8; block++) begin
      error_power = 0.0;
      error_count = 0;
      run_cycles(5000);
      $display("ffe_lms: %0d symbols, error power %.2f dB of the level", cycle - first_cycle,
               10.0 * $log10(error_power / error_count / real'(level) ** 2 + 1.0e-12));
    end

    $display("ffe_lms: tracking gear, step 2^-6, one symbol in 2");
    drive_gear = GEAR_TRACK;
    for (int block = 0; block < 4; block++) begin
      error_power = 0.0;
      error_count = 0;
      for (int n = 0; n < 5000; n++) begin
        drive_strobe = (n % 2) == 0;
        run_cycle();
      end
      $display("ffe_lms: %0d symbols, error power %.2f dB of the level", cycle - first_cycle,
               10.0 * $log10(error_power / error_count / real'(level) ** 2 + 1.0e-12));
    end

    // Compare with the inverse of the channel, normalized to the cursor
    for (int k = 0; k < FFE_TAPS; k++) begin
      real ideal;
      if (k < FFE_CURSOR) ideal = PRE ** (FFE_CURSOR - k);
      else ideal = POST ** (k - FFE_CURSOR);
      expected = int'($floor(ideal * 2.0 ** COEF_FRAC + 0.5));
      if (regbus.ffe_coef[k] - expected > worst) worst = regbus.ffe_coef[k] - expected;
      if (expected - regbus.ffe_coef[k] > worst) worst = expected - regbus.ffe_coef[k];
      $display("ffe_lms: tap %2d = %6d, channel inverse %6d", k, regbus.ffe_coef[k], expected);
    end
    $display("ffe_lms: worst tap %0d LSB off the channel inverse", worst);
    if (worst > 3) fail($sformatf("taps %0d LSB off the channel inverse", worst));
    if (error_power / error_count / real'(level) ** 2 > 1.0e-4)
      fail("error power above -40 dB of the level");
  endtask

  // Saturate the accumulators with a huge step
  task automatic test_saturate();
    noise_amplitude = 600;
    drive_class = 2'd3;
    drive_load = 1'b1;
    run_cycle();
    cfg.mu_ffe_acq = 5'd0;
    cfg.mu_ffe_track = 5'd31;
    drive_adapt = 1'b1;
    drive_strobe = 1'b1;
    run_cycles(400);
    drive_gear = GEAR_TRACK;
    run_cycles(200);
    drive_gear = GEAR_ACQ;
    cfg.mu_ffe_acq = 5'd2;
    run_cycles(400);
    $display("ffe_lms: %0d of %0d landed updates clipped", clips, landings);
    if (clips < 20) fail("too few clipped updates to check saturation");
    if (clips == landings) fail("every update clipped");
  endtask

  // Random control around a noisy signal, every update checked against the model
  task automatic test_align();
    drive_class = 2'd1;
    drive_load  = 1'b1;
    run_cycle();
    noise_amplitude = 40;
    cfg.mu_ffe_acq = 5'd8;
    cfg.mu_ffe_track = 5'd11;
    drive_adapt = 1'b1;
    for (int n = 0; n < 40000; n++) begin
      drive_strobe = $urandom_range(99, 0) < 60;
      drive_valid = $urandom_range(99, 0) < 97;
      drive_adapt_ok = $urandom_range(99, 0) < 95;
      if ($urandom_range(999, 0) == 0) drive_gear = drive_gear == GEAR_ACQ ? GEAR_TRACK : GEAR_ACQ;
      if ($urandom_range(499, 0) == 0) drive_live[$urandom_range(FFE_TAPS-1, 0)] ^= 1'b1;
      if ($urandom_range(1999, 0) == 0) drive_live = '1;
      if ($urandom_range(2999, 0) == 0) begin
        drive_class = 2'($urandom_range(CLASSES - 1, 0));
        drive_load  = 1'b1;
      end
      if ($urandom_range(2999, 0) == 0) drive_adapt = 1'b0;
      else if (!drive_adapt && $urandom_range(9, 0) == 0) drive_adapt = 1'b1;
      cfg.freeze = $urandom_range(4999, 0) == 0;
      if ($urandom_range(4999, 0) == 0) begin
        drive_write = 1'b1;
        drive_write_index = $urandom_range(TAP_BETA, 0);
        drive_write_data = $urandom_range(1023, 0) - 512;
        drive_write_data &= 16'h3FFF;
      end
      drive_init = $urandom_range(9999, 0) == 0;
      if (n % 10000 == 9999) $display("ffe_lms: %0d cycles, %0d updates checked", n + 1, landings);
      run_cycle();
    end
    if (landings < 10000) fail($sformatf("only %0d updates landed", landings));
  endtask

  // Engine and history state, for the toggle checks
  function automatic logic [511:0] engine_state();
    return {
      u_ffe.u_lms.fill,
      u_ffe.u_lms.last_tap,
      u_ffe.u_lms.issue_valid,
      u_ffe.u_lms.issue_tap,
      u_ffe.u_lms.issue_error,
      u_ffe.u_lms.issue_regressor,
      u_ffe.u_lms.issue_shift,
      u_ffe.u_lms.product_valid,
      u_ffe.u_lms.product_tap,
      u_ffe.u_lms.product,
      u_ffe.u_lms.product_shift,
      u_ffe.u_lms.clip,
      u_ffe.u_lms.u_history.read_pointer
    };
  endfunction

  function automatic logic [SAMPLE_W*32+8-1:0] history_state();
    logic [SAMPLE_W*32+8-1:0] state = '0;
    for (int i = 0; i < ERROR_DELAY - FFE_CURSOR + FFE_TAPS - 1; i++)
    state[i*SAMPLE_W+:SAMPLE_W] = u_ffe.u_lms.u_history.entry[i];
    state[SAMPLE_W*32+:8] = 8'(u_ffe.u_lms.u_history.write_pointer);
    return state;
  endfunction

  // Count the cycles in which the engine or the history changes
  task automatic quiet_phase(string name, int cycles, bit history_may_write);
    logic [511:0] engine_last;
    logic [SAMPLE_W*32+8-1:0] history_last;
    int engine_changes = 0;
    int history_changes = 0;
    engine_last  = engine_state();
    history_last = history_state();
    repeat (cycles) begin
      run_cycle();
      if (engine_state() !== engine_last) engine_changes++;
      if (history_state() !== history_last) history_changes++;
      engine_last  = engine_state();
      history_last = history_state();
    end
    $display("ffe_lms: %s: engine changed in %0d cycles, history in %0d of %0d", name,
             engine_changes, history_changes, cycles);
    if (history_may_write) begin
      if (engine_changes > OLDEST + 1) fail($sformatf("%s: engine toggles", name));
      if (history_changes != cycles) fail($sformatf("%s: history not written", name));
    end else begin
      if (engine_changes != 0) fail($sformatf("%s: engine toggles", name));
      if (history_changes != 0) fail($sformatf("%s: history toggles", name));
    end
  endtask

  task automatic test_idle();
    noise_amplitude = 100;
    drive_class = 2'd0;
    drive_load = 1'b1;
    run_cycle();
    drive_strobe = 1'b1;
    run_cycles(4);
    quiet_phase("adaptation off, strobes on", 500, 0);
    drive_adapt = 1'b1;
    cfg.freeze  = 1'b1;
    quiet_phase("frozen", 500, 0);
    cfg.freeze   = 1'b0;
    drive_strobe = 1'b0;
    quiet_phase("adapting, no strobe", 500, 1);
    drive_strobe = 1'b1;
    drive_valid  = 1'b0;
    quiet_phase("adapting, broadcast invalid", 500, 1);
    drive_valid = 1'b1;
    drive_adapt_ok = 1'b0;
    quiet_phase("adapting, erased symbols", 500, 1);
    drive_adapt_ok = 1'b1;
    run_cycles(100);
    if (landings == 0) fail("no update once the strobes are usable");
    drive_adapt = 1'b0;
    run_cycles(4);
    quiet_phase("adaptation off again", 500, 0);
  endtask

  initial begin
    string name;
    int seed;
    cycle = 0;
    errors = 0;
    landings = 0;
    clips = 0;
    error_power = 0.0;
    error_count = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "align";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("ffe_lms: test %s", name);
    @(posedge clk);
    #1;
    reset_all();
    case (name)
      "round_robin": test_round_robin();
      "squash": test_squash();
      "prune": test_prune();
      "converge": test_converge();
      "saturate": test_saturate();
      "align": test_align();
      "idle": test_idle();
      default: fail($sformatf("unknown test %s", name));
    endcase
    run_cycles(10);
    $display("ffe_lms: %0d cycles, %0d updates checked against the model", cycle, landings);
    if (errors == 0) $display("TEST ffe_lms_%s PASSED", name);
    else $display("TEST ffe_lms_%s FAILED (%0d errors)", name, errors);
    $finish;
  end

endmodule
