// Timing recovery checker

module amq_tr_checker
  import amq_pkg::*;
#(
    parameter int LEAD_W = PI_FRAC + 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tr_en,
    input logic                          tr_run,
    input logic        [            7:0] interval,
    input logic                          hold_start,
    input logic        [           15:0] hold_len,
    input logic                          hold,
    input logic                          run_active,
    input gear_e                         gear,
    input eq_t                           dec_error,
    input level_t                        dec_level,
    input logic                          preset_load,
    input logic        [    CLASS_W-1:0] preset_class,
    input logic                          tap_write,
    input logic        [TAP_INDEX_W-1:0] tap_index,
    input logic        [     BETA_W-1:0] beta_data,
    input logic        [     BETA_W-1:0] beta,
    input logic        [       PI_W-1:0] pi_code,
    input logic        [       PI_W-1:0] regbus_pi_code,
    input logic signed [  TR_FREQ_W-1:0] frequency,
    input logic signed [     LEAD_W-1:0] lead
);

  localparam logic signed [TR_FREQ_W-1:0] FREQ_BOUND = TR_FREQ_W'(1) <<< (TR_FREQ_FRAC - 4);
  localparam int FREE_W = LEAD_W + 2;
  localparam logic signed [FREE_W-1:0] LEAD_MAX = FREE_W'({1'b0, {(LEAD_W - 1) {1'b1}}});
  localparam logic signed [FREE_W-1:0] LEAD_MIN = -LEAD_MAX - 1;

  logic                        running;
  logic                        started;
  logic                        first_reset;
  logic                        rst_n_last;
  logic        [     PI_W-1:0] code_last;
  logic        [     PI_W-1:0] code_change;
  logic                        code_known;
  logic                        code_step_legal;
  logic        [          7:0] interval_last;
  logic        [          7:0] since_change;
  logic                        gap_legal;
  logic        [         15:0] hold_remaining;
  logic                        beta_write;
  logic        [   BETA_W-1:0] beta_expected;
  logic signed [   LEAD_W-1:0] lead_last;
  logic signed [TR_FREQ_W-1:0] frequency_last;
  logic signed [   FREE_W-1:0] code_step;
  logic signed [   FREE_W-1:0] free_sum;
  logic signed [   LEAD_W-1:0] lead_free;
  logic                        free_running;
  logic        [     EQ_W-1:0] error_size;
  logic        [       EQ_W:0] error_bound;
  logic                        error_small;
  logic                        error_small_last;
  logic                        large_pair;

  assign running    = tr_en && tr_run;
  assign beta_write = tap_write && tap_index == TAP_INDEX_W'(TAP_BETA);

  // Keep last cycle's values from the first edge on, reset or not
  initial begin
    started     = 1'b0;
    first_reset = 1'b1;
  end

  always @(posedge clk) begin
    started          <= 1'b1;
    rst_n_last       <= rst_n;
    code_last        <= pi_code;
    interval_last    <= interval;
    lead_last        <= lead;
    frequency_last   <= frequency;
    error_small_last <= error_small;
    if (rst_n) first_reset <= 1'b0;
  end

  assign code_change = pi_code - code_last;
  assign code_known = started && !$isunknown(code_last) && !$isunknown(pi_code);
  // Allow the one power-up jump to 0 inside the first reset
  assign code_step_legal = (code_change inside {PI_W'(0), PI_W'(1), {PI_W{1'b1}}}) ||
      (first_reset && !rst_n_last && (pi_code == '0));

  // Count cycles since pi_code last moved outside reset
  always @(posedge clk) begin
    if (!rst_n) since_change <= '0;
    else if (code_change != '0) since_change <= '0;
    else if (since_change != '1) since_change <= since_change + 1'b1;
  end

  assign gap_legal = 9'(since_change) + 9'd1 >= 9'(interval_last);

  // Follow the hold length independently
  always @(posedge clk) begin
    if (!rst_n) hold_remaining <= '0;
    else if (hold_start) hold_remaining <= hold_len;
    else if (hold_remaining != '0) hold_remaining <= hold_remaining - 1'b1;
  end

  // Phase without a detector update: the frequency turn less the PI step taken
  always_comb begin
    if (code_change == PI_W'(1)) code_step = FREE_W'(1) <<< PI_FRAC;
    else if (code_change == {PI_W{1'b1}}) code_step = -(FREE_W'(1) <<< PI_FRAC);
    else code_step = '0;
  end

  assign free_sum = FREE_W'(lead_last) + FREE_W'(frequency_last >>> (TR_FREQ_FRAC - PI_FRAC)) -
      code_step;

  always_comb begin
    if (free_sum > LEAD_MAX) lead_free = LEAD_W'(LEAD_MAX);
    else if (free_sum < LEAD_MIN) lead_free = LEAD_W'(LEAD_MIN);
    else lead_free = LEAD_W'(free_sum);
  end

  assign free_running = frequency == frequency_last && lead == lead_free;

  // Pair of broadcasts with an error of 3/8 of the level or more
  assign error_size   = dec_error[EQ_W-1] ? EQ_W'(-dec_error) : EQ_W'(dec_error);
  assign error_bound  = (EQ_W + 1)'(dec_level / 4) + (EQ_W + 1)'(dec_level / 8);
  assign error_small  = (EQ_W + 1)'(error_size) < error_bound;
  assign large_pair   = gear == GEAR_TRACK && !(error_small && error_small_last);

  // Predict beta: preset first, then a software write, else kept
  always @(posedge clk) begin
    if (preset_load) beta_expected <= amq_preset_pkg::PRESET_BETA[preset_class];
    else if (beta_write) beta_expected <= beta_data;
    else beta_expected <= beta;
  end

  // One code per cycle at most, modulo 128, reset included
  a_pi_single_step :
  assert property (@(posedge clk) code_known |-> code_step_legal);

  // Code 0 once the minimum reset width has passed
  a_pi_zero_after_reset :
  assert property (@(posedge clk) !rst_n [* RESET_MIN_CYCLES] |=> pi_code == '0);

  // Steps at least the interval apart
  a_pi_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last && code_change != '0 |-> gap_legal);

  // Code and frequency freeze while the loop is off
  a_pi_holds_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> $stable(pi_code));

  a_frequency_holds_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> $stable(frequency));

  // A hold or a flagged long run takes no detector update, and the frequency
  // still turns the phase
  a_no_update_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) running && hold |=> free_running);

  a_no_update_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) running && run_active |=> free_running);

  // The tracking gear drops the update of a symbol in such a pair
  a_no_update_unsafe :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && started && large_pair ##2 running |=> free_running);

  a_frequency_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      frequency <= FREQ_BOUND && frequency >= -FREQ_BOUND);

  // Hold status follows its start pulse and length
  a_hold_status :
  assert property (@(posedge clk) disable iff (!rst_n) hold == (hold_remaining != '0));

  a_beta :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_last |-> beta == beta_expected);

  a_regbus_code :
  assert property (@(posedge clk) disable iff (!rst_n) regbus_pi_code == pi_code);

endmodule

bind amq_tr amq_tr_checker #(
    .LEAD_W(TR_LEAD_W)
) u_tr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .tr_en         (regbus.cfg.tr_en),
    .tr_run        (ctrl.tr_run),
    .interval      (regbus.cfg.tr_interval),
    .hold_start    (ctrl.tr_hold_start),
    .hold_len      (regbus.cfg.tr_hold_len),
    .hold          (regbus.tr_hold),
    .run_active    (ctrl.run_active),
    .gear          (ctrl.gear),
    .dec_error     (dec.error),
    .dec_level     (dec.level),
    .preset_load   (ctrl.preset_load),
    .preset_class  (ctrl.preset_class),
    .tap_write     (regbus.tap_write),
    .tap_index     (regbus.tap_index),
    .beta_data     (regbus.tap_data[BETA_W-1:0]),
    .beta          (regbus.beta),
    .pi_code       (pi_code),
    .regbus_pi_code(regbus.pi_code),
    .frequency     (u_loop.frequency),
    .lead          (u_loop.lead)
);
