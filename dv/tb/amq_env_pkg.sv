// Amlune-EQ test environment

// The package is named for its use, the class for its object.
/* verilator lint_off DECLFILENAME */
package amq_env_pkg;

  import amq_pkg::*;
  import amq_plant_pkg::*;

  class amq_env;
    amq_plant plant;
    virtual amq_dut_if dut;
    virtual amq_apb_if apb;
    string test_name;
    string cases_dir;

    function new(virtual amq_dut_if dut_ports, virtual amq_apb_if apb_port, amq_plant line_plant,
                 string name);
      dut = dut_ports;
      apb = apb_port;
      plant = line_plant;
      test_name = name;
      if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    endfunction

    // Current cycle, as in the port bundle
    function longint cycle();
      return dut.cycle;
    endfunction

    task wait_cycles(int count);
      dut.wait_cycles(count);
    endtask

    // Reset the design, returning in the first cycle after reset
    task reset(int cycles = RESET_MIN_CYCLES);
      if (cycles < RESET_MIN_CYCLES)
        note($sformatf("reset of %0d cycles is below the minimum", cycles));
      dut.apply_reset(cycles);
    endtask

    // Path of a test input
    function string case_file(string name);
      return {cases_dir, "/", name, ".txt"};
    endfunction

    // Cable file from +CABLE, or the named case
    function string cable_file(string default_name);
      string path;
      if ($value$plusargs("CABLE=%s", path)) return path;
      return case_file(default_name);
    endfunction

    function void error(string message);
      report_error($sformatf("[cycle %0d] %s", dut.cycle, message));
    endfunction

    function int unsigned errors();
      return error_count;
    endfunction

    function void note(string message);
      $display("[cycle %0d] %s: %s", dut.cycle, test_name, message);
    endfunction
  endclass

endpackage

/* verilator lint_on DECLFILENAME */
