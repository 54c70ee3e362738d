// APB slave and interrupt invariants

module amq_regs_checker
  import amq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic [     IRQ_W-1:0] irq_status,
    input logic [     IRQ_W-1:0] irq_enable
);

  localparam int REQUEST_W = APB_ADDR_W + 1 + APB_DATA_W + 4;

  logic                 setup_phase;
  logic                 access_phase;
  logic [REQUEST_W-1:0] request;
  logic [REQUEST_W-1:0] previous_request;
  logic                 previous_rst_n;
  logic                 previous_irq_pending;
  logic                 response_known;

  assign setup_phase = psel && !penable;
  assign access_phase = psel && penable && pready;
  assign request = {paddr, pwrite, pwdata, pstrb};
  assign response_known = !$isunknown(pslverr) && (pwrite || !$isunknown(prdata));

  // Keep the previous cycle
  always_ff @(posedge clk) begin
    previous_rst_n <= rst_n;
    previous_request <= request;
    previous_irq_pending <= |(irq_status & irq_enable);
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

  // Interrupt one cycle after the enabled status
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == previous_irq_pending);

endmodule

bind amq_regs amq_regs_checker u_regs_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .paddr     (paddr),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .irq       (irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable)
);
