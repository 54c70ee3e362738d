// Amlune-EQ testbench harness

module amq_harness (
    amq_dut_if dut_if,
    amq_apb_if apb_if
);

  amq_eq u_dut (
      .clk       (dut_if.clk),
      .rst_n     (dut_if.rst_n),
      .adc_data  (dut_if.adc_data),
      .pga_gain  (dut_if.pga_gain),
      .pi_code   (dut_if.pi_code),
      .dec_valid (dut_if.dec_valid),
      .dec_symbol(dut_if.dec_symbol),
      .dec_bit   (dut_if.dec_bit),
      .lock      (dut_if.lock),
      .mse       (dut_if.mse),
      .tone0_freq(dut_if.tone0_freq),
      .tone0_lock(dut_if.tone0_lock),
      .tone1_freq(dut_if.tone1_freq),
      .tone1_lock(dut_if.tone1_lock),
      .irq       (dut_if.irq),
      .paddr     (apb_if.paddr),
      .psel      (apb_if.psel),
      .penable   (apb_if.penable),
      .pwrite    (apb_if.pwrite),
      .pwdata    (apb_if.pwdata),
      .pstrb     (apb_if.pstrb),
      .pprot     (apb_if.pprot),
      .prdata    (apb_if.prdata),
      .pready    (apb_if.pready),
      .pslverr   (apb_if.pslverr)
  );

endmodule
