// Monitor probe

// Probe of the decision broadcast for the test library's monitor
module amq_startup_probe
  import amq_pkg::*;
(
    input logic   clk,
    input logic   valid,
    input eq_t    slicer_in,
    input level_t level
);

  always @(posedge clk)
    amq_test_lib_pkg::broadcast_take(valid, slicer_in, level);

endmodule

bind amq_eq amq_startup_probe u_startup_probe (
    .clk      (clk),
    .valid    (dec.valid),
    .slicer_in(dec.slicer_in),
    .level    (dec.level)
);
