// Timing phase detector

module amq_tr_detector
  import amq_pkg::*;
#(
    parameter int Z_W    = 16,
    parameter int Z_FRAC = 11
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic                     ignore,
    input  sample_t                  x,
    input  logic                     dec_valid,
    input  symbol_t                  dec_symbol,
    input  logic                     dec_adapt_ok,
    input  logic                     dec_small,
    input  logic                     small_only,
    input  logic        [BETA_W-1:0] beta,
    output logic signed [   Z_W-1:0] z,
    output logic                     z_valid
);

  // The broadcast of symbol m arrives ERROR_DELAY cycles after x(m). The ring
  // delays x by one cycle less, and the register behind it makes up the rest.
  localparam int RING_DEPTH = ERROR_DELAY - 1;
  localparam int POINTER_W = $clog2(RING_DEPTH);
  localparam int FILL_CYCLES = ERROR_DELAY + 1;
  localparam int FILL_W = $clog2(FILL_CYCLES + 1);
  localparam int X_ALIGN = Z_FRAC - SAMPLE_FRAC;
  localparam int PRODUCT_W = BETA_W + 1 + SAMPLE_W;
  localparam int PRODUCT_SHIFT = BETA_FRAC + SAMPLE_FRAC - Z_FRAC;
  localparam int BIAS_W = PRODUCT_W - PRODUCT_SHIFT;
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << (PRODUCT_SHIFT - 1);

  logic                        advance;
  logic        [   FILL_W-1:0] fill;
  logic                        fill_enable;
  logic                        primed;

  sample_t                     ring            [RING_DEPTH];
  logic        [POINTER_W-1:0] pointer;
  sample_t                     x_aligned;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] product_rounded;

  sample_t                     x_main;
  sample_t                     x_last;
  logic signed [   BIAS_W-1:0] bias;
  symbol_t                     symbol_last;
  logic                        small_last;

  logic signed [      Z_W-1:0] main_term;
  logic signed [      Z_W-1:0] last_term;
  logic signed [      Z_W-1:0] bias_term;
  logic signed [      Z_W-1:0] z_sum;
  logic                        use_symbol;

  // Stop the sample pipeline while the loop is off, in a hold or in a long run
  assign advance = enable && !ignore;

  // Count the restart fill. Until it is complete the ring and the taps behind
  // it still hold samples from before the stop.
  assign primed = fill == FILL_W'(FILL_CYCLES);
  assign fill_enable = advance ? !primed : (fill != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) fill <= '0;
    else if (fill_enable) fill <= advance ? fill + 1'b1 : '0;
  end

  // Write one ring entry per running cycle
  always_ff @(posedge clk) begin
    if (!rst_n) pointer <= '0;
    else if (advance) pointer <= (pointer == POINTER_W'(RING_DEPTH - 1)) ? '0 : pointer + 1'b1;
  end

  for (genvar k = 0; k < RING_DEPTH; k++) begin : g_ring
    always_ff @(posedge clk) begin
      if (advance && pointer == POINTER_W'(k)) ring[k] <= x;
    end
  end

  // Read the oldest entry before it is overwritten
  assign x_aligned = ring[pointer];

  // Scale x(m) by beta, round to the detector grid
  assign product = $signed({1'b0, beta}) * x_aligned;
  assign product_rounded = product + ROUND_HALF;

  always_ff @(posedge clk) begin
    if (advance) begin
      x_main      <= x_aligned;
      x_last      <= x_main;
      bias        <= BIAS_W'(product_rounded >>> PRODUCT_SHIFT);
      symbol_last <= dec_symbol;
      small_last  <= dec_small;
    end
  end

  // Form the three terms, each a sign choice on a ternary symbol
  always_comb begin
    case (symbol_last)
      SYM_POS: main_term = Z_W'($signed(x_main)) <<< X_ALIGN;
      SYM_NEG: main_term = -(Z_W'($signed(x_main)) <<< X_ALIGN);
      default: main_term = '0;
    endcase

    case (dec_symbol)
      SYM_POS: begin
        last_term = Z_W'($signed(x_last)) <<< X_ALIGN;
        bias_term = bias;
      end
      SYM_NEG: begin
        last_term = -(Z_W'($signed(x_last)) <<< X_ALIGN);
        bias_term = -bias;
      end
      default: begin
        last_term = '0;
        bias_term = '0;
      end
    endcase
  end

  // The sum stays below 16 in magnitude, so s4.11 holds it without clipping
  assign z_sum = main_term - last_term - bias_term;
  assign use_symbol = advance && primed && dec_valid && dec_adapt_ok &&
      (!small_only || (dec_small && small_last));

  always_ff @(posedge clk) begin
    if (use_symbol) z <= z_sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) z_valid <= 1'b0;
    else z_valid <= use_symbol;
  end

endmodule
