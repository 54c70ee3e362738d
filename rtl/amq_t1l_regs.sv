// T1L register file

module amq_t1l_regs
  import amq_t1l_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           amq_t1l_reg_if.regs                  regbus,
    input  logic               [APB_ADDR_W-1:0] paddr,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic               [APB_DATA_W-1:0] pwdata,
    input  logic               [           3:0] pstrb,
    input  logic               [           2:0] pprot,
    output logic               [APB_DATA_W-1:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    output logic                                irq
);

  // APB phases
  logic                   setup_phase;
  logic                   setup_seen;
  logic                   access;
  logic                   write_access;
  logic                   write_accept;
  logic                   access_error;
  logic [ APB_ADDR_W-1:0] word_address;
  logic [ APB_DATA_W-1:0] byte_mask;
  logic [ APB_DATA_W-1:0] strobed_data;

  // Decode results
  logic                   mapped;
  logic                   read_only;
  logic [ APB_DATA_W-1:0] read_word;
  cfg_t                   config_next;
  logic [      IRQ_W-1:0] irq_enable_next;
  logic [      SAT_W-1:0] sat_clear_request;
  logic                   frame_error_clear_request;
  logic [      IRQ_W-1:0] irq_clear_request;
  logic                   restart_request;
  logic                   capture_request;
  logic                   tap_request;
  logic                   tap_reject;
  logic [TAP_INDEX_W-1:0] tap_write_index_next;
  logic [ TAP_DATA_W-1:0] tap_write_value_next;
  logic [TAP_INDEX_W-1:0] tap_select_next;

  // Registers
  cfg_t                   config_q;
  logic [      IRQ_W-1:0] irq_enable;
  logic [      IRQ_W-1:0] irq_status;
  logic [      IRQ_W-1:0] irq_event;
  logic [      IRQ_W-1:0] irq_clear;
  logic [      SAT_W-1:0] sat_flags;
  logic [      SAT_W-1:0] sat_set;
  logic [      SAT_W-1:0] sat_clear;
  logic                   frame_error_flag;
  logic                   frame_error_clear;
  logic [TAP_INDEX_W-1:0] tap_write_index;
  logic [ TAP_DATA_W-1:0] tap_write_value;
  logic [TAP_INDEX_W-1:0] tap_select;
  logic                   shadow_capture;
  logic [ APB_DATA_W-1:0] tap_readback;

  // Protection carries nothing here
  logic                   unused_inputs;

  assign unused_inputs = ^pprot;

  // Qualify the transfer
  amq_apb_slave #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) u_apb (
      .clk         (clk),
      .rst_n       (rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pready      (pready),
      .access      (access),
      .write_access(write_access),
      .word_address(word_address),
      .byte_mask   (byte_mask),
      .strobed_data(strobed_data)
  );

  // Register map
  amq_t1l_regs_map u_map (
      .word_address             (word_address),
      .byte_mask                (byte_mask),
      .strobed_data             (strobed_data),
      .regbus                   (regbus),
      .config_q                 (config_q),
      .irq_enable               (irq_enable),
      .irq_status               (irq_status),
      .sat_flags                (sat_flags),
      .frame_error_flag         (frame_error_flag),
      .tap_write_index          (tap_write_index),
      .tap_write_value          (tap_write_value),
      .tap_select               (tap_select),
      .tap_readback             (tap_readback),
      .mapped                   (mapped),
      .read_only                (read_only),
      .read_word                (read_word),
      .config_next              (config_next),
      .irq_enable_next          (irq_enable_next),
      .sat_clear_request        (sat_clear_request),
      .frame_error_clear_request(frame_error_clear_request),
      .irq_clear_request        (irq_clear_request),
      .restart_request          (restart_request),
      .capture_request          (capture_request),
      .tap_request              (tap_request),
      .tap_write_index_next     (tap_write_index_next),
      .tap_write_value_next     (tap_write_value_next),
      .tap_select_next          (tap_select_next)
  );

  // Refuse a tap write while adaptation runs, or to the read-only MSE and above
  assign tap_reject = tap_request &&
      (!regbus.tap_write_ok || (tap_write_index_next > TAP_INDEX_W'(TAP_LEVEL)));

  assign access_error = !mapped || (pwrite && (read_only || tap_reject));

  // Decode in the setup phase and respond from registers in the access phase
  assign setup_phase = psel && !penable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pslverr <= 1'b0;
    end else if (setup_phase || pslverr) begin
      pslverr <= setup_phase && access_error;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata <= '0;
    end else if (setup_phase && !pwrite) begin
      prdata <= access_error ? '0 : read_word;
    end
  end

  // Act only on a transfer whose setup phase was decoded. One that began in reset completes
  // without an effect.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
    end else if (setup_phase || access) begin
      setup_seen <= setup_phase;
    end
  end

  assign write_accept = write_access && setup_seen && !pslverr;

  // Configuration, enables and the tap registers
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_select <= '0;
    end else if (write_accept) begin
      tap_select <= tap_select_next;
    end
  end

  // Keep the last accepted tap write for readback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_write_index <= '0;
      tap_write_value <= '0;
    end else if (write_accept && tap_request) begin
      tap_write_index <= tap_write_index_next;
      tap_write_value <= tap_write_value_next;
    end
  end

  // Clear and capture only on an accepted write
  assign sat_clear = write_accept ? sat_clear_request : '0;
  assign frame_error_clear = write_accept && frame_error_clear_request;
  assign irq_clear = write_accept ? irq_clear_request : '0;
  assign shadow_capture = write_accept && capture_request;

  // Map the saturation pulses to their sticky bits
  always_comb begin
    sat_set = '0;
    sat_set[SAT_FE_GAIN] = regbus.sat_fe[0];
    sat_set[SAT_EC_SUB] = regbus.sat_fe[1];
    sat_set[SAT_EC_COEF] = regbus.sat_ec[0];
    sat_set[SAT_FFE_OUT] = regbus.sat_ffe[0];
    sat_set[SAT_FFE_COEF] = regbus.sat_ffe[1];
    sat_set[SAT_DFE_OUT] = regbus.sat_dfe[0];
    sat_set[SAT_DFE_COEF] = regbus.sat_dfe[1];
    sat_set[SAT_TAIL] = regbus.sat_ec[1] || regbus.sat_dfe[2];
    sat_set[SAT_TR] = regbus.sat_tr;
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

  amq_regs_sticky #(
      .WIDTH(1)
  ) u_frame_error_flag (
      .clk  (clk),
      .rst_n(rst_n),
      .set  (regbus.ev_frame_error),
      .clear(frame_error_clear),
      .flags(frame_error_flag)
  );

  // Interrupt status
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LOCK_GAINED] = regbus.ev_lock_gained;
    irq_event[IRQ_LOCK_LOST] = regbus.ev_lock_lost;
    irq_event[IRQ_SIGNAL_LOST] = regbus.ev_signal_lost;
    irq_event[IRQ_RETRAIN] = regbus.ev_retrain;
    irq_event[IRQ_READY] = regbus.ev_ready;
    irq_event[IRQ_EC_CONVERGED] = regbus.ev_ec_converged;
    irq_event[IRQ_ECHO_TIMEOUT] = regbus.ev_echo_timeout;
    irq_event[IRQ_FRAME_ERROR] = regbus.ev_frame_error;
    irq_event[IRQ_SATURATION] = |sat_set;
    irq_event[IRQ_AGC_LIMIT] = regbus.ev_agc_limit;
    irq_event[IRQ_PHASE_DONE] = regbus.ev_phase_done;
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

  // Shadow capture and the TAP_DATA word
  amq_t1l_regs_shadow u_shadow (
      .clk          (clk),
      .rst_n        (rst_n),
      .capture      (shadow_capture),
      .ec_coef      (regbus.ec_coef),
      .ffe_coef     (regbus.ffe_coef),
      .dfe_coef     (regbus.dfe_coef),
      .ec_tail_gain (regbus.ec_tail_gain),
      .dfe_tail_gain(regbus.dfe_tail_gain),
      .level        (regbus.level),
      .mse          (regbus.mse),
      .tap_select   (tap_select),
      .tap_readback (tap_readback)
  );

  // Register bus. Restart and tap write act at the end of the access phase, so the units see
  // them in that same cycle. CTRL.FREEZE and the flush of a restart act only from the next
  // cycle, so the update stop drops the coefficient updates of the access cycle itself.
  assign regbus.cfg = config_q;
  assign regbus.restart = write_accept && restart_request;
  assign regbus.update_stop = write_accept &&
      (restart_request || (config_next.freeze && !config_q.freeze));
  assign regbus.tap_write = write_accept && tap_request;
  assign regbus.tap_index = tap_write_index_next;
  assign regbus.tap_data = tap_write_value_next;

endmodule
