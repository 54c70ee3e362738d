// Tone cell lock evidence

module amq_rfi_lock
  import amq_pkg::*;
#(
    parameter int DETECTOR_W = 29,
    parameter int DETECTOR_FRAC = 20,
    parameter int POWER_INDEX_W = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [      POWER_W-1:0] det_thr,
    input  logic        [             11:0] phase_thr,
    input  logic        [      DWELL_W-1:0] confirm,
    input  logic                            start_pullin,
    input  logic                            tracking,
    input  logic                            stay_track,
    input  logic                            run_active,
    input  logic                            detector_take,
    input  logic signed [   DETECTOR_W-1:0] detector,
    input  logic        [POWER_INDEX_W-1:0] norm_exponent,
    input  logic        [      POWER_W-1:0] power,
    input  logic        [      POWER_W-1:0] power_next,
    input  logic                            track_update,
    output logic                            held,
    output logic                            lock,
    output logic                            acquired,
    output logic                            lost
);

  localparam int AVERAGE_SHIFT = 8;
  localparam int PHASE_THR_FRAC = 12;
  localparam int PHASE_ALIGN = DETECTOR_FRAC - 1 - PHASE_THR_FRAC;
  localparam int PHASE_CMP_W = DETECTOR_W + POWER_W;

  logic signed [ DETECTOR_W-1:0] detector_average;
  logic        [ DETECTOR_W-1:0] average_magnitude;
  logic        [PHASE_CMP_W-1:0] phase_lhs;
  logic        [PHASE_CMP_W-1:0] phase_rhs;
  logic                          phase_ok;
  logic                          detected;
  logic                          update_detected;
  logic        [    DWELL_W-1:0] confirm_count;
  logic        [    DWELL_W-1:0] confirm_count_next;
  logic                          confirm_enable;
  logic                          confirmed;
  logic                          held_next;
  logic        [      POWER_W:0] rearm_level;
  logic                          lock_next;

  // Average the phase detector
  always_ff @(posedge clk) begin
    if (!rst_n) detector_average <= '0;
    else if (start_pullin) detector_average <= '0;
    else if (detector_take)
      detector_average <= detector_average + ((detector - detector_average) >>> AVERAGE_SHIFT);
  end

  // Phase test |2 Im{g w*}| / |w|^2 <= RFI_PHASE_THR / 4096
  assign average_magnitude = detector_average[DETECTOR_W-1] ? -detector_average : detector_average;
  assign phase_lhs = PHASE_CMP_W'(average_magnitude) << norm_exponent;
  assign phase_rhs = (PHASE_CMP_W'(phase_thr) * PHASE_CMP_W'(power)) << PHASE_ALIGN;
  assign phase_ok = phase_lhs <= phase_rhs;

  // Count tracking updates that keep |w|^2 at or above the threshold. A weight
  // carried over from pull-in decays through the dwell unless a tone holds it.
  assign detected = power >= det_thr;
  assign update_detected = power_next >= det_thr;

  always_comb begin
    confirm_count_next = confirm_count;
    confirm_enable     = 1'b0;
    if (!tracking || run_active || (track_update && !update_detected)) begin
      confirm_count_next = '0;
      confirm_enable     = confirm_count != '0;
    end else if (track_update && !(&confirm_count)) begin
      confirm_count_next = confirm_count + 1'b1;
      confirm_enable     = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) confirm_count <= '0;
    else if (confirm_enable) confirm_count <= confirm_count_next;
  end

  assign confirmed = confirm_count >= confirm;

  // Retention and reported lock. The flag drops with the weight, so a weight
  // that comes back, for example fed by another cell's pull-in at a nearby
  // frequency, must be confirmed again.
  assign held_next = stay_track && ((held && update_detected) ||
      (tracking && confirmed && detected && phase_ok));

  // Lock falls below the threshold and rises again only 1/8 above it, so a
  // weight that decays through the threshold raises one event
  assign rearm_level = (POWER_W + 1)'(det_thr) + (POWER_W + 1)'(det_thr >> 3);
  assign lock_next = held_next && (power_next >= det_thr) &&
      (lock || (POWER_W + 1)'(power_next) >= rearm_level);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= 1'b0;
      lock     <= 1'b0;
      acquired <= 1'b0;
      lost     <= 1'b0;
    end else begin
      held     <= held_next;
      lock     <= lock_next;
      acquired <= lock_next && !lock;
      lost     <= !lock_next && lock;
    end
  end

endmodule
