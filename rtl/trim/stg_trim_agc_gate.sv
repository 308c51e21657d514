// Gated magnitude window of the AGC, fed by blocks whose predecessor read an open eye.
module stg_trim_agc_gate
  import stg_pkg::*;
#(
    parameter  int unsigned GATE_DELAY  = 8,
    parameter  int unsigned MAGNITUDE_W = 12,
    localparam int unsigned WINDOW_W    = 4,
    localparam int unsigned MEAN_W      = 8
) (
    input  logic                   clk_dsp,
    input  logic                   rst_dsp_n,
    input  logic [MAGNITUDE_W-1:0] magnitude,    // trim output, 0 if invalid
    input  logic                   mag_valid,
    input  logic                   mag_tag,
    input  logic                   eye_valid,    // detector stage-3 input
    input  logic [EYE_COUNT_W-1:0] eye_closed,
    input  logic                   ungated,      // fields of the set of gate_tag
    input  logic [     MEAN_W-1:0] sd_deassert,
    input  logic [   WINDOW_W-1:0] gated_log,    // window of 2^gated_log blocks
    input  logic                   skip,         // blocks from before the last step
    input  logic                   restart,
    output logic                   gate_tag,
    output logic                   gated_end,
    output logic                   gated_full,   // ended with exactly 2^gated_log blocks
    output logic [     MEAN_W-1:0] gated_mean
);

  localparam int unsigned COUNT_W = (1 << WINDOW_W) - 1;
  localparam int unsigned TOTAL_W = MAGNITUDE_W + COUNT_W;
  localparam int unsigned MEAN_SHIFT = MAGNITUDE_W - SAMPLE_W;
  localparam int unsigned SHIFT_W = $clog2(COUNT_W + MEAN_SHIFT + 1);
  localparam logic [EYE_COUNT_W-1:0] GATE_CLOSED = EYE_COUNT_W'(AGC_GATE_CLOSED);

  // DELAY TO THE DETECTOR
  // Block n leaves the delay on the cycle that block n - 2 is at the detector's stage-3 input
  logic [GATE_DELAY-1:0][MAGNITUDE_W-1:0] delay_magnitude;
  logic [GATE_DELAY-1:0]                  delay_valid;
  logic [GATE_DELAY-1:0]                  delay_tag;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      delay_magnitude <= '0;
      delay_valid     <= '0;
      delay_tag       <= '0;
    end else begin
      delay_magnitude <= {delay_magnitude[GATE_DELAY-2:0], magnitude};
      delay_valid     <= {delay_valid[GATE_DELAY-2:0], mag_valid};
      delay_tag       <= {delay_tag[GATE_DELAY-2:0], mag_tag};
    end
  end

  logic [MAGNITUDE_W-1:0] late_magnitude;
  logic                   late_valid;
  logic                   has_signal;

  assign late_magnitude = delay_magnitude[GATE_DELAY-1];
  assign late_valid = delay_valid[GATE_DELAY-1];
  assign gate_tag = delay_tag[GATE_DELAY-1];

  // ENTRY
  logic enter;

  assign has_signal = late_magnitude > {sd_deassert, MEAN_SHIFT'(0)};
  assign enter = late_valid && eye_valid && (eye_closed < GATE_CLOSED) && has_signal && !ungated &&
      !skip;

  // GATED WINDOW
  logic [COUNT_W-1:0] count;
  logic [TOTAL_W-1:0] gated_sum;
  logic [TOTAL_W-1:0] total;
  logic [  COUNT_W:0] length;
  logic [SHIFT_W-1:0] shift;
  logic [TOTAL_W-1:0] scaled;

  assign length     = (COUNT_W + 1)'(1) << gated_log;
  assign gated_end  = enter && ({1'b0, count} >= length - 1'b1);
  assign gated_full = {1'b0, count} == length - 1'b1;
  assign total      = gated_sum + TOTAL_W'(late_magnitude);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      count     <= '0;
      gated_sum <= '0;
    end else if (restart || gated_end || ungated) begin
      count     <= '0;
      gated_sum <= '0;
    end else if (enter) begin
      count     <= count + 1'b1;
      gated_sum <= total;
    end
  end

  // GATED MEAN
  assign shift = SHIFT_W'(gated_log) + SHIFT_W'(MEAN_SHIFT);
  assign scaled = total >> shift;
  assign gated_mean = (scaled > TOTAL_W'({MEAN_W{1'b1}})) ? {MEAN_W{1'b1}} : MEAN_W'(scaled);

endmodule
