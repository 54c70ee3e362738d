// MLT-3 order check

module amq_dfe_order
  import amq_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    valid,
    input  symbol_t symbol,
    output logic    violation
);

  symbol_t previous;
  symbol_t last_outer;
  logic    outer;
  logic    history_enable;

  assign outer = symbol != SYM_ZERO;

  // Flag a jump between +1 and -1, or a return to the last outer level across zeros
  always_comb begin
    if (!valid || !outer || (symbol == previous)) begin
      violation = 1'b0;
    end else if (previous != SYM_ZERO) begin
      violation = 1'b1;
    end else begin
      violation = symbol == last_outer;
    end
  end

  // Keep the previous and the last outer decision, forget both outside valid symbols
  assign history_enable = valid || (previous != SYM_ZERO) || (last_outer != SYM_ZERO);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous   <= SYM_ZERO;
      last_outer <= SYM_ZERO;
    end else if (history_enable) begin
      previous <= valid ? symbol : SYM_ZERO;
      if (!valid) last_outer <= SYM_ZERO;
      else if (outer) last_outer <= symbol;
    end
  end

endmodule
