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
    input logic                      dec_adapt_ok,
    input state_e                    state,
    input gear_e                     gear,
    input logic                      tr_hold_start,
    input logic                      tr_run,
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

  // First reset after power-up, and the latest cycle of it that may force the code
  localparam int POWER_UP_RESET = 2 * PI_RESET_CYCLES;
  localparam int COUNT_W = $clog2(POWER_UP_RESET + 1);

  logic [   PI_W-1:0] pi_code;
  logic [   PI_W-1:0] code_last;
  logic [   PI_W-1:0] code_change;
  logic               started;
  logic               first_reset;
  logic [COUNT_W-1:0] reset_cycles;
  logic               jump;
  logic               jumped;

  // Drive the unit's inputs from free signals
  assign sample.x           = x;
  assign dec.valid          = dec_valid;
  assign dec.symbol         = dec_symbol;
  assign dec.error          = dec_error;
  assign dec.slicer_in      = '0;
  assign dec.erase          = 1'b0;
  assign dec.adapt_ok       = dec_adapt_ok;
  assign dec.level          = '0;
  assign ctrl.state         = state;
  assign ctrl.gear          = gear;
  assign ctrl.tr_hold_start = tr_hold_start;
  assign ctrl.tr_run        = tr_run;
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
  end

  always @(posedge clk) begin
    started   <= 1'b1;
    code_last <= pi_code;
    if (rst_n) first_reset <= 1'b0;
    if (first_reset && !rst_n && (reset_cycles != COUNT_W'(POWER_UP_RESET))) begin
      reset_cycles <= reset_cycles + 1'b1;
    end
    if (jump) jumped <= 1'b1;
  end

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

  // Reach the power-up jump, a loop step and a walk step in a later reset
  always_comb begin
    if (started) begin
      cover (jump);
      cover (!first_reset && rst_n && (code_change != '0));
      cover (!first_reset && !rst_n && (code_change != '0));
    end
  end

endmodule
