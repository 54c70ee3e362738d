// Amlune-EQ top-level tests

// Waive the file name check: the classes live in the package that names this file
// verilator lint_off DECLFILENAME

// Waive the unused check in this file: tests read whole register words for a field or two,
// and keep the data of reads that the register model has already checked
// verilator lint_off UNUSEDSIGNAL

package amq_tests_pkg;

  import amq_pkg::*;
  import amq_plant_pkg::*;
  import amq_env_pkg::*;
  import amq_model_pkg::*;
  import amq_reg_model_pkg::*;
  import amq_scoreboard_pkg::*;
  import amq_test_lib_pkg::*;

  task automatic run_test(string name, amq_env env);
    case (name)
      "manual_1m_m200": manual(env, "1m", -200.0);
      "manual_1m_0": manual(env, "1m", 0.0);
      "manual_1m_p200": manual(env, "1m", 200.0);
      "manual_10m_m200": manual(env, "10m", -200.0);
      "manual_10m_0": manual(env, "10m", 0.0);
      "manual_10m_p200": manual(env, "10m", 200.0);
      "manual_100m_m200": manual(env, "100m", -200.0);
      "manual_100m_0": manual(env, "100m", 0.0);
      "manual_100m_p200": manual(env, "100m", 200.0);
      "reset_mid_traffic": reset_mid_traffic(env);
      "apb_errors": apb_errors(env);
      "reg_reset": reg_reset(env);
      "header_dpi": header_dpi(env);
      // MSE estimate near the bottom of its range, with no transformer wander
      "mse_floor": manual(env, "1m", 0.0, 0.0, MSE_FLOOR_SYMBOLS);
      default: begin
        bit found;
        run_rule_test(name, env, found);
        if (!found) run_area_test(name, env);
      end
    endcase
  endtask

  // Tests of the reset, register map and scan rules, on any seed
  task automatic run_rule_test(string name, amq_env env, output bit found);
    found = 1;
    case (seedless(name))
      "reset_power_up": reset_power_up(env);
      "reg_map": reg_map(env);
      "scan_pause_blind": scan_pause_blind(env, 1);
      "scan_pause_blind_two": scan_pause_blind(env, 2);
      "scan_pause_blind_held": scan_pause_blind(env, 1, 1);
      "scan_pause_blind_held_two": scan_pause_blind(env, 2, 1);
      "blw_registers": blw_registers(env);
      "blw_retrain_hold": blw_retrain_hold(env);
      "blw_model": blw_model(env, "10m");
      "blw_model_100m": blw_model(env, "100m");
      "scan_pause_track": scan_pause_track(env);
      "mse_large_errors": mse_large_errors(env);
      "mse_sample_saturation": mse_sample_saturation(env);
      default: found = 0;
    endcase
  endtask

  // Tests of the other areas
  task automatic run_area_test(string name, amq_env env);
    bit found;
    amq_tests_startup_pkg::run(name, env, found);
    if (!found) amq_tests_loops_pkg::run(name, env, found);
    if (!found) amq_tests_tone_track_pkg::run(name, env, found);
    if (!found) amq_tests_tone_corner_pkg::run(name, env, found);
    if (!found) amq_tests_tone_pkg::run(name, env, found);
    if (!found) amq_tests_power_pkg::run(name, env, found);
    if (!found) amq_tests_mutant_pkg::run(name, env, found);
    if (!found) env.error($sformatf("unknown test %s", name));
  endtask

  task automatic manual(amq_env env, string length, real ppm, real corner = TRANSFORMER_NOMINAL_HZ,
                        int symbols = CHECK_SYMBOLS);
    amq_monitor monitor = new(env);
    amq_mmse_file solution;
    bit ready;

    env.note($sformatf("manual taps, %s cable, %.0f ppm", length, ppm));
    if (!setup_line(env, length, ppm, corner)) return;
    solution = load_solution(env, length);
    if (solution == null) return;
    env.note($sformatf(
             "MMSE bound %.2f dB at phase %0d, beta %0d",
             solution.eq_mse_db,
             solution.eq_phase,
             solution.beta_q
             ));

    fork
      monitor.run();
    join_none

    // Reset and program the fixed taps
    env.reset(RESET_CYCLES);
    monitor.feeding = 1;
    enter_manual(env, monitor, solution, ready);
    if (!ready) return;

    // Let timing settle, then check
    env.note($sformatf("settling for %0d symbols", SETTLE_SYMBOLS));
    env.wait_cycles(SETTLE_SYMBOLS);
    check_traffic(env, monitor, symbols, ppm, 1);
    monitor.stop_all();
  endtask

  // Reset in mid-traffic with the PI away from zero, then relink
  task automatic reset_mid_traffic(amq_env env);
    localparam real PPM = 200.0;
    localparam int TRAFFIC_SYMBOLS = 20_000;
    amq_monitor monitor = new(env);
    amq_reset_rules rules = new(1);
    amq_mmse_file solution;
    bit ready;
    int code;

    fork
      watch_reset_rules(env, rules);
    join_none

    env.note("reset in mid-traffic, 10m cable, +200 ppm");
    if (!setup_line(env, "10m", PPM)) return;
    solution = load_solution(env, "10m");
    if (solution == null) return;

    fork
      monitor.run();
    join_none

    // Link up and carry traffic until the PI code is far from zero
    env.reset(RESET_CYCLES);
    monitor.feeding = 1;
    enter_manual(env, monitor, solution, ready);
    if (!ready) return;
    env.wait_cycles(SETTLE_SYMBOLS / 2);
    for (int wait_count = 0; wait_count < 200; wait_count++) begin
      code = int'(env.dut.pi_code);
      if (code >= 32 && code <= 96) break;
      env.wait_cycles(256);
    end
    env.note($sformatf("pi_code %0d before reset", env.dut.pi_code));
    check_traffic(env, monitor, TRAFFIC_SYMBOLS, PPM, 0);

    // Reset for the shortest width allowed with traffic running, while the rules watch every PI
    // step of the walk
    monitor.stop_all();
    monitor.model.reset_state();
    code = int'(env.dut.pi_code);
    rules.walked_codes = 0;
    reset_and_read(env, RESET_MIN_CYCLES);
    env.note($sformatf("reset of %0d cycles walked %0d codes from pi_code %0d", RESET_MIN_CYCLES,
                       rules.walked_codes, code));
    if (rules.walked_codes < longint'(code <= PI_CODES / 2 ? code : PI_CODES - code) - 1)
      env.error($sformatf("the reset walked only %0d codes from pi_code %0d", rules.walked_codes,
                          code));

    // Link up again and check traffic
    monitor.feeding = 1;
    enter_manual(env, monitor, solution, ready);
    if (!ready) return;
    env.wait_cycles(SETTLE_SYMBOLS / 2);
    check_traffic(env, monitor, TRAFFIC_SYMBOLS, PPM, 0);
    monitor.stop_all();
    env.note($sformatf("reset rules: %0d faults, %0d codes walked", rules.faults,
                       rules.walked_codes));
    if (rules.faults > 0) env.error($sformatf("reset rules broken: %s", rules.first_fault));
  endtask

  // Follow the reset rules of the model at every edge
  task automatic watch_reset_rules(amq_env env, amq_reset_rules rules);
    port_cycle_t now;
    forever begin
      @(posedge env.dut.clk);
      now.rst_n = env.dut.rst_n;
      now.pga_gain = env.dut.pga_gain;
      now.pi_code = env.dut.pi_code;
      now.dec_valid = env.dut.dec_valid;
      now.lock = env.dut.lock;
      now.irq = env.dut.irq;
      now.tone0_lock = env.dut.tone0_lock;
      now.tone1_lock = env.dut.tone1_lock;
      now.mse = env.dut.mse;
      now.tone0_freq = env.dut.tone0_freq;
      now.tone1_freq = env.dut.tone1_freq;
      now.pready = env.apb.pready;
      now.pslverr = env.apb.pslverr;
      rules.step(env.cycle() - 1, now);
    end
  endtask

  // Drive a write with its setup phase in a given cycle and keep its access phase open
  task automatic access_in_reset(amq_env env, longint setup, int access_cycles,
                                 logic [APB_ADDR_W-1:0] address, logic [31:0] data);
    while (env.cycle() < setup) @(posedge env.dut.clk);
    env.apb.busy = 1'b1;
    env.apb.psel <= 1'b1;
    env.apb.penable <= 1'b0;
    env.apb.paddr <= address;
    env.apb.pwrite <= 1'b1;
    env.apb.pwdata <= data;
    env.apb.pstrb <= 4'hF;
    @(posedge env.dut.clk);
    env.apb.penable <= 1'b1;
    repeat (access_cycles) begin
      @(posedge env.dut.clk);
      if (env.apb.pready !== 1'b0)
        env.error($sformatf("pready %b for a write to 0x%03h in reset", env.apb.pready, address));
    end
    env.apb.psel <= 1'b0;
    env.apb.penable <= 1'b0;
    env.apb.pwrite <= 1'b0;
    env.apb.busy = 1'b0;
    env.note($sformatf("write of 0x%08h to 0x%03h held in reset for %0d cycles", data, address,
                       access_cycles));
  endtask

  // First reset after power-up, with traffic on the line and writes inside it
  task automatic reset_power_up(amq_env env);
    localparam real PPM = 200.0;
    localparam int WALK_MINIMUM = 16;
    amq_reset_rules rules = new(1);
    amq_reg_model regs = new();
    logic [31:0] data;
    logic [31:0] status;
    logic err;
    bit ready;
    int code;

    // Watch the ports from time zero
    fork
      watch_reset_rules(env, rules);
    join_none
    if (!setup_line(env, "10m", PPM)) return;
    env.note($sformatf("power-up reset of %0d cycles, writes in cycles 40 and 118",
                       amq_reset_rules::POWER_UP_EDGES));

    // Hold reset from time zero and try two writes inside it
    fork
      env.reset(amq_reset_rules::POWER_UP_EDGES);
      access_in_reset(env, 40, 6, REG_IRQ_ENABLE, 32'h0000_03FF);
      access_in_reset(env, 118, 8, REG_CTRL, 32'h0000_0000);
    join

    // Read in the first cycle after reset
    env.apb.read(REG_ID, data, err);
    env.note($sformatf("first read after reset: ID 0x%08h, error %0b, setup in cycle %0d, release %0d",
                       data, err, env.apb.setup_cycle, env.dut.reset_release));
    if (env.apb.setup_cycle != env.dut.reset_release)
      env.error("read did not start in the first cycle after reset");
    if (err !== 1'b0 || data !== ID_VALUE) env.error($sformatf("ID read 0x%08h error %0b", data, err));

    // The writes held in reset must not have landed
    read_ok(env, REG_IRQ_ENABLE, data);
    if (data !== 32'h0) env.error($sformatf("IRQ_ENABLE 0x%08h after a write held in reset", data));
    read_ok(env, REG_CTRL, data);
    if (data !== CTRL_RESET_VALUE)
      env.error($sformatf("CTRL 0x%08h after a write held in reset", data));
    read_ok(env, REG_STATUS, status);
    env.note($sformatf("STATUS 0x%04h after reset", status[15:0]));
    if (status[2:0] != ST_IDLE || status[13] !== 1'b1)
      env.error($sformatf("STATUS 0x%04h after reset, IDLE with TAP_WRITE_OK expected", status[15:0]));
    if (!rules.power_up_long_enough())
      env.error($sformatf("first reset lasted %0d cycles", rules.power_up_edges));

    // Every register the sequencer does not drive is at its reset value
    foreach (regs.registers[i]) model_read(env, regs, regs.registers[i].address, 0, data);
    env.note($sformatf("%0d registers read after the power-up reset", regs.registers.size()));
    if (rules.jumped)
      env.note($sformatf("pi_code jumped to 0 once, in cycle %0d", rules.jump_cycle));

    // Bring the timing loop up and move the PI away from zero
    wait_state(env, ST_BLIND, STATE_TIMEOUT, ready);
    if (!ready) return;
    for (int wait_count = 0; wait_count < 200; wait_count++) begin
      code = int'(env.dut.pi_code);
      if (code >= 24 && code <= 104) break;
      env.wait_cycles(256);
    end

    // A later reset must walk the code, with no jump
    env.note($sformatf("power-up reset walked %0d codes from pi_code %0d (-1 unknown)",
                       rules.walked_codes, rules.start_code));
    rules.walked_codes = 0;
    reset_and_read(env, RESET_MIN_CYCLES);
    env.note($sformatf("second reset walked %0d codes", rules.walked_codes));
    if (rules.walked_codes < WALK_MINIMUM)
      env.error($sformatf("the second reset walked only %0d codes", rules.walked_codes));
    env.wait_cycles(512);

    env.note($sformatf("reset rules: %0d faults%s", rules.faults,
                       rules.faults > 0 ? {", first ", rules.first_fault} : ""));
    if (rules.faults > 0) env.error($sformatf("reset rules broken: %s", rules.first_fault));
  endtask

  // Map pattern of a register, distinct for every word address
  function automatic logic [31:0] map_pattern(logic [APB_ADDR_W-1:0] address);
    return 32'h9E37_79B9 * (32'(address) + 32'd4) ^ 32'h00A5_5A00;
  endfunction

  // Aliases, address bits 1:0, byte strobes and neighbours of the newer registers
  task automatic reg_map(amq_env env);
    localparam logic [APB_ADDR_W-1:0] NEWER[3] = '{REG_RFI_CROSS, REG_RFI_CROSS_PLL, REG_BLW_CORNER};
    localparam logic [APB_ADDR_W-1:0] READ_ONLY[2] = '{REG_BLW_GAIN, REG_BLW_TRIM};
    localparam logic [APB_ADDR_W-1:0] NEIGHBOURS[6] = '{
        12'h35C,
        12'h370,
        12'h374,
        12'h39C,
        12'h3AC,
        12'h3FC
    };
    amq_reg_model regs = new();
    amq_reg_info info;
    logic [31:0] data;
    int written = 0;

    // Keep the line silent so that the sequencer stays in IDLE
    env.plant.channel.disconnect();
    env.note("register map, line silent");
    env.reset(RESET_CYCLES);

    // Give every RW register its own pattern, then read the whole map
    foreach (regs.registers[i]) begin
      info = regs.registers[i];
      if (info.access != ACCESS_RW) continue;
      model_write(env, regs, info.address, map_pattern(info.address), 4'hF,
                  regs.tap_write_allowed(int'(ST_IDLE)));
      written++;
    end
    foreach (regs.registers[i]) model_read(env, regs, regs.registers[i].address, 0, data);
    env.note($sformatf("%0d registers written with their own patterns, %0d read back", written,
                       regs.registers.size()));

    // Reach the newer registers with address bits 1:0 set
    foreach (NEWER[i]) begin
      for (int low = 1; low < 4; low++) begin
        model_write(env, regs, NEWER[i] | APB_ADDR_W'(low), map_pattern(NEWER[i] + 12'(low)), 4'hF);
        model_read(env, regs, NEWER[i] | APB_ADDR_W'(3 - low), 0, data);
        model_read(env, regs, NEWER[i], 0, data);
      end
    end
    foreach (READ_ONLY[i]) begin
      model_read(env, regs, READ_ONLY[i] | 12'h2, 1, data);
      model_write(env, regs, READ_ONLY[i] | 12'h1, 32'hFFFF_FFFF, 4'hF);
      model_read(env, regs, READ_ONLY[i], 1, data);
    end
    env.note("address bits 1:0 ignored, BLW_GAIN and BLW_TRIM refuse writes");

    // Write the newer registers byte by byte
    foreach (NEWER[i]) begin
      for (int strobe = 0; strobe < 16; strobe++) begin
        model_write(env, regs, NEWER[i], ~map_pattern(NEWER[i] + 12'(strobe)), 4'(strobe));
        model_read(env, regs, NEWER[i], 0, data);
      end
    end
    env.note("byte strobes of RFI_CROSS, RFI_CROSS_PLL and BLW_CORNER checked");

    // Unmapped words around them
    foreach (NEIGHBOURS[i]) begin
      model_read(env, regs, NEIGHBOURS[i], 0, data);
      model_write(env, regs, NEIGHBOURS[i], 32'hFFFF_FFFF, 4'hF);
    end
    foreach (regs.registers[i]) model_read(env, regs, regs.registers[i].address, 0, data);
    env.note($sformatf("%0d unmapped neighbours refused, map unchanged", $size(NEIGHBOURS)));

    // Every register at its reset value again
    env.reset(RESET_CYCLES);
    regs.reset();
    foreach (regs.registers[i])
      model_read(env, regs, regs.registers[i].address, regs.registers[i].reset_known, data);
    env.note("reset values restored after the map patterns");
  endtask

  // Feed the tone word ports to the scan rules at every edge
  task automatic watch_scan_words(amq_env env, amq_scan_rules rules);
    forever begin
      @(posedge env.dut.clk);
      rules.take_words(env.cycle() - 1, env.dut.tone0_freq, env.dut.tone1_freq);
    end
  endtask

  // Bins handed over, as a list for the log
  function automatic string bin_list(amq_scan_rules rules);
    string text = "";
    foreach (rules.handed_bins[i]) text = {text, $sformatf(" %0d", rules.handed_bins[i])};
    return text == "" ? " none" : text;
  endfunction

  // Scan held while a cell pulls in during BLIND, seen through STATUS and TONE_STATUS
  task automatic scan_pause_blind(amq_env env, int tone_count, bit held_pullin = 0);
    localparam int RUN_CYCLES = 150_000;
    localparam real TONE_HZ[2] = '{9.8e6, 23.5e6};
    amq_scan_rules rules;
    amq_pulse pulse = new();
    logic [31:0] acq_cfg;
    logic [31:0] status;
    logic [31:0] tone_status;
    real amplitude;
    longint start;
    longint next_report;
    longint blind_cycles = 0;

    // Key the tones from link start, each 6 dB under the signal
    if (!setup_line(env, "10m", 0.0)) return;
    if (!pulse.load(env.cable_file("cable_10m"))) begin
      env.error("cable file unreadable");
      return;
    end
    amplitude = $sqrt(received_power(pulse) / 2.0);
    for (int k = 0; k < tone_count; k++) void'(env.plant.add_tone(amplitude, TONE_HZ[k]));
    env.note($sformatf("%0d tones of amplitude %.4f from link start", tone_count, amplitude));
    env.reset(RESET_CYCLES);

    // Keep the link in BLIND, because no MSE is below a handover threshold of 0
    write_ok(env, REG_MSE_HANDOVER, 32'h0);

    // Keep every pull-in to its timeout, longer than a scan, with a detection threshold that
    // no weight reaches
    if (held_pullin) begin
      write_ok(env, REG_RFI_DET_THR, 32'h0000_FFFF);
      env.note("RFI_DET_THR at 0xFFFF: every pull-in runs to its timeout");
    end
    read_ok(env, REG_ACQ_CFG, acq_cfg);
    rules = new(int'(acq_cfg[2:0]));
    fork
      watch_scan_words(env, rules);
    join_none
    env.note($sformatf("scan of %0d symbols, polling STATUS and TONE_STATUS", rules.scan_symbols));

    // Poll the two registers back to back
    start = env.cycle();
    next_report = start + longint'(REPORT_SYMBOLS);
    while (env.cycle() - start < longint'(RUN_CYCLES)) begin
      read_ok(env, REG_STATUS, status);
      read_ok(env, REG_TONE_STATUS, tone_status);
      rules.take(env.apb.done_cycle, status, tone_status);
      if (status[2:0] == ST_BLIND) blind_cycles += 4;
      if (env.cycle() >= next_report) begin
        env.note($sformatf(
                 "STATUS 0x%04h TONE_STATUS 0x%05h words 0x%06h 0x%06h: %0d pull-ins, %0d handovers (%0d checked, shortest gap %0d), %0d faults",
                 status[15:0], tone_status[16:0], env.dut.tone0_freq, env.dut.tone1_freq,
                 rules.pullins, rules.handovers, rules.checked_handovers, rules.shortest_gap,
                 rules.faults));
        next_report += longint'(REPORT_SYMBOLS);
      end
    end

    // Judge, and fail a run that never exercised the rule
    env.note($sformatf(
             "%0d samples, about %0d cycles in BLIND, %0d BLIND samples with a pull-in, %0d pull-ins, %0d handovers, %0d checked, shortest gap %0d cycles",
             rules.samples, blind_cycles, rules.blind_pullin_samples, rules.pullins,
             rules.handovers, rules.checked_handovers, rules.shortest_gap));
    env.note($sformatf("bins handed over:%s", bin_list(rules)));
    if (rules.faults > 0)
      env.error($sformatf("%0d scan rule faults, first %s", rules.faults, rules.first_fault));
    if (rules.blind_pullin_samples == 0 || rules.checked_handovers == 0)
      env.error("no pull-in in BLIND or no checked handover: the rule was not exercised");
  endtask

  // BLW gain, trim and gear as the registers show them through a link start and a restart
  task automatic blw_registers(amq_env env);
    localparam int LINK_TIMEOUT = 100_000;
    localparam int HOLD_SYMBOLS = 20_000;
    localparam int STATUS_BLW_FAST = 12;
    localparam logic [31:0] GAIN_RESET = 32'h0000_1000;
    localparam int GAIN_STEP_LSB = 64;
    localparam int TRIM_STEP_LSB = 256;
    logic [31:0] status;
    logic [31:0] gain;
    logic [31:0] trim;
    logic [31:0] held_gain;
    logic [31:0] held_trim;
    longint start;
    int state;
    bit trained;
    int gear_faults;
    int gain_faults;
    bit ready;

    if (!setup_line(env, "10m", 0.0)) return;
    env.reset(RESET_CYCLES);

    // Start from the reset values of g and t
    read_ok(env, REG_BLW_GAIN, gain);
    read_ok(env, REG_BLW_TRIM, trim);
    env.note($sformatf("after reset: BLW_GAIN 0x%04h BLW_TRIM 0x%04h", gain, trim));
    if (gain !== GAIN_RESET || trim !== 32'h0)
      env.error($sformatf("BLW_GAIN 0x%08h BLW_TRIM 0x%08h after reset", gain, trim));

    // Follow the link to TRACK: g holds at 0.5 before TRAIN, and the fast gear runs in BLIND
    // and TRAIN only. The gain is read ahead of STATUS, so a state seen before TRAIN covers it.
    trained = 0;
    gear_faults = 0;
    gain_faults = 0;
    start = env.cycle();
    state = int'(ST_IDLE);
    while (env.cycle() - start < longint'(LINK_TIMEOUT) && state != int'(ST_TRACK)) begin
      read_ok(env, REG_BLW_GAIN, gain);
      read_ok(env, REG_STATUS, status);
      state = int'(status[2:0]);
      if (state == int'(ST_TRAIN) || state == int'(ST_TRACK)) trained = 1;
      if (!trained && gain !== GAIN_RESET) begin
        if (gain_faults == 0)
          env.error($sformatf("BLW_GAIN 0x%04h before TRAIN, in state %0d", gain, state));
        gain_faults++;
      end
      if ((state == int'(ST_BLIND) || state == int'(ST_TRAIN)) != status[STATUS_BLW_FAST] &&
          state inside {int'(ST_BLIND), int'(ST_TRAIN), int'(ST_TRACK)}) begin
        if (gear_faults == 0)
          env.error($sformatf("STATUS 0x%04h: BLW_FAST %0b in state %0d", status[15:0],
                              status[STATUS_BLW_FAST], state));
        gear_faults++;
      end
      env.wait_cycles(16);
    end
    env.note($sformatf("state %0d after %0d cycles, BLW_GAIN 0x%04h (g %.3f), pga_gain %0d",
                       state, env.cycle() - start, gain, real'($signed(gain[15:0])) / 8192.0,
                       env.dut.pga_gain));
    if (state != int'(ST_TRACK)) begin
      env.error("no TRACK within the link timeout");
      return;
    end
    read_ok(env, REG_STATUS, status);
    if (status[STATUS_BLW_FAST] !== 1'b0)
      env.error($sformatf("STATUS 0x%04h: fast gear in TRACK", status[15:0]));

    // Clear BLW_EN in TRACK: g and t hold
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE & ~CTRL_BLW_EN);
    env.wait_cycles(16);
    read_ok(env, REG_BLW_GAIN, held_gain);
    read_ok(env, REG_BLW_TRIM, held_trim);
    env.wait_cycles(HOLD_SYMBOLS);
    read_ok(env, REG_BLW_GAIN, gain);
    read_ok(env, REG_BLW_TRIM, trim);
    env.note($sformatf("BLW_EN cleared for %0d symbols: gain 0x%04h to 0x%04h, trim 0x%04h to 0x%04h",
                       HOLD_SYMBOLS, held_gain, gain, held_trim, trim));
    if (gain !== held_gain || trim !== held_trim)
      env.error("BLW gain or trim moved with BLW_EN cleared");

    // Restart: g and t return to 0.5 and 0. A read set up in the cycle after
    // the restart write still returns the old values, so wait one cycle.
    write_ok(env, REG_CTRL, (CTRL_RESET_VALUE & ~CTRL_BLW_EN) | CTRL_RESTART);
    env.wait_cycles(1);
    read_ok(env, REG_BLW_GAIN, gain);
    read_ok(env, REG_BLW_TRIM, trim);
    read_ok(env, REG_STATUS, status);
    env.note($sformatf("after a restart: BLW_GAIN 0x%04h BLW_TRIM 0x%04h STATUS 0x%04h", gain, trim,
                       status[15:0]));
    if (gain !== GAIN_RESET || trim !== 32'h0)
      env.error($sformatf("BLW_GAIN 0x%08h BLW_TRIM 0x%08h after a restart", gain, trim));

    // Relink and restart with the estimator on. One write still in flight may land after the
    // restart, so allow one largest gain step (4 |e| below A) and one largest trim step.
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE);
    wait_state(env, ST_TRACK, LINK_TIMEOUT, ready);
    if (!ready) return;
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE | CTRL_RESTART);
    env.wait_cycles(8);
    read_ok(env, REG_BLW_GAIN, gain);
    read_ok(env, REG_BLW_TRIM, trim);
    env.note($sformatf("after a restart with BLW_EN set: BLW_GAIN 0x%04h BLW_TRIM 0x%04h", gain,
                       trim));
    if (magnitude(real'($signed(gain[15:0]) - $signed(GAIN_RESET[15:0]))) > real'(GAIN_STEP_LSB) ||
        magnitude(real'($signed(trim[15:0]))) > real'(TRIM_STEP_LSB))
      env.error($sformatf("BLW_GAIN 0x%04h BLW_TRIM 0x%04h after a restart with BLW_EN set", gain,
                          trim));
    env.note($sformatf("%0d gear faults, %0d gain faults before TRAIN", gear_faults, gain_faults));
  endtask

  // Scan held for the first RFI_FREEZE symbols of each pull-in in TRACK
  task automatic scan_pause_track(amq_env env);
    localparam int LINK_TIMEOUT = 100_000;
    localparam int RUN_CYCLES = 120_000;
    localparam real TONE_HZ[2] = '{9.8e6, 23.5e6};
    amq_scan_rules rules;
    amq_pulse pulse = new();
    logic [31:0] acq_cfg;
    logic [31:0] freeze;
    logic [31:0] status;
    logic [31:0] tone_status;
    real amplitude;
    real keyed_ns;
    longint start;
    longint next_report;
    bit ready;

    if (!setup_line(env, "10m", 0.0)) return;
    if (!pulse.load(env.cable_file("cable_10m"))) begin
      env.error("cable file unreadable");
      return;
    end
    amplitude = $sqrt(received_power(pulse) / 2.0);
    env.reset(RESET_CYCLES);
    wait_state(env, ST_TRACK, LINK_TIMEOUT, ready);
    if (!ready) return;

    // Keep every pull-in to its timeout, then key two tones
    write_ok(env, REG_RFI_DET_THR, 32'h0000_FFFF);
    read_ok(env, REG_ACQ_CFG, acq_cfg);
    read_ok(env, REG_RFI_FREEZE, freeze);
    rules = new(int'(acq_cfg[2:0]), int'(freeze[19:0]));
    fork
      watch_scan_words(env, rules);
    join_none
    keyed_ns = env.plant.sample_time(env.cycle() - 1);
    foreach (TONE_HZ[k]) void'(env.plant.add_tone(amplitude, TONE_HZ[k], 0.0, keyed_ns));
    env.note($sformatf("two tones of amplitude %.4f keyed in TRACK, scan %0d and freeze %0d symbols",
                       amplitude, rules.scan_symbols, rules.freeze_symbols));

    // Poll the two registers back to back
    start = env.cycle();
    next_report = start + longint'(REPORT_SYMBOLS);
    while (env.cycle() - start < longint'(RUN_CYCLES)) begin
      read_ok(env, REG_STATUS, status);
      read_ok(env, REG_TONE_STATUS, tone_status);
      rules.take(env.apb.done_cycle, status, tone_status);
      if (env.cycle() >= next_report) begin
        env.note($sformatf(
                 "STATUS 0x%04h TONE_STATUS 0x%05h: %0d pull-ins, %0d handovers (%0d checked, %0d in TRAIN or TRACK, shortest gap %0d), %0d faults",
                 status[15:0], tone_status[16:0], rules.pullins, rules.handovers,
                 rules.checked_handovers, rules.checked_tracking, rules.shortest_gap,
                 rules.faults));
        next_report += longint'(REPORT_SYMBOLS);
      end
    end

    env.note($sformatf("bins handed over:%s", bin_list(rules)));
    if (rules.faults > 0)
      env.error($sformatf("%0d scan rule faults, first %s", rules.faults, rules.first_fault));
    if (rules.checked_tracking == 0)
      env.error("no checked handover in TRAIN or TRACK: the rule was not exercised");
  endtask

  // BLW gain held through the BLIND that follows a retrain
  task automatic blw_retrain_hold(amq_env env);
    localparam int LINK_TIMEOUT = 100_000;
    localparam int HOLD_SYMBOLS = 40_000;
    localparam int FLUSH_CYCLES = 8;
    localparam int STATUS_BLW_FAST = 12;
    logic [31:0] status;
    logic [31:0] gain;
    logic [31:0] entry_gain;
    logic [31:0] trim;
    logic [31:0] entry_trim;
    longint start;
    int samples;
    int moves;
    int gear_faults;
    bit ready;

    if (!setup_line(env, "10m", 0.0)) return;
    env.reset(RESET_CYCLES);
    wait_state(env, ST_TRACK, LINK_TIMEOUT, ready);
    if (!ready) return;

    // Retrain at once and stay in BLIND
    write_ok(env, REG_MSE_HANDOVER, 32'h0);
    write_ok(env, REG_ALARM_DWELL, 32'd16);
    write_ok(env, REG_MSE_ALARM, 32'h0);
    wait_state(env, ST_BLIND, 1_000, ready);
    if (!ready) return;

    // Let updates from TRACK still in flight land, then take g at entry
    env.wait_cycles(FLUSH_CYCLES);
    read_ok(env, REG_BLW_GAIN, entry_gain);
    read_ok(env, REG_BLW_TRIM, entry_trim);
    env.note($sformatf("BLIND after a retrain: BLW_GAIN 0x%04h BLW_TRIM 0x%04h", entry_gain,
                       entry_trim));

    // Poll g and the gear through BLIND: the gain step is 0 there
    samples = 0;
    moves = 0;
    gear_faults = 0;
    start = env.cycle();
    while (env.cycle() - start < longint'(HOLD_SYMBOLS)) begin
      read_ok(env, REG_BLW_GAIN, gain);
      read_ok(env, REG_STATUS, status);
      if (status[2:0] != ST_BLIND) break;
      samples++;
      if (gain !== entry_gain) begin
        if (moves == 0)
          env.error($sformatf("BLW_GAIN 0x%04h in BLIND, 0x%04h at entry", gain, entry_gain));
        moves++;
      end
      if (status[STATUS_BLW_FAST] !== 1'b1) begin
        if (gear_faults == 0)
          env.error($sformatf("STATUS 0x%04h: no fast gear in BLIND", status[15:0]));
        gear_faults++;
      end
      env.wait_cycles(60);
    end
    read_ok(env, REG_BLW_TRIM, trim);
    env.note($sformatf(
             "%0d samples in BLIND over %0d cycles: %0d with another gain, %0d without the fast gear, BLW_TRIM 0x%04h to 0x%04h",
             samples, env.cycle() - start, moves, gear_faults, entry_trim, trim));
    if (samples < HOLD_SYMBOLS / 128) env.error("BLIND ended before the hold was measured");
  endtask

  // BLW_GAIN and BLW_TRIM against the model's g and t held in the setup phase of each read
  task automatic blw_reads(amq_env env, amq_blw_model model, ref int read_faults);
    logic [31:0] gain;
    logic [31:0] trim;
    longint gain_setup;
    longint expected_gain;
    longint expected_trim;
    read_ok(env, REG_BLW_GAIN, gain);
    gain_setup = env.apb.setup_cycle;
    read_ok(env, REG_BLW_TRIM, trim);
    expected_gain = model.gain_at(gain_setup) >>> (BLW_GAIN_W - BLW_READ_W);
    expected_trim = model.trim_at(env.apb.setup_cycle) >>> (BLW_TRIM_W - BLW_READ_W);
    if (gain[31:0] !== {16'h0, 16'(expected_gain)} || trim[31:0] !== {16'h0, 16'(expected_trim)})
    begin
      if (read_faults == 0)
        env.error($sformatf(
                  "BLW_GAIN 0x%04h BLW_TRIM 0x%04h, model 0x%04h 0x%04h at the setup phases",
                  gain[15:0],
                  trim[15:0],
                  16'(expected_gain),
                  16'(expected_trim)
                  ));
      read_faults++;
    end
  endtask

  // Read the BLW registers and STATUS back to back for a number of symbols or until a state
  task automatic blw_follow(amq_env env, amq_blw_model model, int symbols, int until_state,
                            bit enabled, ref int read_faults, output int state);
    localparam int STATUS_BLW_FAST = 12;
    logic [31:0] status;
    longint start = env.cycle();
    bit fast;
    state = -1;
    while (env.cycle() - start < longint'(symbols)) begin
      blw_reads(env, model, read_faults);
      read_ok(env, REG_STATUS, status);
      state = int'(status[2:0]);
      fast = enabled && (state == int'(ST_BLIND) || state == int'(ST_TRAIN));
      if (status[STATUS_BLW_FAST] !== fast) begin
        if (read_faults == 0)
          env.error($sformatf("STATUS 0x%04h: BLW_FAST %0b in state %0d", status[15:0],
                              status[STATUS_BLW_FAST], state));
        read_faults++;
      end
      if (state == until_state) return;
      env.wait_cycles(3);
    end
  endtask

  // BLW estimator against the reference model, cycle by cycle
  //
  // The bound probe checks s, g, t, the mean level error, b and the saturation flag in every
  // cycle, while the test reads BLW_GAIN, BLW_TRIM and STATUS back to back through a link start,
  // unusual step shifts and corners, BLW_EN and FREEZE toggled in TRACK, a retrain with updates
  // in flight, clipped writes and estimates, and restarts.
  task automatic blw_model(amq_env env, string length);
    localparam int LINK_TIMEOUT = LOCK_TARGET;
    localparam int PHASE_SYMBOLS = 4_096;
    localparam int SATURATE_SYMBOLS = 2_048;
    localparam int UNTIL_NONE = -1;
    localparam logic [31:0] MU_BLW_RESET = 32'h000A_0808;
    localparam logic [31:0] BLW_CORNER_RESET = 32'h0000_0A08;
    localparam logic [31:0] SHIFTS[4] = '{32'h000A_1A08, 32'h001F_1F08, 32'h000A_1B1B, 32'h0000_0808};
    localparam logic [31:0] CORNERS[3] = '{32'h0000_0907, 32'h0000_0000, 32'h0000_0100};
    amq_blw_model model = new();
    logic [31:0] data;
    longint clipped_before;
    int read_faults = 0;
    int state;

    if (!setup_line(env, length, 0.0)) return;
    blw_start(env, model);
    env.reset(RESET_CYCLES);

    // Link start through BLIND and TRAIN
    env.note($sformatf("BLW model, %s cable: link start", length));
    blw_follow(env, model, LINK_TIMEOUT, int'(ST_TRACK), 1, read_faults, state);
    if (state != int'(ST_TRACK)) begin
      env.error("no TRACK within the startup target");
      return;
    end
    blw_follow(env, model, PHASE_SYMBOLS, UNTIL_NONE, 1, read_faults, state);

    // Gain shifts from 26 up, where the gain step is not rounded, and the largest trim shift
    foreach (SHIFTS[i]) begin
      env.note($sformatf("MU_BLW 0x%08h in state %0d", SHIFTS[i], state));
      write_ok(env, REG_MU_BLW, SHIFTS[i]);
      blw_follow(env, model, PHASE_SYMBOLS, UNTIL_NONE, 1, read_faults, state);
    end
    write_ok(env, REG_MU_BLW, MU_BLW_RESET);

    // Other corners, one with both terms dropped and one with the first dropped
    foreach (CORNERS[i]) begin
      env.note($sformatf("BLW_CORNER 0x%08h in state %0d", CORNERS[i], state));
      write_ok(env, REG_BLW_CORNER, CORNERS[i]);
      blw_follow(env, model, PHASE_SYMBOLS, UNTIL_NONE, 1, read_faults, state);
    end
    write_ok(env, REG_BLW_CORNER, BLW_CORNER_RESET);

    // BLW_EN cleared and set again, and FREEZE, which leaves the estimator running
    env.note($sformatf("BLW_EN cleared, then FREEZE set, in state %0d", state));
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE & ~CTRL_BLW_EN);
    blw_follow(env, model, PHASE_SYMBOLS, UNTIL_NONE, 0, read_faults, state);
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE);
    blw_follow(env, model, PHASE_SYMBOLS, UNTIL_NONE, 1, read_faults, state);
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE);

    // Retrain at once, with the updates of the last TRACK symbols in flight into BLIND
    env.note($sformatf("retrain from state %0d", state));
    write_ok(env, REG_ALARM_DWELL, 32'd16);
    write_ok(env, REG_MSE_ALARM, 32'h0);
    blw_follow(env, model, PHASE_SYMBOLS, int'(ST_BLIND), 1, read_faults, state);
    write_ok(env, REG_MSE_ALARM, 32'(CFG_RESET.mse_alarm));
    write_ok(env, REG_ALARM_DWELL, 32'(CFG_RESET.alarm_dwell));
    blw_follow(env, model, LINK_TIMEOUT, int'(ST_TRACK), 1, read_faults, state);
    if (state != int'(ST_TRACK)) begin
      env.error("no TRACK after the retrain");
      return;
    end

    // Clip the gain, the trim and the estimate with every step shift at 0
    write_ok(env, REG_SAT_FLAGS, 32'hFFFF_FFFF);
    read_ok(env, REG_SAT_FLAGS, data);
    if (data[SAT_BLW] !== 1'b0)
      env.error($sformatf("SAT_FLAGS 0x%03h before any clip of the BLW estimator", data));
    clipped_before = model.clipped_writes + model.clipped_estimates;
    env.note($sformatf("every BLW step shift at 0 in state %0d, then a long run of each level",
                       state));
    write_ok(env, REG_MU_BLW, 32'h0);
    blw_follow(env, model, SATURATE_SYMBOLS, UNTIL_NONE, 1, read_faults, state);
    for (int level = -1; level <= 1; level += 2) begin
      env.plant.tx.inject_run(env.plant.tx.symbols_sent() + 16, LONGEST_RUN, level);
      blw_follow(env, model, 2 * LONGEST_RUN, UNTIL_NONE, 1, read_faults, state);
    end
    write_ok(env, REG_MU_BLW, MU_BLW_RESET);
    read_ok(env, REG_SAT_FLAGS, data);
    env.note($sformatf("SAT_FLAGS 0x%03h after %0d clipped writes and %0d clipped estimates",
                       data, model.clipped_writes, model.clipped_estimates));
    if (data[SAT_BLW] !== (model.clipped_writes + model.clipped_estimates > clipped_before))
      env.error($sformatf("SAT_FLAGS bit %0d is %0b", SAT_BLW, data[SAT_BLW]));

    // Restart, with reads set up in the first cycles after the write
    env.note($sformatf("restart in state %0d", state));
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE | CTRL_RESTART);
    blw_follow(env, model, PHASE_SYMBOLS, UNTIL_NONE, 1, read_faults, state);
    blw_follow(env, model, LINK_TIMEOUT, int'(ST_TRACK), 1, read_faults, state);
    if (state != int'(ST_TRACK)) env.error("no TRACK after the restart");

    // A restart in TRACK with the estimator updating on every strobe
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE | CTRL_RESTART);
    blw_follow(env, model, PHASE_SYMBOLS, UNTIL_NONE, 1, read_faults, state);

    blw_start(env, null);
    env.note($sformatf(
             "BLW model: %0d cycles compared, %0d writes (%0d clipped), %0d clipped estimates, %0d re-initializations, %0d faults, %0d read faults",
             model.compared, model.writes, model.clipped_writes, model.clipped_estimates,
             model.reinits, model.faults, read_faults));
    if (model.faults > 0) env.error($sformatf("BLW model: %s", model.first_fault));
    if (model.clipped_writes == 0 || model.reinits < 2)
      env.error("the run did not clip a write and restart twice");
  endtask

  // Access against the register model, errors and read data
  task automatic reg_reset(amq_env env);
    localparam int ROUND_TRIPS = 300;
    localparam int unsigned TRAFFIC_STREAM = 16;
    amq_rng rng = new(derive_seed(env.plant.plant_seed(), TRAFFIC_STREAM));
    amq_reg_model regs = new();
    amq_reg_info info;
    logic [31:0] data;
    logic [31:0] written;
    logic [3:0] strobe;
    logic [31:0] traffic_sum = '0;
    int trips_written = 0;
    int pick;

    // Keep the line silent so that the sequencer stays in IDLE
    env.plant.channel.disconnect();
    env.note("reset, line silent");
    env.reset(RESET_CYCLES);

    // Read every register at its reset value
    foreach (regs.registers[i])
      model_read(env, regs, regs.registers[i].address, regs.registers[i].reset_known, data);
    env.note($sformatf("%0d registers read at reset", regs.registers.size()));

    // Write each register once to show its access type
    foreach (regs.registers[i]) begin
      info = regs.registers[i];
      written = (info.access == ACCESS_W1C) ? 32'h0 : ~info.mirror;
      if (info.address == REG_SHADOW_CTRL) written = 32'h1;
      model_write(env, regs, info.address, written, 4'hF);
      model_read(env, regs, info.address, 0, data);
    end
    env.note("access types checked");

    // Round trips with random data and strobes on RW registers, drawn from the plant seed so
    // that every simulator sends the same traffic
    for (int trip = 0; trip < ROUND_TRIPS; trip++) begin
      pick = rng.range(0, regs.registers.size() - 1);
      info = regs.registers[pick];
      if (info.access != ACCESS_RW) continue;
      written = 32'(rng.next64());
      strobe  = 4'(rng.next64());
      model_write(env, regs, info.address, written, strobe, regs.tap_write_allowed(int'(ST_IDLE)));
      model_read(env, regs, info.address, 0, data);
      traffic_sum = {traffic_sum[30:0], traffic_sum[31]} ^ written ^ 32'(info.address) ^
          32'(strobe);
      trips_written++;
    end
    env.note($sformatf(
             "%0d random round trips, %0d writes, traffic checksum 0x%08h",
             ROUND_TRIPS,
             trips_written,
             traffic_sum
             ));

    // Every register after a second reset
    env.reset(RESET_CYCLES);
    regs.reset();
    foreach (regs.registers[i])
      model_read(env, regs, regs.registers[i].address, regs.registers[i].reset_known, data);
    env.note("reset values restored after writes");
  endtask

  // Error responses, byte strobes and write-1-to-clear
  task automatic apb_errors(amq_env env);
    localparam logic [APB_ADDR_W-1:0] UNMAPPED[14] = '{
        12'h008,
        12'h00C,
        12'h044,
        12'h07C,
        12'h09C,
        12'h0BC,
        12'h128,
        12'h1FC,
        12'h22C,
        12'h2A8,
        12'h2DC,
        12'h2E8,
        12'h804,
        12'hFFC
    };
    localparam int unsigned STROBE_STREAM = 17;
    amq_reg_model regs = new();
    amq_reg_info info;
    logic [31:0] data;
    logic [31:0] original;
    logic [31:0] status;
    bit ready;
    amq_rng rng = new(derive_seed(env.plant.plant_seed(), STROBE_STREAM));

    if (!setup_line(env, "10m", 0.0)) return;
    env.reset(RESET_CYCLES);

    // Hold the sequencer in IDLE while the map is probed
    model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE & ~32'h1, 4'hF);

    // Unmapped addresses
    foreach (UNMAPPED[i]) begin
      model_read(env, regs, UNMAPPED[i], 0, data);
      model_write(env, regs, UNMAPPED[i], 32'hFFFF_FFFF, 4'hF);
    end
    model_read(env, regs, REG_CTRL, 0, data);
    env.note($sformatf("%0d unmapped addresses refused", $size(UNMAPPED)));

    // Writes to read-only registers change nothing
    foreach (regs.registers[i]) begin
      info = regs.registers[i];
      if (info.access != ACCESS_RO) continue;
      read_ok(env, info.address, original);
      regs.observe(info.address, original);
      model_write(env, regs, info.address, ~original, 4'hF);
      model_read(env, regs, info.address, 0, data);
      if (info.address != REG_STATUS && info.address != REG_MSE && data !== original)
        env.error($sformatf(
                  "%s changed from 0x%08h to 0x%08h on a refused write", info.name, original, data
                  ));
    end
    env.note("read-only registers refused writes");

    // Byte strobes on a RW register
    for (int strobe = 0; strobe < 16; strobe++) begin
      model_write(env, regs, REG_TR_GAIN, 32'(rng.next64()), 4'(strobe));
      model_read(env, regs, REG_TR_GAIN, 0, data);
    end
    model_write(env, regs, REG_TR_GAIN, regs.lookup(REG_TR_GAIN).reset_value, 4'hF);
    env.note("byte strobes checked");

    // Tap writes past the last index
    for (int index = TAP_BETA + 1; index < 32; index++)
      model_write(env, regs, REG_TAP_WRITE, tap_word(index, 'h155), 4'hF, regs.tap_write_allowed(
                  int'(ST_IDLE)));
    model_write(env, regs, REG_TAP_WRITE, tap_word(TAP_BETA, 'h100), 4'hF, regs.tap_write_allowed(
                int'(ST_IDLE)));
    model_read(env, regs, REG_TAP_WRITE, 0, data);

    // Strobe the tap write by bytes: the index byte carries the action
    model_write(env, regs, REG_TAP_WRITE, tap_word(9, 'h0ABC), 4'b0011);
    model_read(env, regs, REG_TAP_WRITE, 0, data);
    model_write(env, regs, REG_TAP_WRITE, tap_word(9, 'h0ABC), 4'b0100);
    model_read(env, regs, REG_TAP_WRITE, 0, data);
    model_write(env, regs, REG_TAP_WRITE, tap_word(2, 'h1234), 4'b0101);
    model_read(env, regs, REG_TAP_WRITE, 0, data);
    env.note("tap write indices and strobes checked");

    // Raise AGC_LIMIT: an unreachable target without a clip limit drives the gain to its top code
    write_ok(env, REG_IRQ_ENABLE, 32'h3FF);
    void'(regs.predict_write(REG_IRQ_ENABLE, 32'h3FF, 4'hF));
    write_ok(env, REG_AGC_WINDOW, 32'h44);
    write_ok(env, REG_AGC_CLIP, 32'hFF);
    write_ok(env, REG_AGC_TARGET, 32'hFF);
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE | CTRL_MANUAL);
    for (int poll = 0; poll < 100; poll++) begin
      read_ok(env, REG_IRQ_STATUS, status);
      if (status[IRQ_AGC_LIMIT]) break;
      env.wait_cycles(STATE_POLL);
    end
    env.note($sformatf("IRQ_STATUS 0x%03h, pga_gain %0d", status, env.dut.pga_gain));
    if (!status[IRQ_AGC_LIMIT]) env.error("AGC_LIMIT not raised with an unreachable target");

    // Return the target and reach MANUAL
    write_ok(env, REG_AGC_TARGET, 32'h20);
    write_ok(env, REG_AGC_CLIP, 32'h04);
    wait_state(env, ST_MANUAL, STATE_TIMEOUT, ready);

    // Saturate the FFE output with full-scale taps, then remove them
    for (int k = 0; k < FFE_TAPS; k++)
      model_write(env, regs, REG_TAP_WRITE, tap_word(k, 'h1FFF), 4'hF);
    env.wait_cycles(64);
    for (int k = 0; k < FFE_TAPS; k++) model_write(env, regs, REG_TAP_WRITE, tap_word(k, 0), 4'hF);
    read_ok(env, REG_SAT_FLAGS, data);
    env.note($sformatf("SAT_FLAGS 0x%03h after full-scale taps", data));
    if (!data[SAT_FFE_OUT]) env.error("FFE output saturation not flagged");

    // Pull the cable to raise SIGNAL_LOST and rest in IDLE
    env.plant.channel.disconnect();
    wait_state(env, ST_IDLE, STATE_TIMEOUT, ready);
    env.wait_cycles(256);
    read_ok(env, REG_IRQ_STATUS, status);
    env.note($sformatf("IRQ_STATUS 0x%03h after the cable pull, irq %0b", status, env.dut.irq));
    if (!status[IRQ_SIGNAL_LOST]) env.error("SIGNAL_LOST not raised");
    if (!status[IRQ_SATURATION]) env.error("SATURATION not raised");
    if (env.dut.irq !== 1'b1) env.error("irq low with enabled status bits set");

    // Clear by bytes and check each step against the model
    check_w1c(env, regs, REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h0);
    check_w1c(env, regs, REG_IRQ_STATUS, 32'h0000_0000, 4'hF);
    check_w1c(env, regs, REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h2);
    check_w1c(env, regs, REG_IRQ_STATUS, 32'h0000_0004, 4'h1);
    check_w1c(env, regs, REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hD);
    check_w1c(env, regs, REG_SAT_FLAGS, 32'hFFFF_FFFF, 4'h2);
    check_w1c(env, regs, REG_SAT_FLAGS, 32'hFFFF_FFFF, 4'h1);
    env.wait_cycles(2);
    if (env.dut.irq !== 1'b0) env.error("irq high after every status bit was cleared");
    env.note("write-1-to-clear checked");

    // Reconnect and let the equalizer adapt
    write_ok(env, REG_AGC_WINDOW, 32'h48);
    write_ok(env, REG_CTRL, CTRL_RESET_VALUE);
    void'(regs.predict_write(REG_CTRL, CTRL_RESET_VALUE, 4'hF));
    env.plant.channel.connect();
    wait_state(env, ST_BLIND, STATE_TIMEOUT, ready);
    if (!ready) return;

    // Refuse tap writes while adapting, accept them under freeze
    read_ok(env, REG_STATUS, status);
    if (status[13] !== 1'b0 || !(status[2:0] inside {ST_BLIND, ST_TRAIN}))
      env.error($sformatf("STATUS 0x%04h while adapting", status[15:0]));
    model_write(env, regs, REG_TAP_WRITE, tap_word(5, 'h040), 4'hF, regs.tap_write_allowed(
                int'(status[2:0])));
    model_read(env, regs, REG_TAP_WRITE, 0, data);
    model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE, 4'hF);
    read_ok(env, REG_STATUS, status);
    if (status[13] !== 1'b1) env.error($sformatf("STATUS 0x%04h under freeze", status[15:0]));
    model_write(env, regs, REG_TAP_WRITE, tap_word(5, 'h040), 4'hF, regs.tap_write_allowed(
                int'(status[2:0])));
    model_read(env, regs, REG_TAP_WRITE, 0, data);
    env.note($sformatf("tap writes in state %0d checked", status[2:0]));
  endtask

  // Clear a W1C register in the strobed bytes, with the line quiet
  import "DPI-C" function int amq_header_count();
  import "DPI-C" function string amq_header_name(int entry);
  import "DPI-C" function int unsigned amq_header_address(int entry);
  import "DPI-C" function int unsigned amq_header_fields(int entry);
  import "DPI-C" function int amq_header_has_reset(int entry);
  import "DPI-C" function int unsigned amq_header_reset(int entry);

  task automatic header_dpi(amq_env env);
    amq_reg_model regs = new();
    amq_reg_info info;
    int count = amq_header_count();
    int matched = 0;
    bit seen[int];
    logic [31:0] fields;
    logic [31:0] reset_value;

    env.note($sformatf("%0d registers in the header", count));
    for (int entry = 0; entry < count; entry++) begin
      string name = amq_header_name(entry);
      logic [APB_ADDR_W-1:0] address = APB_ADDR_W'(amq_header_address(entry));
      info = regs.lookup(address);
      if (info == null) begin
        env.error($sformatf("header %s at 0x%03h is not in the map", name, address));
        continue;
      end
      seen[int'(address)] = 1;
      if (info.name != name)
        env.error($sformatf("header %s at 0x%03h, map has %s", name, address, info.name));
      fields = amq_header_fields(entry);
      reset_value = amq_header_reset(entry);
      if (fields != (info.field_mask | info.action_mask))
        env.error($sformatf(
                  "%s fields 0x%08h in the header, 0x%08h in the map",
                  name,
                  fields,
                  info.field_mask | info.action_mask
                  ));
      if (amq_header_has_reset(entry) != 0 && reset_value != info.reset_value)
        env.error(
            $sformatf(
            "%s reset 0x%08h in the header, 0x%08h in the map", name, reset_value, info.reset_value
            ));
      matched++;
    end
    foreach (regs.registers[i])
      if (!seen.exists(int'(regs.registers[i].address)))
        env.error($sformatf("%s is missing from the header", regs.registers[i].name));
    env.note($sformatf("%0d header registers compared", matched));
  endtask

  localparam int LEVEL_MSE_TEST = 256;

  // MLT-3 levels as ADC codes, with some outer symbols at twice their amplitude
  class mse_pattern extends code_source;
    amq_rng rng;
    int outer_code;
    real large_share;
    int state;

    function new(longint unsigned seed, int outer, real share);
      rng = new(seed);
      outer_code = outer;
      large_share = share;
      state = 0;
    endfunction

    virtual function int next(longint at_cycle);
      int level;
      if (rng.uniform() <= 0.5) state = (state + 1) % 4;
      level = (state == 1) ? 1 : (state == 3) ? -1 : 0;
      if (level == 0) return 0;
      return level * outer_code * ((rng.uniform() <= large_share) ? 2 : 1);
    endfunction
  endclass

  // Leaky averages of e^2/A^2 beside the MSE port, and their window means
  //
  // One average takes the slicer values of the broadcast, the other the values sent, which
  // the fixed taps pass to the slicer as y = 8c for ADC code c.
  class mse_reference;
    localparam int SLICER_GAIN = 8;
    localparam int SLICER_SLACK = 2;

    amq_env env;
    int shift;
    bit on;
    real slicer_average;
    real sent_average;
    real port_sum;
    real slicer_sum;
    real sent_sum;
    longint count;
    longint used;
    longint skipped;
    longint input_faults;
    longint error_faults;
    longint level_faults;
    int worst_input;

    function new(amq_env test_env);
      env = test_env;
      on = 0;
      used = 0;
      skipped = 0;
      input_faults = 0;
      error_faults = 0;
      level_faults = 0;
      worst_input = 0;
    endfunction

    // Start both averages at the port value with a new time constant
    function void restart(int time_shift);
      shift = time_shift;
      slicer_average = real'(env.dut.mse) / (2.0 ** MSE_FRAC);
      sent_average = slicer_average;
      clear();
      on = 1;
    endfunction

    function void clear();
      port_sum = 0.0;
      slicer_sum = 0.0;
      sent_sum = 0.0;
      count = 0;
    endfunction

    task run();
      forever begin
        @(posedge env.dut.clk);
        if (on) step(env.cycle() - 1);
      end
    endtask

    // Slicer error of an input for a level, by the slicer rule
    local function int slicer_error(int y, int level);
      int half = level / 2;
      int decision = (y > half) ? 1 : (y < -half) ? -1 : 0;
      return y - level * decision;
    endfunction

    local function void step(longint cycle);
      int y = amq_tests_tone_pkg::probe_slicer_in;
      int level = amq_tests_tone_pkg::probe_level;
      int sent = SLICER_GAIN * env.plant.sample_code(cycle - longint'(BCAST_LAT));
      int error;
      real gain = 2.0 ** (-shift);

      port_sum += real'(env.dut.mse) / (2.0 ** MSE_FRAC);
      slicer_sum += slicer_average;
      sent_sum += sent_average;
      count++;
      if (!amq_tests_tone_pkg::probe_bcast_valid || amq_tests_tone_pkg::probe_erase ||
          !amq_tests_tone_pkg::probe_usable) begin
        skipped++;
        return;
      end

      // Inputs of the average against the values sent and the slicer rule
      if (level != LEVEL_MSE_TEST) level_faults++;
      if (magnitude(real'(y - sent)) > real'(worst_input)) worst_input = int'(magnitude(real'(y - sent)));
      if (magnitude(real'(y - sent)) > real'(SLICER_SLACK)) input_faults++;
      error = slicer_error(y, level);
      if (error != amq_tests_tone_pkg::probe_error) error_faults++;

      // Average e^2/A^2 of both
      slicer_average += gain * ((real'(error) / real'(level)) ** 2 - slicer_average);
      sent_average += gain * ((real'(slicer_error(sent, LEVEL_MSE_TEST)) / real'(LEVEL_MSE_TEST)) ** 2 -
                              sent_average);
      used++;
    endfunction
  endclass

  // Fixed-tap MANUAL line of the MSE estimate tests
  localparam int MSE_OUTER_CODE = 32;
  localparam real MSE_LARGE_SHARE = 0.092;
  localparam int MSE_CURSOR_CODE = 2048;
  localparam int MSE_ERASE_OFF = 8191;
  localparam logic [31:0] CTRL_RFI_EN = 32'h0000_0010;
  localparam logic [31:0] CTRL_TR_EN = 32'h0000_0080;
  localparam logic [31:0] CTRL_AGC_EN = 32'h0000_0100;
  localparam logic [31:0] MSE_CTRL_OFF = CTRL_ACQ_EN | CTRL_RFI_EN | CTRL_TR_EN | CTRL_AGC_EN;

  // Reach MANUAL with timing, tones, AGC and erasure off, then write the cursor alone and
  // the level, so that y = 8c for ADC code c
  task automatic mse_manual_line(amq_env env, output bit ready);
    env.reset(RESET_CYCLES);
    write_ok(env, REG_CTRL, (CTRL_RESET_VALUE | CTRL_MANUAL) & ~MSE_CTRL_OFF);
    write_ok(env, REG_ERASE_ABS, MSE_ERASE_OFF);
    wait_state(env, ST_MANUAL, STATE_TIMEOUT, ready);
    if (!ready) return;
    for (int k = 0; k < FFE_TAPS; k++)
      write_ok(env, REG_TAP_WRITE, tap_word(k, (k == FFE_CURSOR) ? MSE_CURSOR_CODE : 0));
    for (int k = 0; k < DFE_TAPS; k++) write_ok(env, REG_TAP_WRITE, tap_word(TAP_DFE_BASE + k, 0));
    write_ok(env, REG_TAP_WRITE, tap_word(TAP_LEVEL, LEVEL_MSE_TEST));
  endtask

  // MSE estimate with errors as large as the level, at time constants of 16 to 128 symbols
  //
  // Fixed taps (cursor 1.0, every other tap 0) and LEVEL 256 give y = A for an outer code of
  // 32 with e = 0, and y = 2A for an outer code of 64 with e = A. The port, averaged over 16
  // time constants, must agree with the leaky average of e^2/A^2 within the tolerance while
  // its mean lies in the checked range.
  task automatic mse_large_errors(amq_env env);
    localparam int SHIFT_FIRST = 4;
    localparam int SHIFT_LAST = 7;
    localparam int WINDOWS = 8;
    localparam int RANGE_LOW = 64;
    localparam int unsigned PATTERN_STREAM = 17;
    mse_pattern pattern;
    mse_reference reference = new(env);
    bit ready;
    int checked = 0;
    int failures = 0;
    real worst = 0.0;

    if (!setup_line(env, "1m", 0.0)) return;
    pattern = new(derive_seed(env.plant.plant_seed(), PATTERN_STREAM), MSE_OUTER_CODE,
                  MSE_LARGE_SHARE);
    env.plant.codes = pattern;
    env.note($sformatf(
             "ADC codes: MLT-3 at +-%0d, %.1f %% of the outer symbols at +-%0d",
             MSE_OUTER_CODE,
             100.0 * MSE_LARGE_SHARE,
             2 * MSE_OUTER_CODE
             ));
    fork
      reference.run();
    join_none

    mse_manual_line(env, ready);
    if (!ready) return;
    env.wait_cycles(2 * BCAST_LAT);

    // Compare window means at each time constant after 16 time constants of settling
    for (int shift = SHIFT_FIRST; shift <= SHIFT_LAST; shift++) begin
      int window = 16 * (1 << shift);
      write_ok(env, REG_MSE_CFG, shift);
      reference.restart(shift);
      env.wait_cycles(window);
      for (int w = 0; w < WINDOWS; w++) begin
        real port;
        real slicer;
        real sent;
        real difference;
        bit in_range;
        reference.clear();
        env.wait_cycles(window);
        port = reference.port_sum / real'(reference.count);
        slicer = reference.slicer_sum / real'(reference.count);
        sent = reference.sent_sum / real'(reference.count);
        difference = to_db(port) - to_db(slicer);
        in_range = port * (2.0 ** MSE_FRAC) >= real'(RANGE_LOW) &&
            port * (2.0 ** MSE_FRAC) <= real'(MSE_TOLERANCE_LIMIT);
        env.note($sformatf(
                 "MSE_CFG %0d, window %0d of %0d symbols: port %.2f dB (0x%04h), slicer values %.2f dB, values sent %.2f dB, difference %.2f dB%s",
                 shift,
                 w,
                 window,
                 to_db(port),
                 int'(port * (2.0 ** MSE_FRAC)),
                 to_db(slicer),
                 to_db(sent),
                 difference,
                 in_range ? "" : " (outside the checked range)"
                 ));
        if (!in_range) continue;
        checked++;
        if (magnitude(difference) > magnitude(worst)) worst = difference;
        if (magnitude(difference) > MSE_TOLERANCE_DB) begin
          failures++;
          if (failures <= 4)
            env.error($sformatf(
                      "MSE_CFG %0d: port %.2f dB against %.2f dB of the slicer values over %0d symbols",
                      shift,
                      to_db(port),
                      to_db(slicer),
                      window
                      ));
        end
      end
    end

    // Verdict
    env.note($sformatf(
             "%0d windows checked, %0d outside %.1f dB, worst %.2f dB; %0d symbols averaged, %0d skipped",
             checked,
             failures,
             MSE_TOLERANCE_DB,
             worst,
             reference.used,
             reference.skipped
             ));
    env.note($sformatf(
             "slicer input against 8 times the code sent: worst %0d LSB, %0d symbols off; %0d error and %0d level mismatches",
             reference.worst_input,
             reference.input_faults,
             reference.error_faults,
             reference.level_faults
             ));
    if (checked == 0) env.error("no window in the checked range of the port");
    if (reference.input_faults != 0 || reference.level_faults != 0)
      env.error("the slicer values do not follow the codes sent, the case was not reached");
    if (reference.error_faults != 0)
      env.error($sformatf("%0d slicer errors differ from y - A a", reference.error_faults));
    if (reference.skipped != 0)
      env.error($sformatf("%0d symbols invalid or erased in MANUAL", reference.skipped));
    env.plant.codes = null;
  endtask

  // The same pattern with full-scale codes in place of a chosen number of outer symbols
  class mse_spike_pattern extends mse_pattern;
    int spikes;

    function new(longint unsigned seed, int outer, real share);
      super.new(seed, outer, share);
      spikes = 0;
    endfunction

    virtual function int next(longint at_cycle);
      int code = super.next(at_cycle);
      if (code == 0 || spikes == 0) return code;
      spikes--;
      return (code > 0) ? ADC_MAX : -ADC_MAX;
    endfunction
  endclass

  // Saturation flag of the MSE sample
  //
  // Errors of A give samples of e^2/A^2 = 1, which stay below the sample limit of 2. One
  // full-scale code gives y = (127/32) A and takes one sample past it.
  task automatic mse_sample_saturation(amq_env env);
    localparam real SAMPLE_LIMIT = 2.0;
    localparam int WATCH = 4096;
    localparam int SPIKE_WATCH = 64;
    localparam int unsigned PATTERN_STREAM = 18;
    mse_spike_pattern pattern;
    logic [31:0] flags;
    real spike_error = real'(ADC_MAX) / real'(MSE_OUTER_CODE) - 1.0;
    bit ready;

    if (!setup_line(env, "1m", 0.0)) return;
    pattern = new(derive_seed(env.plant.plant_seed(), PATTERN_STREAM), MSE_OUTER_CODE,
                  MSE_LARGE_SHARE);
    env.plant.codes = pattern;
    mse_manual_line(env, ready);
    if (!ready) return;
    env.wait_cycles(WATCH);

    // Errors of A leave the flag clear
    write_ok(env, REG_SAT_FLAGS, 32'h1FF);
    env.wait_cycles(WATCH);
    read_ok(env, REG_SAT_FLAGS, flags);
    env.note($sformatf("SAT_FLAGS 0x%03h after %0d symbols with errors of A", flags[SAT_W-1:0],
                       WATCH));
    if (flags[SAT_DFE_OUT]) env.error("SAT_FLAGS bit 4 set by samples of at most 1");

    // One full-scale code sets it
    pattern.spikes = 1;
    env.wait_cycles(SPIKE_WATCH);
    read_ok(env, REG_SAT_FLAGS, flags);
    env.note($sformatf("SAT_FLAGS 0x%03h after one sample of e^2/A^2 = %.2f", flags[SAT_W-1:0],
                       spike_error * spike_error));
    if (spike_error * spike_error >= SAMPLE_LIMIT && !flags[SAT_DFE_OUT])
      env.error("a saturated MSE sample did not set SAT_FLAGS bit 4");
    env.plant.codes = null;
  endtask

endpackage
