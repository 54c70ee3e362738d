// APB4 register file

module amq_regs
  import amq_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           amq_reg_if.regs                  regbus,
    input  logic           [APB_ADDR_W-1:0] paddr,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic           [APB_DATA_W-1:0] pwdata,
    input  logic           [           3:0] pstrb,
    input  logic           [           2:0] pprot,
    output logic           [APB_DATA_W-1:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    output logic                            irq
);

  localparam int STROBE_W = APB_DATA_W / 8;

  // APB phases
  logic                        setup_phase;
  logic                        access_phase;
  logic                        write_accept;
  logic                        access_error;
  logic      [ APB_ADDR_W-1:0] register_address;
  logic      [ APB_DATA_W-1:0] byte_mask;
  logic      [ APB_DATA_W-1:0] strobed_data;

  // Decode results
  logic                        mapped;
  logic                        read_only;
  logic      [ APB_DATA_W-1:0] read_word;
  cfg_t                        config_next;
  logic      [      IRQ_W-1:0] irq_enable_next;
  logic      [      SAT_W-1:0] sat_clear_request;
  logic      [      IRQ_W-1:0] irq_clear_request;
  logic                        restart_request;
  logic                        capture_request;
  logic                        tap_request;
  logic                        tap_reject;
  logic      [      SAT_W-1:0] sat_clear;
  logic      [      IRQ_W-1:0] irq_clear;
  logic                        shadow_capture;
  logic      [TAP_INDEX_W-1:0] tap_index_next;
  logic      [ TAP_DATA_W-1:0] tap_data_next;

  // Registers
  cfg_t                        config_q;
  logic      [      IRQ_W-1:0] irq_enable;
  logic      [      IRQ_W-1:0] irq_status;
  logic      [      SAT_W-1:0] sat_flags;
  logic      [      SAT_W-1:0] sat_set;
  logic      [      IRQ_W-1:0] irq_event;
  logic      [TAP_INDEX_W-1:0] tap_index;
  logic      [ TAP_DATA_W-1:0] tap_data;

  // Shadow copies
  coef_t                       shadow_ffe        [FFE_TAPS];
  dfe_coef_t                   shadow_dfe        [DFE_TAPS];
  level_t                      shadow_level;
  mse_t                        shadow_mse;
  freq_t                       shadow_freq       [   CELLS];
  weight_t                     shadow_weight_re  [   CELLS];
  weight_t                     shadow_weight_im  [   CELLS];

  // Protection and the byte offset within a word carry nothing here
  logic                        unused_inputs;

  assign unused_inputs = ^{pprot, paddr[1:0]};

  // Qualify the transfer
  assign setup_phase = psel && !penable;
  assign access_phase = psel && penable && pready;
  assign write_accept = access_phase && pwrite && !pslverr;
  assign register_address = {paddr[APB_ADDR_W-1:2], 2'b00};

  for (genvar b = 0; b < STROBE_W; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{pstrb[b]}};
  end

  assign strobed_data = pwdata & byte_mask;

  // Register map
  amq_regs_map u_map (
      .register_address (register_address),
      .byte_mask        (byte_mask),
      .strobed_data     (strobed_data),
      .regbus           (regbus),
      .config_q         (config_q),
      .irq_enable       (irq_enable),
      .irq_status       (irq_status),
      .sat_flags        (sat_flags),
      .tap_index        (tap_index),
      .tap_data         (tap_data),
      .shadow_ffe       (shadow_ffe),
      .shadow_dfe       (shadow_dfe),
      .shadow_level     (shadow_level),
      .shadow_mse       (shadow_mse),
      .shadow_freq      (shadow_freq),
      .shadow_weight_re (shadow_weight_re),
      .shadow_weight_im (shadow_weight_im),
      .mapped           (mapped),
      .read_only        (read_only),
      .read_word        (read_word),
      .config_next      (config_next),
      .irq_enable_next  (irq_enable_next),
      .sat_clear_request(sat_clear_request),
      .irq_clear_request(irq_clear_request),
      .restart_request  (restart_request),
      .capture_request  (capture_request),
      .tap_request      (tap_request),
      .tap_index_next   (tap_index_next),
      .tap_data_next    (tap_data_next)
  );

  // Refuse a tap write while the equalizer adapts or past the last index
  assign tap_reject = tap_request &&
      (!regbus.tap_write_ok || (tap_index_next > TAP_INDEX_W'(TAP_BETA)));

  assign access_error = !mapped || (pwrite && read_only) || (pwrite && tap_reject);

  // Ready from the first edge out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready <= 1'b0;
    end else begin
      pready <= 1'b1;
    end
  end

  // Decode in the setup phase, respond in the access phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pslverr <= 1'b0;
    end else begin
      pslverr <= setup_phase && access_error;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata <= '0;
    end else if (setup_phase && !pwrite) begin
      prdata <= read_word;
    end
  end

  // Configuration and enables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_q <= CFG_RESET;
    end else if (write_accept) begin
      config_q <= config_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable <= '0;
    end else if (write_accept) begin
      irq_enable <= irq_enable_next;
    end
  end

  // Keep the last accepted tap write for readback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_index <= '0;
      tap_data  <= '0;
    end else if (write_accept && tap_request) begin
      tap_index <= tap_index_next;
      tap_data  <= tap_data_next;
    end
  end

  // Clear and capture only on an accepted write
  assign sat_clear = write_accept ? sat_clear_request : '0;
  assign irq_clear = write_accept ? irq_clear_request : '0;
  assign shadow_capture = write_accept && capture_request;

  // Sticky saturation flags
  always_comb begin
    sat_set = '0;
    sat_set[SAT_FE] = regbus.sat_fe[0];
    sat_set[SAT_FFE_OUT] = regbus.sat_ffe[0];
    sat_set[SAT_FFE_COEF] = regbus.sat_ffe[1];
    sat_set[SAT_RFI] = regbus.sat_rfi;
    sat_set[SAT_DFE_OUT] = regbus.sat_dfe[0];
    sat_set[SAT_DFE_COEF] = regbus.sat_dfe[1];
    sat_set[SAT_TR] = regbus.sat_tr;
    sat_set[SAT_BLW] = regbus.sat_fe[1];
    sat_set[SAT_ACQ] = regbus.sat_acq;
  end

  amq_regs_sticky #(
      .WIDTH(SAT_W)
  ) u_sat_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .set  (sat_set),
      .clear(sat_clear),
      .flags(sat_flags)
  );

  // Interrupt status
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LOCK_GAINED] = regbus.ev_lock_gained;
    irq_event[IRQ_LOCK_LOST] = regbus.ev_lock_lost;
    irq_event[IRQ_SIGNAL_LOST] = regbus.ev_signal_lost;
    irq_event[IRQ_RETRAIN] = regbus.ev_retrain;
    irq_event[IRQ_TONE0_ACQUIRED] = regbus.ev_tone_acquired[0];
    irq_event[IRQ_TONE0_LOST] = regbus.ev_tone_lost[0];
    irq_event[IRQ_TONE1_ACQUIRED] = regbus.ev_tone_acquired[1];
    irq_event[IRQ_TONE1_LOST] = regbus.ev_tone_lost[1];
    irq_event[IRQ_SATURATION] = |sat_set;
    irq_event[IRQ_AGC_LIMIT] = regbus.ev_agc_limit;
  end

  amq_regs_sticky #(
      .WIDTH(IRQ_W)
  ) u_irq_status (
      .clk  (clk),
      .rst_n(rst_n),
      .set  (irq_event),
      .clear(irq_clear),
      .flags(irq_status)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

  // Shadow capture
  amq_regs_shadow u_shadow (
      .clk             (clk),
      .rst_n           (rst_n),
      .capture         (shadow_capture),
      .ffe_coef        (regbus.ffe_coef),
      .dfe_coef        (regbus.dfe_coef),
      .level           (regbus.level),
      .mse             (regbus.mse),
      .tone_freq       (regbus.tone_freq),
      .tone_weight_re  (regbus.tone_weight_re),
      .tone_weight_im  (regbus.tone_weight_im),
      .shadow_ffe      (shadow_ffe),
      .shadow_dfe      (shadow_dfe),
      .shadow_level    (shadow_level),
      .shadow_mse      (shadow_mse),
      .shadow_freq     (shadow_freq),
      .shadow_weight_re(shadow_weight_re),
      .shadow_weight_im(shadow_weight_im)
  );

  // Register bus. Restart and tap write act at the end of the access phase,
  // so the units see them in that same cycle.
  assign regbus.cfg = config_q;
  assign regbus.restart = write_accept && restart_request;
  assign regbus.tap_write = write_accept && tap_request;
  assign regbus.tap_index = tap_index_next;
  assign regbus.tap_data = tap_data_next;

endmodule
