// Timing recovery proof harness

module amq_tr_formal
  import amq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input sample_t                   x,
    input logic                      dec_valid,
    input symbol_t                   dec_symbol,
    input eq_t                       dec_error,
    input level_t                    dec_level,
    input logic                      dec_adapt_ok,
    input state_e                    state,
    input gear_e                     gear,
    input logic                      tr_hold_start,
    input logic                      tr_run,
    input logic                      tr_integrate,
    input logic                      preset_load,
    input logic    [    CLASS_W-1:0] preset_class,
    input logic                      init,
    input logic                      run_active,
    input cfg_t                      cfg,
    input logic                      tap_write,
    input logic    [TAP_INDEX_W-1:0] tap_index,
    input logic    [ TAP_DATA_W-1:0] tap_data
);

  amq_sample_if sample ();
  amq_dec_if dec ();
  amq_ctrl_if ctrl ();
  amq_reg_if regbus ();

  // Length of the first reset after power-up. The cover task keeps it short,
  // so that the steps after it are reached at a small depth.
`ifdef AMQ_COVER
  localparam int POWER_UP_RESET = 1;
`else
  localparam int POWER_UP_RESET = 2 * PI_RESET_CYCLES;
`endif
  localparam int COUNT_W = $clog2(2 * PI_RESET_CYCLES + 1);

  logic [           PI_W-1:0] pi_code;
  logic [           PI_W-1:0] code_last;
  logic [           PI_W-1:0] code_change;
  logic                       started;
  logic                       first_reset;
  logic [        COUNT_W-1:0] reset_cycles;
  logic                       jump;
  logic                       jumped;
  logic [        COUNT_W-1:0] walk;
  logic [PI_RESET_CYCLES-1:0] filled;
  logic [           PI_W-1:0] distance;

  // Drive the unit's inputs from free signals
  assign sample.x           = x;
  assign dec.valid          = dec_valid;
  assign dec.symbol         = dec_symbol;
  assign dec.error          = dec_error;
  assign dec.slicer_in      = '0;
  assign dec.erase          = 1'b0;
  assign dec.adapt_ok       = dec_adapt_ok;
  assign dec.level          = dec_level;
  assign ctrl.state         = state;
  assign ctrl.gear          = gear;
  assign ctrl.tr_hold_start = tr_hold_start;
  assign ctrl.tr_run        = tr_run;
  assign ctrl.tr_integrate  = tr_integrate;
  assign ctrl.preset_load   = preset_load;
  assign ctrl.preset_class  = preset_class;
  assign ctrl.init          = init;
  assign ctrl.run_active    = run_active;
  assign regbus.cfg         = cfg;
  assign regbus.tap_write   = tap_write;
  assign regbus.tap_index   = tap_index;
  assign regbus.tap_data    = tap_data;

  amq_tr u_tr (
      .clk    (clk),
      .rst_n  (rst_n),
      .sample (sample),
      .dec    (dec),
      .ctrl   (ctrl),
      .regbus (regbus),
      .pi_code(pi_code)
  );

  // Start from an unknown state of the unit, with the power-up reset held for
  // POWER_UP_RESET cycles. The harness's own flags start known, which a formal
  // tool takes from the initial block.
  initial begin
    started      = 1'b0;
    first_reset  = 1'b1;
    reset_cycles = '0;
    jumped       = 1'b0;
    walk         = '0;
  end

  always @(posedge clk) begin
    started   <= 1'b1;
    code_last <= pi_code;
    if (rst_n) first_reset <= 1'b0;
    if (first_reset && !rst_n && (reset_cycles != COUNT_W'(POWER_UP_RESET))) begin
      reset_cycles <= reset_cycles + 1'b1;
    end
    if (jump) jumped <= 1'b1;
    if (rst_n) walk <= '0;
    else if (walk != COUNT_W'(PI_RESET_CYCLES)) walk <= walk + 1'b1;
  end

  // Stages of the reset shift register that this reset has filled, and the
  // distance of the code from 0 along the shorter way
  assign filled = (walk >= COUNT_W'(PI_RESET_CYCLES)) ? '1 : ((PI_RESET_CYCLES'(1) << walk) - 1'b1);
  assign distance = pi_code[PI_W-1] ? -pi_code : pi_code;

  assign code_change = pi_code - code_last;
  assign jump = started &&
      !(code_change == PI_W'(0) || code_change == PI_W'(1) || code_change == {PI_W{1'b1}});

  always_comb begin
    if (first_reset && (reset_cycles < COUNT_W'(POWER_UP_RESET))) begin
      assume (!rst_n);
    end
  end

  // Check one code per cycle at most, modulo 128, in reset and out of it. The
  // one exception is a single jump to 0 within the first PI_RESET_CYCLES of
  // the power-up reset, which leaves at least as many reset cycles after it.
  always_comb begin
    if (started) begin
      assert (!jump || (first_reset && (pi_code == '0) && !jumped &&
                        (reset_cycles <= COUNT_W'(PI_RESET_CYCLES))));
    end
  end

  // Keep the induction lemmas: the walk fills the shift register from the
  // bottom, a later reset starts it empty, and the walk shortens the distance
  // to 0 by one code per cycle
  always_comb begin
    if (started) begin
      assert ((u_tr.u_limiter.reset_fill | ~filled) == '1);
      assert (first_reset || (u_tr.u_limiter.reset_fill == filled));
      assert ((pi_code == '0) || ((COUNT_W + 1)'(distance) + (COUNT_W + 1)'(walk) <=
                                  (COUNT_W + 1)'(PI_RESET_CYCLES)));
      assert (!(first_reset && jumped) || ((pi_code == '0) && (&u_tr.u_limiter.reset_fill)));
      assert (!first_reset || (walk == ((reset_cycles < COUNT_W'(PI_RESET_CYCLES)) ?
                                        reset_cycles : COUNT_W'(PI_RESET_CYCLES))));
      assert (!jumped || !first_reset || (reset_cycles != '0));
      assert (reset_cycles <= COUNT_W'(POWER_UP_RESET));
      assert (walk <= COUNT_W'(PI_RESET_CYCLES));
    end
  end

  // Reach the power-up jump, a loop step and a walk step in a later reset
  always_comb begin
    if (started) begin
      cover (jump);
      cover (!first_reset && rst_n && (code_change != '0));
      cover (!first_reset && !rst_n && (code_change != '0));
    end
  end

endmodule
