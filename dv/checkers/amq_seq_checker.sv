// Sequencer invariants

module amq_seq_checker
  import amq_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input state_e state,
    input gear_e  gear,
    input logic   lock,
    input logic   init,
    input logic   restart,
    input logic   preset_load,
    input logic   blind_timeout_hit,
    input logic   tr_hold_start,
    input logic   dec_enable,
    input logic   cells_free,
    input logic   ev_lock_gained,
    input logic   ev_lock_lost,
    input logic   ev_retrain
);

  function automatic logic legal_transition(state_e from, state_e to);
    if (from == to) return 1'b1;
    if (to == ST_IDLE) return 1'b1;
    case (from)
      ST_IDLE:  return to == ST_AGC;
      ST_AGC:   return (to == ST_BLIND) || (to == ST_MANUAL);
      ST_BLIND: return (to == ST_TRAIN) || (to == ST_AGC);
      ST_TRAIN: return to == ST_TRACK;
      ST_TRACK: return to == ST_BLIND;
      default:  return 1'b0;
    endcase
  endfunction

  state_e previous_state;
  logic   previous_restart;
  logic   previous_timeout;
  logic   entered_idle;
  logic   entered_blind;
  logic   entered_track;
  logic   left_track;

  // Keep the previous cycle
  always_ff @(posedge clk) begin
    previous_state   <= state;
    previous_restart <= restart;
    previous_timeout <= blind_timeout_hit;
  end

  assign entered_idle = (state == ST_IDLE) && ((previous_state != ST_IDLE) || previous_restart);
  assign entered_blind = (state == ST_BLIND) && (previous_state != ST_BLIND);
  assign entered_track = (state == ST_TRACK) && (previous_state != ST_TRACK);
  assign left_track = (state != ST_TRACK) && (previous_state == ST_TRACK);

  // State encoding and transitions
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {ST_IDLE, ST_AGC, ST_BLIND, ST_TRAIN, ST_TRACK, ST_MANUAL});

  a_legal_transition :
  assert property (@(posedge clk) disable iff (!rst_n) legal_transition(previous_state, state));

  // Lock and gear follow TRACK
  a_lock_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) lock == (state == ST_TRACK));

  a_gear_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) (gear == GEAR_TRACK) == (state == ST_TRACK));

  // Preset load only on entering BLIND or on a BLIND timeout
  a_preset_load_where :
  assert property (@(posedge clk) disable iff (!rst_n)
    preset_load |-> (state == ST_BLIND) && (entered_blind || previous_timeout));

  a_preset_load_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entered_blind |-> preset_load);

  // Init exactly on entering IDLE, a restart in IDLE included
  a_init_on_idle_entry :
  assert property (@(posedge clk) disable iff (!rst_n) init == entered_idle);

  // Timing hold on every preset load and on the gear change into TRACK
  a_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    tr_hold_start == (preset_load || entered_track));

  // Lock and retrain events
  a_lock_gained :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lock_gained == entered_track);

  a_lock_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lock_lost == left_track);

  a_retrain :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_retrain == (left_track && (state == ST_BLIND)));

  // Decisions and cells by state
  a_dec_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_enable == (state inside {ST_TRAIN, ST_TRACK, ST_MANUAL}));

  a_cells_free :
  assert property (@(posedge clk) disable iff (!rst_n) cells_free == (state == ST_IDLE));

endmodule

bind amq_seq amq_seq_checker u_seq_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .state            (state),
    .gear             (ctrl.gear),
    .lock             (lock),
    .init             (ctrl.init),
    .restart          (regbus.restart),
    .preset_load      (ctrl.preset_load),
    .blind_timeout_hit(blind_timeout_hit),
    .tr_hold_start    (ctrl.tr_hold_start),
    .dec_enable       (ctrl.dec_enable),
    .cells_free       (ctrl.cells_free),
    .ev_lock_gained   (regbus.ev_lock_gained),
    .ev_lock_lost     (regbus.ev_lock_lost),
    .ev_retrain       (regbus.ev_retrain)
);
