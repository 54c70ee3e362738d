// FFE coefficient bank

module amq_ffe_coef
  import amq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // preset load, every tap at once
    input  logic                               load,
    input  coef_t                              load_coef [FFE_TAPS],
    // software write, one tap
    input  logic                               write,
    input  logic        [$clog2(FFE_TAPS)-1:0] write_tap,
    input  coef_t                              write_coef,
    // adaptation update, one-hot over the taps
    input  logic        [        FFE_TAPS-1:0] update,
    input  logic signed [       FFE_ACC_W-1:0] update_acc,
    output logic signed [       FFE_ACC_W-1:0] acc       [FFE_TAPS],
    output coef_t                              coef      [FFE_TAPS]
);

  localparam int TAP_SELECT_W = $clog2(FFE_TAPS);

  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_tap
    logic                        write_hit;
    logic                        acc_enable;
    logic signed [FFE_ACC_W-1:0] acc_next;

    assign write_hit  = write && (write_tap == TAP_SELECT_W'(k));
    assign acc_enable = load || write_hit || update[k];

    // Select by priority: load, then write, then update. A loaded or written
    // value starts with a clear fraction.
    always_comb begin
      if (load) acc_next = {load_coef[k], FFE_ACC_EXT'(0)};
      else if (write_hit) acc_next = {write_coef, FFE_ACC_EXT'(0)};
      else acc_next = update_acc;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) acc[k] <= '0;
      else if (acc_enable) acc[k] <= acc_next;
    end

    // Use the top bits, which truncates the fraction toward minus infinity
    assign coef[k] = acc[k][FFE_ACC_W-1-:COEF_W];
  end

endmodule
