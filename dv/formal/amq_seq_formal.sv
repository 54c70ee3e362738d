// Sequencer retrain and signal loss proof harness

module amq_seq_formal
  import amq_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          dec_valid,
    input symbol_t                       dec_symbol,
    input logic                          signal_detect,
    input logic                          agc_settled,
    input logic                          agc_step,
    input logic                          run_active,
    input logic                          blw_fast,
    input logic                          burst,
    input logic                          order_violation,
    input logic    [          CELLS-1:0] cell_pullin,
    input cfg_t                          cfg,
    input logic                          restart,
    input logic    [FFE_TAPS*COEF_W-1:0] ffe_coef_flat,
    input logic    [ DFE_TAPS*DFE_W-1:0] dfe_coef_flat,
    input mse_t                          mse,
    input level_t                        level,
    input logic    [          PGA_W-1:0] pga_gain
);

  amq_dec_if dec ();
  amq_ctrl_if ctrl ();
  amq_reg_if regbus ();

  logic                 lock;
  logic                 armed;
  logic                 unused_lock;
  state_e               state;
  state_e               state_last;
  logic                 alarm_above;
  logic                 alarm_condition;
  logic   [  DWELL_W:0] alarm_run;
  logic   [  DWELL_W:0] alarm_run_plus;
  logic   [  DWELL_W:0] alarm_limit;
  logic   [  DWELL_W:0] below_run;
  logic   [  DWELL_W:0] release_limit;
  logic                 released;
  logic                 dipped;
  logic                 dipped_due_last;
  logic                 alarm_due;
  logic                 alarm_due_last;
  logic                 idle_cause;
  logic                 idle_cause_last;
  logic                 loss_due;
  logic                 loss_due_last;
  logic                 idle_quiet_last;
  logic   [DWELL_W-1:0] timeout_last;
  logic   [DWELL_W-1:0] timeout;
  logic   [DWELL_W+2:0] round_count;
  logic   [DWELL_W+2:0] round_bound;
  logic   [DWELL_W+2:0] round_start;
  logic   [CLASS_W-1:0] round_index;
  logic                 round_end;
  logic                 round_end_last;
  logic                 round_bad_last;
  logic                 quiet_loss;
  logic                 waiting;
  logic   [DWELL_W-1:0] wait_count;
  logic   [  DWELL_W:0] wait_limit;
  logic                 leave_ok_last;

  // Drive the unit's inputs from free signals
  assign dec.valid            = dec_valid;
  assign dec.symbol           = dec_symbol;
  assign dec.slicer_in        = '0;
  assign dec.error            = '0;
  assign dec.erase            = 1'b0;
  assign dec.adapt_ok         = 1'b0;
  assign dec.level            = '0;
  assign ctrl.signal_detect   = signal_detect;
  assign ctrl.agc_settled     = agc_settled;
  assign ctrl.agc_step        = agc_step;
  assign ctrl.run_active      = run_active;
  assign ctrl.blw_fast        = blw_fast;
  assign ctrl.burst           = burst;
  assign ctrl.order_violation = order_violation;
  assign ctrl.cell_pullin     = cell_pullin;
  assign regbus.cfg           = cfg;
  assign regbus.restart       = restart;
  assign regbus.mse           = mse;
  assign regbus.level         = level;
  assign regbus.pga_gain      = pga_gain;

  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_ffe
    assign regbus.ffe_coef[k] = ffe_coef_flat[k*COEF_W+:COEF_W];
  end

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_dfe
    assign regbus.dfe_coef[k] = dfe_coef_flat[k*DFE_W+:DFE_W];
  end

  amq_seq u_seq (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec),
      .ctrl  (ctrl),
      .regbus(regbus),
      .lock  (lock)
  );

  assign state = ctrl.state;

  assign unused_lock = lock;

  // Start every check after the first reset cycle. The harness's own flags
  // start known, which a formal tool takes from the initial block.
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Count TRACK symbols from the first one above the alarm threshold until
  // ALARM_RELEASE symbols in a row are at or below it
  assign alarm_above = (state == ST_TRACK) && (mse > cfg.mse_alarm);
  assign release_limit = (cfg.alarm_release == '0) ? (DWELL_W + 1)'(1) : {1'b0, cfg.alarm_release};
  assign released = !alarm_above && (below_run + (DWELL_W + 1)'(1) >= release_limit);
  assign alarm_condition = alarm_above || ((state == ST_TRACK) && (alarm_run != '0) && !released);
  assign alarm_run_plus = alarm_run + (DWELL_W + 1)'(1);
  assign alarm_limit = (cfg.alarm_dwell == '0) ? (DWELL_W + 1)'(1) : {1'b0, cfg.alarm_dwell};
  assign alarm_due = alarm_condition && (alarm_run_plus >= alarm_limit);

  always_ff @(posedge clk) begin
    if (!rst_n || !alarm_condition) alarm_run <= '0;
    else if (!alarm_run_plus[DWELL_W]) alarm_run <= alarm_run_plus;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !alarm_condition || alarm_above) below_run <= '0;
    else if (!below_run[DWELL_W]) below_run <= below_run + (DWELL_W + 1)'(1);
  end

  // Note a count that went on through a symbol at or below the threshold
  always_ff @(posedge clk) begin
    if (!rst_n || !alarm_condition) dipped <= 1'b0;
    else if (!alarm_above) dipped <= 1'b1;
  end

  // Count the cycles of one round of BLIND classes. BLIND_TIMEOUT is held
  // constant, so the round ends within four timeouts of its start.
  assign timeout = (cfg.blind_timeout == '0) ? DWELL_W'(1) : cfg.blind_timeout;
  assign round_bound = (DWELL_W + 3)'(timeout) << 2;
  assign round_index = u_seq.cable_class - u_seq.first_class;
  assign round_start = (round_index[1] ? ((DWELL_W + 3)'(timeout) << 1) : '0) +
      (round_index[0] ? (DWELL_W + 3)'(timeout) : '0);

  always_ff @(posedge clk) begin
    timeout_last <= cfg.blind_timeout;
    if (!rst_n || (state != ST_BLIND)) round_count <= '0;
    else round_count <= round_count + (DWELL_W + 3)'(1);
  end

  // Mark the last symbol of a round, where the fourth class times out
  assign round_end = (state == ST_BLIND) && (round_count == round_bound - (DWELL_W + 3)'(1));

  // Note the requests that send any state to IDLE, and signal loss
  assign idle_cause = !cfg.enable || restart || !signal_detect || u_seq.activity_loss ||
      (round_end && !u_seq.activity_ok);
  assign quiet_loss = (u_seq.activity_loss && (state inside {ST_TRAIN, ST_TRACK, ST_MANUAL})) ||
      (round_end && !u_seq.activity_ok);
  assign loss_due = (state != ST_IDLE) && (!signal_detect || quiet_loss);

  // Follow the IDLE wait after a loss that signal detect did not see
  assign wait_limit = (cfg.loss_holdoff == '0) ? (DWELL_W + 1)'(1) : {1'b0, cfg.loss_holdoff};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      wait_count <= '0;
    end else if (quiet_loss) begin
      waiting <= 1'b1;
      wait_count <= '0;
    end else if (!signal_detect || !cfg.enable || restart || (state != ST_IDLE)) begin
      waiting <= 1'b0;
      wait_count <= '0;
    end else if (waiting && !(&wait_count)) begin
      wait_count <= wait_count + DWELL_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    state_last      <= state;
    alarm_due_last  <= rst_n && alarm_due;
    dipped_due_last <= rst_n && alarm_due && dipped;
    idle_cause_last <= idle_cause;
    loss_due_last   <= rst_n && loss_due;
    idle_quiet_last <= rst_n && (state == ST_IDLE) && !signal_detect;
    round_end_last  <= rst_n && round_end;
    round_bad_last  <= rst_n && round_end && !u_seq.activity_ok;
    leave_ok_last   <= !waiting || ({1'b0, wait_count} + (DWELL_W + 1)'(1) >= wait_limit);
  end

  always_comb begin
    if (armed && rst_n) begin
      // Check the retrain at the end of the alarm dwell, unless IDLE takes precedence
      assert (!alarm_due_last || (state == ST_BLIND) || ((state == ST_IDLE) && idle_cause_last));

      // Check that signal loss reaches IDLE in the next cycle and raises its event,
      // and that IDLE is not left without signal detect
      assert (!loss_due_last || ((state == ST_IDLE) && regbus.ev_signal_lost));
      assert (!idle_quiet_last || (state == ST_IDLE));

      // Check that a round ends in IDLE with the event while its last window
      // is bad, and that IDLE holds for the hold-off after such a loss
      assert (!round_bad_last || ((state == ST_IDLE) && regbus.ev_signal_lost));
      assert (!round_end_last || (state != ST_BLIND));
      assert (!((state_last == ST_IDLE) && (state != ST_IDLE)) || leave_ok_last);
      assert (waiting == u_seq.loss_wait);
      assert (!waiting || (wait_count == u_seq.holdoff_count));
      cover (round_bad_last);
      cover ((state_last == ST_IDLE) && (state == ST_AGC) && u_seq.loss_wait);

      // Check that TRACK is left only for BLIND or IDLE
      assert (!(state_last == ST_TRACK) || (state inside {ST_TRACK, ST_BLIND, ST_IDLE}));

      // Reach a retrain and a signal loss
      cover (alarm_due_last && (state == ST_BLIND));
      cover (loss_due_last && (state_last == ST_TRACK));

      // Check that a round of four classes ends within four BLIND timeouts, with
      // the class count and the state counter as induction lemmas
      assume (cfg.blind_timeout == timeout_last);
      assert ((state != ST_BLIND) || (round_count < round_bound));
      assert ((state != ST_BLIND) ||
              (round_count == round_start + (DWELL_W + 3)'(u_seq.symbols_in_state)));
      assert ((state != ST_BLIND) || (u_seq.symbols_in_state < timeout));
      cover ((state == ST_BLIND) && (round_index == CLASS_W'(3)));

      // Keep the dwell and release counters equal to the alarm count and the
      // release run in TRACK, induction lemmas
      assert ((state != ST_TRACK) || alarm_run[DWELL_W] ||
              (u_seq.dwell_count == alarm_run[DWELL_W-1:0]));
      assert ((state != ST_TRACK) || below_run[DWELL_W] ||
              (u_seq.release_count == below_run[DWELL_W-1:0]));
      assert ((state == ST_TRACK) || (u_seq.release_count == '0));
      assert (below_run <= alarm_run);

      // Reach a retrain after the MSE has dipped below the alarm threshold
      cover (dipped_due_last && (state == ST_BLIND));
    end
  end

endmodule
