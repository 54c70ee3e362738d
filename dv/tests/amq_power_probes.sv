// Power test probes

// Probe of the design's enables
module amq_power_probe
  import amq_pkg::*;
(
    input logic                     clk,
    input state_e                   state,
    input tap_mask_t                live_mask,
    input logic      [FFE_TAPS-1:0] ffe_live,
    input logic                     strobe,
    input logic      [FFE_TAPS-1:0] ffe_update,
    input logic      [DFE_TAPS-1:0] dfe_update,
    input logic                     level_update,
    input logic                     blw_update,
    input logic      [   CELLS-1:0] weight_update,
    input logic                     prune_pass,
    input logic                     policy_done,
    input logic                     check_end,
    input logic                     check_fail,
    input logic      [   CELLS-1:0] cell_pullin,
    input logic                     agc_step,
    input logic                     excluded,
    input logic                     hold,
    input logic                     irq,
    input mse_t                     mse,
    input freq_t                    tone0_freq,
    input freq_t                    tone1_freq,
    input coef_t                    ffe_coef    [FFE_TAPS],
    input dfe_coef_t                dfe_coef    [DFE_TAPS],
    input level_t                   level
);

  amq_tests_power_pkg::probe_t sample;

  always_comb begin
    sample.state = state;
    sample.live_mask = live_mask;
    sample.ffe_live = ffe_live;
    sample.strobe = strobe;
    sample.ffe_update = ffe_update;
    sample.dfe_update = dfe_update;
    sample.level_update = level_update;
    sample.blw_update = blw_update;
    sample.weight_update = weight_update;
    sample.prune_pass = prune_pass;
    sample.policy_done = policy_done;
    sample.check_end = check_end;
    sample.check_fail = check_fail;
    sample.cell_pullin = cell_pullin;
    sample.agc_step = agc_step;
    sample.excluded = excluded;
    sample.hold = hold;
    sample.irq = irq;
    sample.mse = mse;
    sample.tone0_freq = tone0_freq;
    sample.tone1_freq = tone1_freq;
    for (int k = 0; k < FFE_TAPS; k++) sample.ffe_coef[k] = ffe_coef[k];
    for (int k = 0; k < DFE_TAPS; k++) sample.dfe_coef[k] = dfe_coef[k];
    sample.level = level;
  end

  always @(posedge clk) amq_tests_power_pkg::probe_take(sample);

endmodule

bind amq_eq amq_power_probe u_power_probe (
    .clk         (clk),
    .state       (u_seq.state),
    .live_mask   (u_seq.ctrl.live_mask),
    .ffe_live    (u_ffe.tap_live),
    .strobe      (u_seq.ctrl.strobe),
    .ffe_update  (u_ffe.coef_update),
    .dfe_update  (u_dfe.u_coef.tap_update),
    .level_update(u_dfe.u_coef.level_update),
    .blw_update  (u_fe.u_blw.blw_update),
    .weight_update({
      u_rfi.g_cell[1].u_cell.gradient_valid && u_rfi.g_cell[1].u_cell.running,
      u_rfi.g_cell[0].u_cell.gradient_valid && u_rfi.g_cell[0].u_cell.running
    }),
    .prune_pass  (u_seq.prune_pass),
    .policy_done (u_seq.prune_done),
    .check_end   (u_seq.u_prune.check_end),
    .check_fail  (u_seq.u_prune.check_fail),
    .cell_pullin (u_seq.ctrl.cell_pullin),
    .agc_step    (u_seq.ctrl.agc_step),
    .excluded    (u_seq.ctrl.burst),
    .hold        (u_tr.regbus.tr_hold),
    .irq         (irq),
    .mse         (mse),
    .tone0_freq  (tone0_freq),
    .tone1_freq  (tone1_freq),
    .ffe_coef    (u_ffe.coef),
    .dfe_coef    (u_dfe.coef),
    .level       (u_dfe.level)
);
