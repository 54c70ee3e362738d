// Reset from an unknown state

module tb_reset_x;

  import amq_pkg::*;

  localparam int WATCH_CYCLES = 256;

  logic                  clk;
  logic                  rst_n;
  logic [     ADC_W-1:0] adc_data;
  logic [     PGA_W-1:0] pga_gain;
  logic [      PI_W-1:0] pi_code;
  logic                  dec_valid;
  logic [           1:0] dec_symbol;
  logic                  dec_bit;
  logic                  lock;
  logic [     MSE_W-1:0] mse;
  logic [     NCO_W-1:0] tone0_freq;
  logic                  tone0_lock;
  logic [     NCO_W-1:0] tone1_freq;
  logic                  tone1_lock;
  logic                  irq;
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  int                    errors;

  amq_eq u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_data  (adc_data),
      .pga_gain  (pga_gain),
      .pi_code   (pi_code),
      .dec_valid (dec_valid),
      .dec_symbol(dec_symbol),
      .dec_bit   (dec_bit),
      .lock      (lock),
      .mse       (mse),
      .tone0_freq(tone0_freq),
      .tone0_lock(tone0_lock),
      .tone1_freq(tone1_freq),
      .tone1_lock(tone1_lock),
      .irq       (irq),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr)
  );

  // Clock, 8 ns
  initial begin
    clk = 1'b0;
    forever #4ns clk = ~clk;
  end

  // Check every control output for unknown bits
  function automatic void check_known(string phase, int cycle);
    string unknown = "";
    if ($isunknown(pga_gain)) unknown = {unknown, " pga_gain"};
    if ($isunknown(pi_code)) unknown = {unknown, " pi_code"};
    if ($isunknown(dec_valid)) unknown = {unknown, " dec_valid"};
    if ($isunknown(lock)) unknown = {unknown, " lock"};
    if ($isunknown(irq)) unknown = {unknown, " irq"};
    if ($isunknown(pready)) unknown = {unknown, " pready"};
    if ($isunknown(pslverr)) unknown = {unknown, " pslverr"};
    if (unknown != "") begin
      errors++;
      if (errors <= 10) $display("ERROR %s cycle %0d: unknown%s", phase, cycle, unknown);
    end
  endfunction

  initial begin
    errors   = 0;

    // Start with the reset low and the APB port idle, registers left unknown
    rst_n    = 1'b0;
    adc_data = '0;
    paddr    = '0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    pwdata   = '0;
    pstrb    = '0;
    pprot    = '0;
    $display("tb_reset_x: reset held for %0d cycles", RESET_MIN_CYCLES);
    repeat (RESET_MIN_CYCLES) @(posedge clk);

    // Release the reset and drive line samples
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(posedge clk);
      adc_data <= ADC_W'($urandom_range(0, 255));
      #1ns;
      check_known("after reset", cycle);
      if (cycle == 0) begin
        $display("tb_reset_x: first cycle: pga_gain %0d, pi_code %0d, pready %b, lock %b",
                 pga_gain, pi_code, pready, lock);
        if (pga_gain !== PGA_W'(PGA_RESET)) begin
          errors++;
          $display("ERROR pga_gain %0d, not its reset value %0d", pga_gain, PGA_RESET);
        end
        if (pi_code !== '0) begin
          errors++;
          $display("ERROR pi_code %0d, not 0", pi_code);
        end
        if (pready !== 1'b1) begin
          errors++;
          $display("ERROR pready not high after reset");
        end
      end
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
