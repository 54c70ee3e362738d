// Amlune-EQ receive DSP top

module amq_eq
  import amq_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // ADC and analog controls
    input  logic [ADC_W-1:0]      adc_data,
    output logic [PGA_W-1:0]      pga_gain,
    output logic [PI_W-1:0]       pi_code,
    // decisions
    output logic                  dec_valid,
    output logic [1:0]            dec_symbol,
    output logic                  dec_bit,
    // status
    output logic                  lock,
    output logic [MSE_W-1:0]      mse,
    output logic [NCO_W-1:0]      tone0_freq,
    output logic                  tone0_lock,
    output logic [NCO_W-1:0]      tone1_freq,
    output logic                  tone1_lock,
    output logic                  irq,
    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [3:0]            pstrb,
    input  logic [2:0]            pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  amq_sample_if sample ();
  amq_eq_if ffe_out ();
  amq_eq_if rfi_out ();
  amq_dec_if dec ();
  amq_ctrl_if ctrl ();
  amq_reg_if regbus ();
  amq_cell_if cells ();

  // Front end
  amq_fe u_fe (
      .clk     (clk),
      .rst_n   (rst_n),
      .adc_data(adc_data),
      .pga_gain(pga_gain),
      .sample  (sample),
      .dec     (dec),
      .ctrl    (ctrl),
      .regbus  (regbus)
  );

  // Feed-forward equalizer
  amq_ffe u_ffe (
      .clk   (clk),
      .rst_n (rst_n),
      .sample(sample),
      .eq_out(ffe_out),
      .dec   (dec),
      .ctrl  (ctrl),
      .regbus(regbus)
  );

  // Tone canceller stage
  amq_rfi u_rfi (
      .clk       (clk),
      .rst_n     (rst_n),
      .eq_in     (ffe_out),
      .eq_out    (rfi_out),
      .dec       (dec),
      .ctrl      (ctrl),
      .regbus    (regbus),
      .cells     (cells),
      .tone0_freq(tone0_freq),
      .tone0_lock(tone0_lock),
      .tone1_freq(tone1_freq),
      .tone1_lock(tone1_lock)
  );

  // Decision feedback equalizer and slicer
  amq_dfe u_dfe (
      .clk       (clk),
      .rst_n     (rst_n),
      .eq_in     (rfi_out),
      .dec       (dec),
      .ctrl      (ctrl),
      .regbus    (regbus),
      .dec_valid (dec_valid),
      .dec_symbol(dec_symbol),
      .dec_bit   (dec_bit),
      .mse       (mse)
  );

  // Timing recovery
  amq_tr u_tr (
      .clk    (clk),
      .rst_n  (rst_n),
      .sample (sample),
      .dec    (dec),
      .ctrl   (ctrl),
      .regbus (regbus),
      .pi_code(pi_code)
  );

  // Tone acquisition
  amq_acq u_acq (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec),
      .ctrl  (ctrl),
      .regbus(regbus),
      .cells (cells)
  );

  // Sequencer
  amq_seq u_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec),
      .ctrl  (ctrl),
      .regbus(regbus),
      .lock  (lock)
  );

  // Registers
  amq_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .regbus (regbus),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq)
  );

endmodule
