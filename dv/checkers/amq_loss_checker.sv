// Signal loss bound

module amq_loss_checker
  import amq_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input state_e state,
    input logic   signal_detect,
    input logic   ev_signal_lost
);

  // Signal detect lost outside IDLE reaches IDLE in the next cycle with its event
  a_signal_loss_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state != ST_IDLE && !signal_detect |=> state == ST_IDLE && ev_signal_lost);

  // A cycle without signal detect never leaves IDLE
  a_idle_without_signal :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == ST_IDLE && !signal_detect |=> state == ST_IDLE);

endmodule

bind amq_seq amq_loss_checker u_loss_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state),
    .signal_detect (ctrl.signal_detect),
    .ev_signal_lost(regbus.ev_signal_lost)
);
