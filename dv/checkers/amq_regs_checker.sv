// APB slave and interrupt invariants

module amq_regs_checker
  import amq_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [APB_ADDR_W-1:0] paddr,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic      [APB_DATA_W-1:0] pwdata,
    input logic      [           3:0] pstrb,
    input logic      [APB_DATA_W-1:0] prdata,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       irq,
    input logic      [     IRQ_W-1:0] irq_status,
    input logic      [     IRQ_W-1:0] irq_enable,
    // register file internals
    input logic      [     IRQ_W-1:0] irq_event,
    input logic      [     IRQ_W-1:0] irq_clear,
    input logic      [     SAT_W-1:0] sat_set,
    input logic      [     SAT_W-1:0] sat_clear,
    input logic      [     SAT_W-1:0] sat_flags,
    input cfg_t                       config_q,
    input logic                       write_accept,
    input logic                       mapped,
    input logic                       shadow_capture,
    input coef_t                      ffe_coef      [FFE_TAPS],
    input coef_t                      shadow_ffe    [FFE_TAPS],
    input dfe_coef_t                  dfe_coef      [DFE_TAPS],
    input dfe_coef_t                  shadow_dfe    [DFE_TAPS],
    input logic                       tap_write,
    input logic                       tap_write_ok
);

  localparam int REQUEST_W = APB_ADDR_W + 1 + APB_DATA_W + 4;

  logic                      setup_phase;
  logic                      access_phase;
  logic      [REQUEST_W-1:0] request;
  logic      [REQUEST_W-1:0] previous_request;
  logic                      previous_rst_n;
  logic                      previous_irq_pending;
  logic                      response_known;
  logic      [    IRQ_W-1:0] previous_irq_status;
  logic      [    IRQ_W-1:0] previous_irq_clear;
  logic      [    IRQ_W-1:0] previous_irq_event;
  logic      [    SAT_W-1:0] previous_sat_set;
  logic      [    SAT_W-1:0] previous_sat_flags;
  logic      [    SAT_W-1:0] previous_sat_clear;
  cfg_t                      previous_config;
  logic                      previous_write_accept;
  logic                      previous_capture;
  logic                      previous_tap_write_ok;
  coef_t                     previous_ffe_coef     [FFE_TAPS];
  dfe_coef_t                 previous_dfe_coef     [DFE_TAPS];

  assign setup_phase = psel && !penable;
  assign access_phase = psel && penable && pready;
  assign request = {paddr, pwrite, pwdata, pstrb};
  assign response_known = !$isunknown(pslverr) && (pwrite || !$isunknown(prdata));

  // Keep the previous cycle
  always_ff @(posedge clk) begin
    previous_rst_n <= rst_n;
    previous_request <= request;
    previous_irq_pending <= |(irq_status & irq_enable);
    previous_irq_status <= irq_status;
    previous_irq_clear <= irq_clear;
    previous_irq_event <= irq_event;
    previous_sat_set <= sat_set;
    previous_sat_flags <= sat_flags;
    previous_sat_clear <= sat_clear;
    previous_config <= config_q;
    previous_write_accept <= write_accept;
    previous_capture <= shadow_capture;
    previous_tap_write_ok <= tap_write_ok;
    previous_ffe_coef <= ffe_coef;
    previous_dfe_coef <= dfe_coef;
  end

  // Hold pready low through reset. This one runs in reset on purpose.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) previous_rst_n |-> pready);

  // Error response only in the access phase
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase |-> response_known);

  // Master side: access follows setup with the same request
  a_master_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> psel && penable);

  a_master_stable_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable |-> request == previous_request);

  // Unmapped addresses answer with an error
  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase && !mapped |=> pslverr);

  // Configuration changes only on an accepted write
  a_config_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    config_q != previous_config |-> previous_write_accept);

  // Tap writes only while the setup phase saw them allowed
  a_tap_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) tap_write |-> previous_tap_write_ok);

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

  // A capture takes the taps from before any update at the same edge
  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_shadow_ffe
    a_shadow_ffe :
    assert property (@(posedge clk) disable iff (!rst_n)
      previous_capture |-> shadow_ffe[k] == previous_ffe_coef[k]);
  end

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_shadow_dfe
    a_shadow_dfe :
    assert property (@(posedge clk) disable iff (!rst_n)
      previous_capture |-> shadow_dfe[k] == previous_dfe_coef[k]);
  end

  // Interrupt one cycle after the enabled status
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == previous_irq_pending);

endmodule

bind amq_regs amq_regs_checker u_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .irq_status    (irq_status),
    .irq_enable    (irq_enable),
    .irq_event     (irq_event),
    .irq_clear     (irq_clear),
    .sat_set       (sat_set),
    .sat_clear     (sat_clear),
    .sat_flags     (sat_flags),
    .config_q      (config_q),
    .write_accept  (write_accept),
    .mapped        (mapped),
    .shadow_capture(shadow_capture),
    .ffe_coef      (regbus.ffe_coef),
    .shadow_ffe    (shadow_ffe),
    .dfe_coef      (regbus.dfe_coef),
    .shadow_dfe    (shadow_dfe),
    .tap_write     (regbus.tap_write),
    .tap_write_ok  (regbus.tap_write_ok)
);
