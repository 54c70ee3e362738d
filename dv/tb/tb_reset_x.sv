// Reset from an unknown state

module tb_reset_x;

  import amq_pkg::*;

  localparam int WATCH_CYCLES = 256;

  logic clk;
  int   errors;

  amq_dut_if dut_if (.clk(clk));
  amq_apb_if apb_if (.clk(clk));

  amq_harness u_harness (
      .dut_if(dut_if),
      .apb_if(apb_if)
  );

  // Clock, 8 ns, with the bundle's cycle number moved before each edge
  initial begin
    clk = 1'b0;
    dut_if.cycle = -1;
    forever begin
      #4ns;
      dut_if.cycle = dut_if.cycle + 1;
      clk = 1'b1;
      #4ns;
      clk = 1'b0;
    end
  end

  // Check every control output for unknown bits
  function automatic void check_known(string phase, int cycle);
    string unknown = "";
    if ($isunknown(dut_if.pga_gain)) unknown = {unknown, " pga_gain"};
    if ($isunknown(dut_if.pi_code)) unknown = {unknown, " pi_code"};
    if ($isunknown(dut_if.dec_valid)) unknown = {unknown, " dec_valid"};
    if ($isunknown(dut_if.lock)) unknown = {unknown, " lock"};
    if ($isunknown(dut_if.irq)) unknown = {unknown, " irq"};
    if ($isunknown(apb_if.pready)) unknown = {unknown, " pready"};
    if ($isunknown(apb_if.pslverr)) unknown = {unknown, " pslverr"};
    if (unknown != "") begin
      errors++;
      if (errors <= 10) $display("ERROR %s cycle %0d: unknown%s", phase, cycle, unknown);
    end
  endfunction

  initial begin
    errors = 0;

    // Start with the reset low from time zero and the APB port idle, registers left unknown
    dut_if.adc_data = '0;
    dut_if.apply_reset(RESET_MIN_CYCLES);
    $display("tb_reset_x: reset held for %0d cycles", dut_if.reset_release);

    // Drive line samples from the edge that ends reset
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      dut_if.adc_data <= ADC_W'($urandom_range(0, 255));
      #1ns;
      check_known("after reset", cycle);
      if (cycle == 0) begin
        $display("tb_reset_x: first cycle: pga_gain %0d, pi_code %0d, pready %b, lock %b",
                 dut_if.pga_gain, dut_if.pi_code, apb_if.pready, dut_if.lock);
        if (dut_if.pga_gain !== PGA_W'(PGA_RESET)) begin
          errors++;
          $display("ERROR pga_gain %0d, not its reset value %0d", dut_if.pga_gain, PGA_RESET);
        end
        if (dut_if.pi_code !== '0) begin
          errors++;
          $display("ERROR pi_code %0d, not 0", dut_if.pi_code);
        end
        if (apb_if.pready !== 1'b1) begin
          errors++;
          $display("ERROR pready not high after reset");
        end
      end
      @(posedge clk);
    end
    $display("tb_reset_x: %0d cycles watched after reset", WATCH_CYCLES);

    if (errors == 0) begin
      $display("TEST reset_x PASSED");
      $finish;
    end else begin
      $display("TEST reset_x FAILED (%0d errors)", errors);
      $fatal(1, "simulation failed");
    end
  end

endmodule
