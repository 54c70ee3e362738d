// Planted-fault test probes

// Probe of registers that the specification holds
module amq_mutant_probe
  import amq_pkg::*;
#(
    parameter int REGRESSOR_DELAY = BCAST_LAT - (FE_LAT + FFE_CURSOR + FFE_LAT) + 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input state_e                            state,
    input logic                              strobe,
    input logic        [        DWELL_W-1:0] symbols_in_state,
    input logic        [         2*EQ_W-2:0] square_held,
    input logic        [               15:0] reciprocal_held,
    input logic        [$clog2(LEVEL_W)-1:0] exponent_held,
    input logic                              level_zero_held,
    input logic        [          CELLS-1:0] running,
    input logic signed [         SINE_W-1:0] cos0            [REGRESSOR_DELAY],
    input logic signed [         SINE_W-1:0] sin0            [REGRESSOR_DELAY],
    input logic signed [         SINE_W-1:0] cos1            [REGRESSOR_DELAY],
    input logic signed [         SINE_W-1:0] sin1            [REGRESSOR_DELAY],
    input logic        [                1:0] sine_valid0,
    input logic        [                1:0] sine_valid1,
    input logic        [REGRESSOR_DELAY-1:0] regressor_valid0,
    input logic        [REGRESSOR_DELAY-1:0] regressor_valid1
);

  logic signed [                 SINE_W-1:0] cos_last            [CELLS] [REGRESSOR_DELAY];
  logic signed [                 SINE_W-1:0] sin_last            [CELLS] [REGRESSOR_DELAY];
  logic        [                        1:0] sine_valid_last     [CELLS];
  logic        [        REGRESSOR_DELAY-1:0] regressor_valid_last[CELLS];
  logic        [2*EQ_W+15+$clog2(LEVEL_W):0] mse_stage;
  logic        [2*EQ_W+15+$clog2(LEVEL_W):0] mse_last;
  logic        [                DWELL_W-1:0] count_last;
  state_e                                    state_last;
  state_e                                    state_before;
  logic        [                  CELLS-1:0] running_last;
  int unsigned                               since_reset;

  assign mse_stage = {square_held, reciprocal_held, exponent_held, level_zero_held};

  // Compare with the last cycle, leaving out the reset and the cycle after it
  always @(posedge clk) begin
    bit [CELLS-1:0] cell_changed;
    bit [CELLS-1:0] cell_freed;
    bit counter_changed;
    bit mse_changed;
    bit checking;

    checking = rst_n === 1'b1 && since_reset > 1;
    counter_changed = checking && state == state_last &&
        !(state inside {ST_BLIND, ST_TRACK}) && symbols_in_state !== count_last &&
        symbols_in_state !== '0;
    mse_changed = checking && (state_last inside {ST_IDLE, ST_AGC}) &&
        (state_before inside {ST_IDLE, ST_AGC}) && mse_stage !== mse_last;
    cell_changed[0] = sine_valid0 !== sine_valid_last[0] ||
        regressor_valid0 !== regressor_valid_last[0];
    cell_changed[1] = sine_valid1 !== sine_valid_last[1] ||
        regressor_valid1 !== regressor_valid_last[1];
    for (int k = 0; k < REGRESSOR_DELAY; k++) begin
      cell_changed[0] |= cos0[k] !== cos_last[0][k] || sin0[k] !== sin_last[0][k];
      cell_changed[1] |= cos1[k] !== cos_last[1][k] || sin1[k] !== sin_last[1][k];
    end
    for (int c = 0; c < CELLS; c++) begin
      cell_changed[c] &= checking && !running_last[c];
      cell_freed[c] = checking && running_last[c] && !running[c];
    end
    amq_tests_mutant_pkg::probe_take(counter_changed, mse_changed, strobe === 1'b1,
                                     running & {CELLS{checking}}, cell_changed, cell_freed);

    since_reset <= (rst_n === 1'b1) ? since_reset + 1 : 0;
    count_last <= symbols_in_state;
    state_before <= state_last;
    state_last <= state;
    mse_last <= mse_stage;
    running_last <= running;
    sine_valid_last[0] <= sine_valid0;
    sine_valid_last[1] <= sine_valid1;
    regressor_valid_last[0] <= regressor_valid0;
    regressor_valid_last[1] <= regressor_valid1;
    for (int k = 0; k < REGRESSOR_DELAY; k++) begin
      cos_last[0][k] <= cos0[k];
      sin_last[0][k] <= sin0[k];
      cos_last[1][k] <= cos1[k];
      sin_last[1][k] <= sin1[k];
    end
  end

endmodule

bind amq_eq amq_mutant_probe u_mutant_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .state           (u_seq.state),
    .strobe          (u_seq.ctrl.strobe),
    .symbols_in_state(u_seq.symbols_in_state),
    .square_held     (u_dfe.u_mse.square_held),
    .reciprocal_held (u_dfe.u_mse.reciprocal_held),
    .exponent_held   (u_dfe.u_mse.exponent_held),
    .level_zero_held (u_dfe.u_mse.level_zero_held),
    .running         ({u_rfi.g_cell[1].u_cell.running, u_rfi.g_cell[0].u_cell.running}),
    .cos0            (u_rfi.g_cell[0].u_cell.regressor_cos),
    .sin0            (u_rfi.g_cell[0].u_cell.regressor_sin),
    .cos1            (u_rfi.g_cell[1].u_cell.regressor_cos),
    .sin1            (u_rfi.g_cell[1].u_cell.regressor_sin),
    .sine_valid0     (u_rfi.g_cell[0].u_cell.sine_valid),
    .sine_valid1     (u_rfi.g_cell[1].u_cell.sine_valid),
    .regressor_valid0(u_rfi.g_cell[0].u_cell.regressor_valid),
    .regressor_valid1(u_rfi.g_cell[1].u_cell.regressor_valid)
);
