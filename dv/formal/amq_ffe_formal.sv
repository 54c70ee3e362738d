// FFE latency proof harness

module amq_ffe_formal
  import amq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input sample_t                     x,
    input logic                        dec_valid,
    input symbol_t                     dec_symbol,
    input eq_t                         dec_error,
    input logic                        dec_adapt_ok,
    input state_e                      state,
    input gear_e                       gear,
    input logic                        strobe,
    input logic                        adapt_eq,
    input logic                        preset_load,
    input logic      [    CLASS_W-1:0] preset_class,
    input tap_mask_t                   live_mask,
    input logic                        init,
    input cfg_t                        cfg,
    input logic                        tap_write,
    input logic      [TAP_INDEX_W-1:0] tap_index,
    input logic      [ TAP_DATA_W-1:0] tap_data
);

  localparam int PRODUCT_FULL_W = COEF_W + SAMPLE_W;
  localparam int PRODUCT_SHIFT = COEF_FRAC + SAMPLE_FRAC - EQ_FRAC;
  localparam int PRODUCT_W = PRODUCT_FULL_W - PRODUCT_SHIFT;
  localparam int SUM_W = FFE_CHAIN_W;
  localparam logic signed [PRODUCT_FULL_W-1:0] ROUND_HALF = PRODUCT_FULL_W'(1) << (PRODUCT_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] EQ_MAX = SUM_W'(2 ** (EQ_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] EQ_MIN = -SUM_W'(2 ** (EQ_W - 1));

  // Tap k needs its term k + 2 cycles after the term was formed
  localparam int DELAY_MAX = FFE_TAPS + 1;

  // After a reset in cycle 0 the products agree from cycle 2, partial sum k from
  // cycle 18 - k and the output from cycle 18
  localparam int SETTLE_CYCLES = FFE_TAPS + 2;

  amq_sample_if sample ();
  amq_eq_if eq_out ();
  amq_dec_if dec ();
  amq_ctrl_if ctrl ();
  amq_reg_if regbus ();

  logic signed [PRODUCT_W-1:0] term          [FFE_TAPS];
  logic signed [PRODUCT_W-1:0] history       [FFE_TAPS] [DELAY_MAX];
  logic signed [    SUM_W-1:0] expected_sum;
  eq_t                         expected;
  logic signed [PRODUCT_W-1:0] design_product[FFE_TAPS];
  logic        [          4:0] age;
  logic        [ FFE_TAPS-1:0] mask_last;

  // Drive the unit's inputs from free signals
  assign sample.x          = x;
  assign dec.valid         = dec_valid;
  assign dec.symbol        = dec_symbol;
  assign dec.slicer_in     = '0;
  assign dec.error         = dec_error;
  assign dec.erase         = 1'b0;
  assign dec.adapt_ok      = dec_adapt_ok;
  assign dec.level         = '0;
  assign ctrl.state        = state;
  assign ctrl.gear         = gear;
  assign ctrl.eq_gear      = gear;
  assign ctrl.strobe       = strobe;
  assign ctrl.adapt_eq     = adapt_eq;
  assign ctrl.preset_load  = preset_load;
  assign ctrl.preset_class = preset_class;
  assign ctrl.live_mask    = live_mask;
  assign ctrl.init         = init;
  assign regbus.cfg        = cfg;
  assign regbus.tap_write  = tap_write;
  assign regbus.tap_index  = tap_index;
  assign regbus.tap_data   = tap_data;

  amq_ffe u_ffe (
      .clk   (clk),
      .rst_n (rst_n),
      .sample(sample),
      .eq_out(eq_out),
      .dec   (dec),
      .ctrl  (ctrl),
      .regbus(regbus)
  );

  assign design_product = u_ffe.product;

  // Form the rounded term of every live tap from this cycle's coefficient and
  // sample. A dead tap's term is zero, and the cursor is always live.
  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_term
    logic                             live;
    sample_t                          operand;
    logic signed [PRODUCT_FULL_W-1:0] product;

    assign live    = (k == FFE_CURSOR) || live_mask[k];
    assign operand = live ? x : '0;
    assign product = regbus.ffe_coef[k] * operand + ROUND_HALF;
    assign term[k] = live ? PRODUCT_W'(product >>> PRODUCT_SHIFT) : '0;
  end

  // Delay every term in direct form
  always_ff @(posedge clk) begin
    for (int k = 0; k < FFE_TAPS; k++) begin
      history[k][0] <= term[k];
      for (int d = 1; d < DELAY_MAX; d++) history[k][d] <= history[k][d-1];
    end
  end

  // Add tap k's term from k + 2 cycles back and saturate. The sum runs from the
  // last tap down, in the order of the design's chain, because the solver then
  // meets the same additions. A sum that cannot overflow does not depend on the
  // order.
  always_comb begin
    expected_sum = '0;
    for (int k = FFE_TAPS - 1; k >= 0; k--) expected_sum = SUM_W'(history[k][k+1]) + expected_sum;
    if (expected_sum > EQ_MAX) expected = EQ_MAX[EQ_W-1:0];
    else if (expected_sum < EQ_MIN) expected = EQ_MIN[EQ_W-1:0];
    else expected = expected_sum[EQ_W-1:0];
  end

  // Count the cycles from the reset in cycle 0, up to the first output that
  // only holds terms formed after it
  initial age = '0;

  always @(posedge clk) begin
    if (age != 5'(SETTLE_CYCLES)) age <= age + 5'd1;
  end

  always_comb begin
    if (age == '0) assume (!rst_n);
  end

  // Check the output against the direct-form sum at the fixed latency
  always_comb begin
    if (age == 5'(SETTLE_CYCLES)) assert (eq_out.data == expected);
  end

  // Reach a checked output while taps are pruned and unpruned
  always_ff @(posedge clk) begin
    mask_last <= live_mask[FFE_TAPS-1:0];
  end

  always_comb begin
    if (age == 5'(SETTLE_CYCLES)) begin
      cover ((eq_out.data != '0) && (live_mask[FFE_TAPS-1:0] != mask_last) &&
             !live_mask[FFE_TAPS-1] && live_mask[0]);
    end
  end

  // The checks below are induction lemmas that keep the proof one cycle deep.
  // Every stage is active after the reset and stays active until the terms
  // that reach it were all formed after the reset.
  always_comb begin
    if (age == 5'd1) assert (&u_ffe.product_active);
  end

  // Check every product register against the term formed in the previous cycle,
  // and an idle product against zero
  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_product_lemma
    always_comb begin
      if (age >= 5'd2) begin
        assert (design_product[k] == history[k][0]);
        assert (u_ffe.product_active[k] || (history[k][0] == '0));
        assert (u_ffe.product_active[k] || (design_product[k] == '0));
      end
    end
  end

  // Check partial sum k against the terms of taps k to 15 that it holds
  for (genvar k = 1; k < FFE_TAPS; k++) begin : g_chain_lemma
    logic signed [SUM_W-1:0] partial;

    always_comb begin
      partial = '0;
      for (int j = FFE_TAPS - 1; j >= k; j--) partial = SUM_W'(history[j][j-k+1]) + partial;
    end

    always_comb begin
      if ((age != '0) && (age <= 5'(SETTLE_CYCLES - 1 - k))) assert (u_ffe.chain_active[k]);
      if (age >= 5'(SETTLE_CYCLES - k)) begin
        assert (u_ffe.chain[k] == partial);
        assert (u_ffe.chain_active[k] || (partial == '0));
        assert (u_ffe.chain_active[k] || (u_ffe.chain[k] == '0));
      end
    end
  end

endmodule
