// Tone canceller stage

module amq_rfi
  import amq_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    amq_eq_if.sink       eq_in,
    amq_eq_if.source     eq_out,
    amq_dec_if.sink      dec,
    amq_ctrl_if.rfi      ctrl,
    amq_reg_if.rfi       regbus,
    output logic [NCO_W-1:0] tone0_freq,
    output logic         tone0_lock,
    output logic [NCO_W-1:0] tone1_freq,
    output logic         tone1_lock
);

  // Canceller output stage. The tone cells are not built yet, so the stage
  // passes the FFE output through its register unchanged.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_out.data <= '0;
    end else begin
      eq_out.data <= eq_in.data;
    end
  end

  // Cell status while no cell exists
  assign tone0_freq = '0;
  assign tone0_lock = 1'b0;
  assign tone1_freq = '0;
  assign tone1_lock = 1'b0;
  assign ctrl.cell_pullin = '0;
  assign regbus.sat_rfi = 1'b0;
  assign regbus.tone_lock = '0;
  assign regbus.tone_busy = '0;
  assign regbus.tone_track = '0;
  assign regbus.ev_tone_acquired = '0;
  assign regbus.ev_tone_lost = '0;

  for (genvar index = 0; index < CELLS; index++) begin : g_cell
    assign regbus.tone_freq[index] = '0;
    assign regbus.tone_weight_re[index] = '0;
    assign regbus.tone_weight_im[index] = '0;
  end

endmodule
