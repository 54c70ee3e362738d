// Amlune-EQ top-level testbench

module tb_top;

  import amq_pkg::*;
  import amq_plant_pkg::*;
  import amq_env_pkg::*;

  localparam longint DEFAULT_CYCLE_LIMIT = 5_000_000;

  logic clk;

  amq_dut_if dut_if (.clk(clk));
  amq_apb_if apb_if (.clk(clk));

  amq_plant plant;
  amq_env env;
  amq_tone_lock_pkg::amq_tone_lock_monitor tone_locks;
  string test_name;
  longint cycle_limit;
  longint unsigned seed;

  // Design under test
  amq_harness u_harness (
      .dut_if(dut_if),
      .apb_if(apb_if)
  );

  // Clock and plant, 8 ns
  //
  // The cycle counters move before the edge, so every process woken by the edge reads the
  // new cycle number. The plant steps 1 ns after the edge, when every process woken by the
  // edge has run, because the two simulators ordered a plant stepped at the edge differently
  // against a test process forked there. A change that a test makes to the line at an edge
  // therefore reaches the sample of that edge.
  //
  // The ports are read just before the edge. At the first edge they still hold power-up
  // values (X in one simulator, random in the other), so they are taken as unknown.
  initial begin
    int pga_code;
    int pi_code;
    clk = 1'b0;
    dut_if.cycle = -1;
    apb_if.cycle = -1;
    forever begin
      #4ns;
      dut_if.cycle = dut_if.cycle + 1;
      apb_if.cycle = dut_if.cycle;

      // Take the ports of the cycle that ends here
      pga_code = -1;
      pi_code  = -1;
      if (dut_if.cycle > 0) begin
        if (!$isunknown(dut_if.pga_gain)) pga_code = int'(dut_if.pga_gain);
        if (!$isunknown(dut_if.pi_code)) pi_code = int'(dut_if.pi_code);
      end
      clk = 1'b1;

      // Show the new sample on adc_data
      #1ns;
      dut_if.adc_data = ADC_W'(unsigned'(plant.step(pga_code, pi_code)));
      #3ns;
      clk = 1'b0;
    end
  end

  // Port trace, off unless +ADC_TRACE=<file> is given
  //
  // Each line holds the cycle and the adc_data, pga_gain and pi_code of that cycle, read at
  // the falling edge, so that traces of two simulators can be compared line by line.
  int trace_file = 0;

  initial begin
    string trace_path;
    if ($value$plusargs("ADC_TRACE=%s", trace_path)) begin
      trace_file = $fopen(trace_path, "w");
      if (trace_file == 0) report_error($sformatf("cannot open trace file %s", trace_path));
    end
  end

  always @(negedge clk) begin
    if (trace_file != 0 && dut_if.cycle >= 0) begin
      $fdisplay(trace_file, "%0d %0d %0d %0d", dut_if.cycle, dut_if.adc_data, dut_if.pga_gain,
                dut_if.pi_code);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (dut_if.cycle >= cycle_limit) begin
      report_error($sformatf("watchdog: cycle limit of %0d reached", cycle_limit));
      conclude();
    end
  end

  // Run the selected test
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("MAX_CYCLES=%d", cycle_limit)) cycle_limit = DEFAULT_CYCLE_LIMIT;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    plant = new(seed);
    env   = new(dut_if, apb_if, plant, test_name);
    tone_locks = new(env);
    fork
      tone_locks.run();
    join_none
    $display("tb_top: test %s, plant seed %0d, cycle limit %0d", test_name, seed, cycle_limit);
    if (test_name == "") report_error("no test given, use +TEST=<name>");
    else amq_tests_pkg::run_test(test_name, env);
    conclude();
  end

  // Print the result line and end
  function automatic void conclude();
    tone_locks.summary();
    if (trace_file != 0) $fclose(trace_file);
    if (error_count == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, error_count);
      $fatal(1, "simulation failed");
    end
  endfunction

endmodule
