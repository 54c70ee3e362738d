// T1L APB slave and interrupt invariants

module amq_t1l_regs_checker
  import amq_t1l_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic      [ APB_ADDR_W-1:0] paddr,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic      [ APB_DATA_W-1:0] pwdata,
    input logic      [            3:0] pstrb,
    input logic      [ APB_DATA_W-1:0] prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        irq,
    // register file internals
    input logic      [      IRQ_W-1:0] irq_status,
    input logic      [      IRQ_W-1:0] irq_enable,
    input logic      [      IRQ_W-1:0] irq_event,
    input logic      [      IRQ_W-1:0] irq_clear,
    input logic      [      SAT_W-1:0] sat_set,
    input logic      [      SAT_W-1:0] sat_clear,
    input logic      [      SAT_W-1:0] sat_flags,
    input logic                        frame_error_set,
    input logic                        frame_error_clear,
    input logic                        frame_error_flag,
    input cfg_t                        config_q,
    input logic                        write_accept,
    input logic                        mapped,
    input logic                        shadow_capture,
    input logic      [TAP_INDEX_W-1:0] tap_write_index,
    input logic      [ TAP_DATA_W-1:0] tap_write_value,
    input logic      [TAP_INDEX_W-1:0] tap_select,
    // unit side
    input logic                        tap_write,
    input logic      [TAP_INDEX_W-1:0] tap_index,
    input logic                        tap_write_ok,
    input logic                        restart,
    input logic                        update_stop,
    input ec_coef_t                    ec_coef          [   EC_TAPS],
    input ffe_coef_t                   ffe_coef         [  FFE_TAPS],
    input dfe_coef_t                   dfe_coef         [  DFE_TAPS],
    input logic      [ TAP_DATA_W-1:0] shadow_word      [TAP_LAST+1]
);

  localparam int REQUEST_W = APB_ADDR_W + 1 + APB_DATA_W + 4;

  logic                        setup_phase;
  logic                        access_phase;
  logic                        freeze_written;
  logic      [  REQUEST_W-1:0] request;
  logic      [  REQUEST_W-1:0] previous_request;
  logic                        previous_rst_n;
  logic                        previous_setup;
  logic                        previous_irq_pending;
  logic                        previous_tap_write_ok;
  logic                        previous_capture;
  logic                        previous_error_write;
  logic      [      IRQ_W-1:0] previous_irq_status;
  logic      [      IRQ_W-1:0] previous_irq_clear;
  logic      [      IRQ_W-1:0] previous_irq_event;
  logic      [      SAT_W-1:0] previous_sat_set;
  logic      [      SAT_W-1:0] previous_sat_flags;
  logic      [      SAT_W-1:0] previous_sat_clear;
  logic                        previous_frame_error_set;
  logic                        previous_frame_error_flag;
  logic                        previous_frame_error_clear;
  cfg_t                        previous_config;
  logic                        previous_write_accept;
  logic      [      IRQ_W-1:0] previous_irq_enable;
  logic      [TAP_INDEX_W-1:0] previous_tap_write_index;
  logic      [ TAP_DATA_W-1:0] previous_tap_write_value;
  logic      [TAP_INDEX_W-1:0] previous_tap_select;
  ec_coef_t                    previous_ec_coef           [ EC_TAPS];
  ffe_coef_t                   previous_ffe_coef          [FFE_TAPS];
  dfe_coef_t                   previous_dfe_coef          [DFE_TAPS];

  assign setup_phase = psel && !penable;
  assign access_phase = psel && penable && pready;
  assign request = {paddr, pwrite, pwdata, pstrb};
  assign freeze_written = ({paddr[APB_ADDR_W-1:2], 2'b00} == REG_CTRL) && pstrb[0] && pwdata[2];

  // Keep the previous cycle
  always_ff @(posedge clk) begin
    previous_rst_n <= rst_n;
    previous_setup <= setup_phase;
    previous_request <= request;
    previous_irq_pending <= |(irq_status & irq_enable);
    previous_tap_write_ok <= tap_write_ok;
    previous_capture <= shadow_capture;
    previous_error_write <= pslverr && pwrite;
    previous_irq_status <= irq_status;
    previous_irq_clear <= irq_clear;
    previous_irq_event <= irq_event;
    previous_sat_set <= sat_set;
    previous_sat_flags <= sat_flags;
    previous_sat_clear <= sat_clear;
    previous_frame_error_set <= frame_error_set;
    previous_frame_error_flag <= frame_error_flag;
    previous_frame_error_clear <= frame_error_clear;
    previous_config <= config_q;
    previous_write_accept <= write_accept;
    previous_irq_enable <= irq_enable;
    previous_tap_write_index <= tap_write_index;
    previous_tap_write_value <= tap_write_value;
    previous_tap_select <= tap_select;
    previous_ec_coef <= ec_coef;
    previous_ffe_coef <= ffe_coef;
    previous_dfe_coef <= dfe_coef;
  end

  // Hold pready low from the first edge in reset. This one runs in reset on purpose.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |=> pready);

  // Master side: access follows setup with the same request
  a_master_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> psel && penable);

  a_master_stable_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable |-> request == previous_request);

  // Error response only in an access phase, and known read data there
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access_phase);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && !pwrite |-> !$isunknown(
      prdata
  ) && !$isunknown(
      pslverr
  ));

  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase && !mapped |=> pslverr);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr && !pwrite |-> prdata == '0);

  // A failing access changes nothing
  a_error_no_action :
  assert property (@(posedge clk) disable iff (!rst_n)
    pslverr |-> !write_accept && !tap_write && !restart && !shadow_capture && (irq_clear == '0) &&
        (sat_clear == '0) && !frame_error_clear);

  a_error_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_error_write |-> (config_q == previous_config) && (irq_enable == previous_irq_enable) &&
        (tap_write_index == previous_tap_write_index) &&
        (tap_write_value == previous_tap_write_value) && (tap_select == previous_tap_select));

  // Configuration changes only on an accepted write
  a_config_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    config_q != previous_config |-> previous_write_accept);

  a_write_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_accept |-> access_phase && pwrite && previous_setup);

  // Stop the coefficient updates in the access cycle of a restart or of a write that sets
  // FREEZE, and in no other cycle
  a_update_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_stop == (restart || (write_accept && freeze_written && !config_q.freeze)));

  // Tap writes only when the setup phase saw adaptation stopped, and never past the level
  a_tap_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) tap_write |-> previous_tap_write_ok);

  a_tap_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap_write |-> tap_index <= TAP_INDEX_W'(TAP_LEVEL));

  // Events set their sticky bits, which fall only on a clear that no event meets
  a_irq_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_rst_n |-> (previous_irq_event & ~irq_status) == '0);

  a_irq_falls_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_rst_n |-> (previous_irq_status & ~irq_status & ~previous_irq_clear) == '0);

  a_sat_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_rst_n && (previous_sat_set != '0) |->
        ((previous_sat_set & ~sat_flags) == '0) && irq_status[IRQ_SATURATION]);

  a_sat_falls_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_rst_n |-> (previous_sat_flags & ~sat_flags & ~previous_sat_clear) == '0);

  a_frame_error_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_rst_n && previous_frame_error_set |->
        frame_error_flag && irq_status[IRQ_FRAME_ERROR]);

  a_frame_error_falls_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    previous_rst_n && previous_frame_error_flag && !frame_error_flag |->
        previous_frame_error_clear);

  // A capture takes the values from before any update at the same edge
  for (genvar k = 0; k < EC_TAPS; k++) begin : g_shadow_ec
    a_shadow_ec :
    assert property (@(posedge clk) disable iff (!rst_n)
      previous_capture |-> shadow_word[TAP_EC_BASE+k] == previous_ec_coef[k]);
  end

  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_shadow_ffe
    a_shadow_ffe :
    assert property (@(posedge clk) disable iff (!rst_n)
      previous_capture |-> shadow_word[TAP_FFE_BASE+k] == previous_ffe_coef[k]);
  end

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_shadow_dfe
    a_shadow_dfe :
    assert property (@(posedge clk) disable iff (!rst_n)
      previous_capture |-> shadow_word[TAP_DFE_BASE+k] == previous_dfe_coef[k]);
  end

  // Interrupt one cycle after the enabled status
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == previous_irq_pending);

endmodule

bind amq_t1l_regs amq_t1l_regs_checker u_regs_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (paddr),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .irq_status       (irq_status),
    .irq_enable       (irq_enable),
    .irq_event        (irq_event),
    .irq_clear        (irq_clear),
    .sat_set          (sat_set),
    .sat_clear        (sat_clear),
    .sat_flags        (sat_flags),
    .frame_error_set  (regbus.ev_frame_error),
    .frame_error_clear(frame_error_clear),
    .frame_error_flag (frame_error_flag),
    .config_q         (config_q),
    .write_accept     (write_accept),
    .mapped           (mapped),
    .shadow_capture   (shadow_capture),
    .tap_write_index  (tap_write_index),
    .tap_write_value  (tap_write_value),
    .tap_select       (tap_select),
    .tap_write        (regbus.tap_write),
    .tap_index        (regbus.tap_index),
    .tap_write_ok     (regbus.tap_write_ok),
    .restart          (regbus.restart),
    .update_stop      (regbus.update_stop),
    .ec_coef          (regbus.ec_coef),
    .ffe_coef         (regbus.ffe_coef),
    .dfe_coef         (regbus.dfe_coef),
    .shadow_word      (u_shadow.shadow_word)
);
