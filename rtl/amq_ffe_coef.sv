// FFE coefficient bank

module amq_ffe_coef
  import amq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // preset load, every tap at once
    input  logic                         load,
    input  coef_t                        load_coef  [FFE_TAPS],
    // software write, one tap
    input  logic                         write,
    input  logic  [$clog2(FFE_TAPS)-1:0] write_tap,
    input  coef_t                        write_coef,
    // adaptation update, one tap
    input  logic                         update,
    input  logic  [$clog2(FFE_TAPS)-1:0] update_tap,
    input  coef_t                        update_coef,
    output coef_t                        coef       [FFE_TAPS]
);

  localparam int TAP_SELECT_W = $clog2(FFE_TAPS);

  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_tap
    logic  write_hit;
    logic  update_hit;
    logic  coef_enable;
    coef_t coef_next;

    assign write_hit   = write && (write_tap == TAP_SELECT_W'(k));
    assign update_hit  = update && (update_tap == TAP_SELECT_W'(k));
    assign coef_enable = load || write_hit || update_hit;

    // Select by priority: load, then write, then update
    always_comb begin
      if (load) coef_next = load_coef[k];
      else if (write_hit) coef_next = write_coef;
      else coef_next = update_coef;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) coef[k] <= '0;
      else if (coef_enable) coef[k] <= coef_next;
    end
  end

endmodule
