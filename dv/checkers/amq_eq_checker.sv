// Top-level port invariants

module amq_eq_checker
  import amq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [     ADC_W-1:0] adc_data,
    input logic [     PGA_W-1:0] pga_gain,
    input logic [      PI_W-1:0] pi_code,
    input logic                  dec_valid,
    input logic [           1:0] dec_symbol,
    input logic                  dec_bit,
    input logic                  lock,
    input logic [     MSE_W-1:0] mse,
    input logic [     NCO_W-1:0] tone0_freq,
    input logic                  tone0_lock,
    input logic [     NCO_W-1:0] tone1_freq,
    input logic                  tone1_lock,
    input logic                  irq,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr
);

  // Count failures with the plant's errors, because a simulator told to carry on past $error
  // would otherwise end the test as passed
  import amq_plant_pkg::report_error;

  localparam int RESET_COUNT_W = 8;

  logic [RESET_COUNT_W-1:0] reset_cycles;
  logic reset_seen;
  logic pi_previous_known;
  logic [IRQ_W-1:0] irq_enable;
  logic access_done;
  logic [PI_W-1:0] pi_previous;
  logic [PI_W-1:0] pi_step;
  logic [IRQ_W-1:0] irq_enable_previous;
  logic read_setup_previous;
  logic [APB_DATA_W-1:0] prdata_previous;
  logic rst_n_previous;

  // Start the checker's own state known, also under random initialization
  initial begin
    reset_cycles = '0;
    reset_seen = 1'b0;
    pi_previous_known = 1'b0;
  end

  // Count consecutive reset cycles
  always @(posedge clk) begin
    if (rst_n) reset_cycles <= '0;
    else if (reset_cycles != '1) reset_cycles <= reset_cycles + 1'b1;
  end

  // Note the first full-length reset, after which no output may be unknown
  always @(posedge clk) begin
    if (!rst_n && reset_cycles >= RESET_COUNT_W'(RESET_MIN_CYCLES - 1)) reset_seen <= 1'b1;
  end

  // Follow IRQ_ENABLE from the writes seen on the port
  assign access_done = psel && penable && pready;

  // Keep the previous cycle's values; $past inside an expression is not portable
  always @(posedge clk) begin
    pi_previous <= pi_code;
    pi_previous_known <= !$isunknown(pi_code);
    irq_enable_previous <= irq_enable;
    read_setup_previous <= psel && !penable && !pwrite;
    prdata_previous <= prdata;
    rst_n_previous <= rst_n;
  end

  assign pi_step = pi_code - pi_previous;

  always_ff @(posedge clk) begin
    if (!rst_n) irq_enable <= '0;
    else if (access_done && pwrite && !pslverr && {paddr[APB_ADDR_W-1:2], 2'b00} == REG_IRQ_ENABLE) begin
      if (pstrb[0]) irq_enable[7:0] <= pwdata[7:0];
      if (pstrb[1]) irq_enable[IRQ_W-1:8] <= pwdata[IRQ_W-1:8];
    end
  end

  // Phase interpolator
  a_pi_step :
  assert property (@(posedge clk) pi_previous_known === 1'b1 && !$isunknown(
      pi_code
  ) |-> pi_step == '0 || pi_step == PI_W'(1) || pi_step == '1)
  else report_error($sformatf("pi_code stepped from %0d to %0d", pi_previous, pi_code));

  a_pi_reset_zero :
  assert property (@(posedge clk) !rst_n [* RESET_MIN_CYCLES] |=> pi_code == '0)
  else
    report_error($sformatf("pi_code is %0d after %0d cycles of reset", pi_code, RESET_MIN_CYCLES));

  // APB handshake
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready)
  else report_error("pready high in reset");

  a_pready_out_of_reset :
  assert property (@(posedge clk) rst_n |=> pready)
  else report_error("pready low out of reset");

  a_prdata_hold :
  assert property (@(posedge clk)
    rst_n_previous === 1'b1 && rst_n && !read_setup_previous |-> prdata == prdata_previous)
  else
    report_error($sformatf("prdata changed from %h to %h outside a read", prdata_previous, prdata));

  a_pslverr_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else report_error("pslverr outside an access phase");

  // Decisions and status
  a_symbol_legal :
  assert property (@(posedge clk) disable iff (!reset_seen) dec_symbol != 2'b10)
  else report_error("dec_symbol is 2'b10");

  a_lock_valid :
  assert property (@(posedge clk) lock |-> dec_valid)
  else report_error("lock without dec_valid");

  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |=> !dec_valid && !lock && !irq && !tone0_lock && !tone1_lock && !pslverr)
  else report_error("an output is active in reset");

  a_pga_reset :
  assert property (@(posedge clk) !rst_n |=> pga_gain == PGA_W'(PGA_RESET))
  else report_error($sformatf("pga_gain is %0d in reset", pga_gain));

  a_known_outputs :
  assert property (@(posedge clk) reset_seen |-> !$isunknown(
      {
        pga_gain,
        pi_code,
        dec_valid,
        dec_symbol,
        dec_bit,
        lock,
        mse,
        tone0_freq,
        tone0_lock,
        tone1_freq,
        tone1_lock,
        irq,
        prdata,
        pready,
        pslverr
      }
  ))
  else report_error("an output is unknown after reset");

  // Interrupt line against the status read back and the enables written
  a_irq_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) irq |-> irq_enable_previous != '0)
  else report_error("irq high with every interrupt disabled");

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_done && !pwrite && !pslverr && {paddr[APB_ADDR_W-1:2], 2'b00} == REG_IRQ_STATUS
    |-> irq == |(prdata[IRQ_W-1:0] & irq_enable))
  else
    report_error($sformatf(
                 "irq %b, status read %h with enables %h", irq, prdata[IRQ_W-1:0], irq_enable));

  // Inputs the checker has no rule for
  logic unused_inputs;
  assign unused_inputs = ^{adc_data, pprot, paddr[1:0], pwdata[APB_DATA_W-1:IRQ_W], pstrb[3:2]};

endmodule

bind amq_eq amq_eq_checker eq_checker (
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
