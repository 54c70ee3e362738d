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
      default: run_area_test(name, env);
    endcase
  endtask

  // Tests of the other areas
  task automatic run_area_test(string name, amq_env env);
    bit found;
    amq_tests_startup_pkg::run(name, env, found);
    if (!found) amq_tests_loops_pkg::run(name, env, found);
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
    amq_mmse_file solution;
    bit ready;
    int code;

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

    // Reset with traffic running; the checker watches every PI step
    monitor.stop_all();
    monitor.model.reset_state();
    reset_and_read(env, RESET_MIN_CYCLES + 5);

    // Link up again and check traffic
    monitor.feeding = 1;
    enter_manual(env, monitor, solution, ready);
    if (!ready) return;
    env.wait_cycles(SETTLE_SYMBOLS / 2);
    check_traffic(env, monitor, TRAFFIC_SYMBOLS, PPM, 0);
    monitor.stop_all();
  endtask

  // Access against the register model, errors and read data
  task automatic reg_reset(amq_env env);
    localparam int ROUND_TRIPS = 300;
    amq_reg_model regs = new();
    amq_reg_info info;
    logic [31:0] data;
    logic [31:0] written;
    logic [3:0] strobe;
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

    // Round trips with random data and strobes on RW registers
    void'($urandom(32'h5EED_0001));
    for (int trip = 0; trip < ROUND_TRIPS; trip++) begin
      pick = int'($urandom() % regs.registers.size());
      info = regs.registers[pick];
      if (info.access != ACCESS_RW) continue;
      written = $urandom();
      strobe  = 4'($urandom());
      model_write(env, regs, info.address, written, strobe, regs.tap_write_allowed(int'(ST_IDLE)));
      model_read(env, regs, info.address, 0, data);
    end
    env.note($sformatf("%0d random round trips done", ROUND_TRIPS));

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
    amq_reg_model regs = new();
    amq_reg_info info;
    logic [31:0] data;
    logic [31:0] original;
    logic [31:0] status;
    bit ready;
    int unsigned seed = 32'h5EED_0002;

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
      model_write(env, regs, REG_TR_GAIN, $urandom(seed + strobe), 4'(strobe));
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

endpackage
