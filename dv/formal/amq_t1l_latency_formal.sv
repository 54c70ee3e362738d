// T1L equalizer latency proof harness

module amq_t1l_latency_formal
  import amq_t1l_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input sample_t                   x_c,
    input cfg_t                      cfg,
    input state_e                    state,
    input gear_e                     gear,
    input logic                      strobe,
    input logic                      adapt,
    input logic                      preset_load,
    input logic    [    CLASS_W-1:0] preset_class,
    input logic                      flush,
    input logic                      dec_enable,
    input logic                      tap_write,
    input logic                      update_stop,
    input logic    [TAP_INDEX_W-1:0] tap_index,
    input logic    [ TAP_DATA_W-1:0] tap_data
);

  // Cycles from the FFE output of a symbol to its decision on the ports and in
  // the broadcast
  localparam int PORT_DELAY = FRAME_CYCLES + 1;
  localparam int BROADCAST_DELAY = FRAME_CYCLES + 2;
  localparam int HISTORY_W = BROADCAST_DELAY + 1;

  amq_t1l_sample_if sample ();
  amq_t1l_eq_if equalized ();
  amq_t1l_dec_if decision ();
  amq_t1l_ctrl_if ctrl ();
  amq_t1l_reg_if regbus ();

  slot_t                 slot;
  logic                  started;
  logic                  dec_valid;
  logic  [          1:0] dec_symbol;
  mse_t                  mse;
  logic  [HISTORY_W-1:0] f_history;

  // Regular frames from the slot counter, as the latency is stated for a
  // regular adc_valid, with every control input free
  assign sample.slot = slot;
  assign sample.aligned = 1'b1;
  assign sample.frame_error = 1'b0;
  assign sample.tx_symbol = '0;
  assign sample.tx_active = 1'b0;
  assign sample.x_valid = slot == slot_t'(3);
  assign sample.x_c = x_c;
  assign regbus.cfg = cfg;
  assign regbus.restart = 1'b0;
  assign regbus.update_stop = update_stop;
  assign regbus.tap_write = tap_write;
  assign regbus.tap_index = tap_index;
  assign regbus.tap_data = tap_data;
  assign ctrl.state = state;
  assign ctrl.gear = gear;
  assign ctrl.strobe = strobe && (slot == '0);
  assign ctrl.adapt_ffe = adapt;
  assign ctrl.adapt_dfe = adapt;
  assign ctrl.preset_load = preset_load;
  assign ctrl.preset_class = preset_class;
  assign ctrl.flush = flush;
  assign ctrl.dec_enable = dec_enable;

  amq_t1l_ffe u_ffe (
      .clk      (clk),
      .rst_n    (rst_n),
      .sample   (sample),
      .equalized(equalized),
      .decision (decision),
      .ctrl     (ctrl),
      .regbus   (regbus)
  );

  amq_t1l_dfe u_dfe (
      .clk       (clk),
      .rst_n     (rst_n),
      .sample    (sample),
      .equalized (equalized),
      .decision  (decision),
      .ctrl      (ctrl),
      .regbus    (regbus),
      .dec_valid (dec_valid),
      .dec_symbol(dec_symbol),
      .mse       (mse)
  );

  initial begin
    started = 1'b0;
    slot = '0;
    f_history = '0;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Keep the FFE output strobes of the last cycles
  always @(posedge clk) begin
    started <= 1'b1;
    slot <= slot + 1'b1;
    f_history <= {f_history[HISTORY_W-2:0], equalized.f_valid && rst_n};
  end

  // Check that every stage keeps its slot and its distance from the FFE
  // output, whatever the state, gear, enables and configuration do: the FFE
  // output in slot 6, the decision port 9 cycles later in slot 7 and the
  // broadcast 10 cycles later in slot 0
  always_comb begin
    if (started && rst_n) begin
      assert (!equalized.f_valid || slot == slot_t'(6));
      assert (!dec_valid || slot == slot_t'(SLOT_LAST));
      assert (!decision.valid || slot == '0);
      assert (!dec_valid || f_history[PORT_DELAY-1]);
      assert (!decision.valid || f_history[BROADCAST_DELAY-1]);
    end
  end

`ifdef AMQ_COVER
  // Reach a decision on the port and in the broadcast
  always_comb begin
    if (started && rst_n) begin
      cover (dec_valid);
      cover (decision.valid && state == ST_TRACK);
    end
  end
`endif

endmodule
