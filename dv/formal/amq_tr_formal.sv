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

  logic [PI_W-1:0] pi_code;
  logic [PI_W-1:0] code_last;
  logic [PI_W-1:0] code_change;
  logic            reset_seen;
  logic            armed;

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

  // Arm the check once the first reset has ended. The reset fill register has
  // no reset of its own, so a power-up pattern in it is outside this proof. The
  // harness's own flags start known, which a formal tool takes from the initial
  // block.
  initial begin
    reset_seen = 1'b0;
    armed      = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (rst_n && reset_seen) armed <= 1'b1;
    code_last <= pi_code;
  end

  assign code_change = pi_code - code_last;

  // Check one code per cycle at most, modulo 128, in reset and out of it
  always_comb begin
    if (armed) begin
      assert (code_change == PI_W'(0) || code_change == PI_W'(1) || code_change == {PI_W{1'b1}});
    end
  end

  // Reach a loop step and a walk step in a later reset
  always_comb begin
    if (armed) begin
      cover (rst_n && (code_change != '0));
      cover (!rst_n && (code_change != '0));
    end
  end

endmodule
