// Magnitude windows for the VGA gain loop and signal detect.
module stg_trim_agc
  import stg_pkg::*;
#(
    parameter  int unsigned GATE_DELAY  = 8,
    localparam int unsigned MAGNITUDE_W = SAMPLE_W + $clog2(OBS_LANES),
    localparam int unsigned WINDOW_W    = 4,
    localparam int unsigned MEAN_W      = 8
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_set_if.stage sets,
    input logic [MAGNITUDE_W-1:0] magnitude,  // m over the observation lanes, 0 if invalid
    input logic mag_valid,
    input logic mag_tag,
    input logic agc_run,  // from the sequencer
    input logic agc_fast,  // from the sequencer, 1 in its AGC state
    input logic agc_track,  // from the sequencer, 1 in TRACK and REACQUIRE
    input logic eye_valid,  // detector stage-3 input
    input logic [EYE_COUNT_W-1:0] eye_closed,
    output logic [VGA_W-1:0] vga_code,
    output logic signal_detect
);

  localparam int unsigned COUNT_W = (1 << WINDOW_W) - 1;  // longest window is 2^15 cycles
  localparam int unsigned TOTAL_W = MAGNITUDE_W + COUNT_W;
  localparam int unsigned MEAN_SHIFT = $clog2(OBS_LANES);
  localparam int unsigned SHIFT_W = $clog2(COUNT_W + MEAN_SHIFT + 1);
  localparam int unsigned BAND_W = MEAN_W + 2;
  localparam int unsigned SKIP_CYCLES = GATE_DELAY + AGC_SKIP_MARGIN;
  localparam int unsigned SKIP_W = $clog2(SKIP_CYCLES + 1);
  localparam int unsigned IDLE_W = 2;
  localparam logic [VGA_W-1:0] VGA_RESET = VGA_W'(32);
  localparam logic [VGA_W-1:0] VGA_MAX = {VGA_W{1'b1}};

  // Only the AGC fields of the two sets are read here
  /* verilator lint_off UNUSEDSIGNAL */
  set_t      window_set;
  set_t      gate_set;
  ctrl_grp_t window_ctrl;
  ctrl_grp_t gate_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      gate_tag;

  assign window_set  = sets.view(mag_tag);
  assign gate_set    = sets.view(gate_tag);
  assign window_ctrl = window_set.ctrl;
  assign gate_ctrl   = gate_set.ctrl;

  // CYCLE WINDOW
  logic [COUNT_W-1:0] count;
  logic [  COUNT_W:0] length;
  logic               window_last;
  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] window_sum;
  logic [SHIFT_W-1:0] shift;
  logic [TOTAL_W-1:0] scaled;
  logic [ MEAN_W-1:0] mean;

  // A window shortened while it runs ends at once instead of waiting for the counter to wrap
  assign length = (COUNT_W + 1)'(1) << window_ctrl.agc_window;
  assign window_last = {1'b0, count} >= length - 1'b1;
  assign total = window_sum + TOTAL_W'(magnitude);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      count      <= '0;
      window_sum <= '0;
    end else if (window_last) begin
      count      <= '0;
      window_sum <= '0;
    end else begin
      count      <= count + 1'b1;
      window_sum <= total;
    end
  end

  assign shift  = SHIFT_W'(window_ctrl.agc_window) + SHIFT_W'(MEAN_SHIFT);
  assign scaled = total >> shift;
  assign mean   = (scaled > TOTAL_W'({MEAN_W{1'b1}})) ? {MEAN_W{1'b1}} : MEAN_W'(scaled);

  // SIGNAL DETECT
  // Set wins when both thresholds are met, which only happens with sd_deassert above sd_assert
  logic detect_next;
  logic signal_lost;

  always_comb begin
    detect_next = signal_detect;
    if (window_last) begin
      if (mean >= window_ctrl.sd_assert) begin
        detect_next = 1'b1;
      end else if (mean < window_ctrl.sd_deassert) begin
        detect_next = 1'b0;
      end
    end
  end

  assign signal_lost = signal_detect && !detect_next;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      signal_detect <= 1'b0;
    end else begin
      signal_detect <= detect_next;
    end
  end

  // GATED WINDOW
  logic [WINDOW_W-1:0] gated_log;
  logic [  SKIP_W-1:0] skip_count;
  logic                step;
  logic                restart;
  logic                gated_end;
  logic                gated_full;
  logic [  MEAN_W-1:0] gated_mean;
  logic                idle_step;

  // Short windows in the AGC state keep up with the few blocks that pass while the phase drifts
  always_comb begin
    gated_log = gate_ctrl.agc_window;
    if (agc_fast) begin
      gated_log = (gate_ctrl.agc_window > WINDOW_W'(AGC_SHORT_SHIFT)) ?
          gate_ctrl.agc_window - WINDOW_W'(AGC_SHORT_SHIFT) : '0;
    end
  end

  assign restart = (step && !idle_step) || signal_lost;

  stg_trim_agc_gate #(
      .GATE_DELAY (GATE_DELAY),
      .MAGNITUDE_W(MAGNITUDE_W)
  ) u_gate (
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .magnitude  (magnitude),
      .mag_valid  (mag_valid),
      .mag_tag    (mag_tag),
      .eye_valid  (eye_valid),
      .eye_closed (eye_closed),
      .ungated    (gate_ctrl.agc_ungated),
      .sd_deassert(gate_ctrl.sd_deassert),
      .gated_log  (gated_log),
      .skip       (skip_count != '0),
      .restart    (restart),
      .gate_tag   (gate_tag),
      .gated_end  (gated_end),
      .gated_full (gated_full),
      .gated_mean (gated_mean)
  );

  // BANDS
  // TRACK holds the gain within twice the dead band until a step starts it converging again
  logic              converging;
  logic              rising;  // direction of the last step
  logic              following;
  logic              track_last;
  logic [BAND_W-1:0] gate_band;
  logic [BAND_W-1:0] window_band;

  function automatic logic [BAND_W-1:0] band_of(logic [MEAN_W-1:0] deadband, logic wide);
    return wide ? {1'b0, deadband, 1'b0} : BAND_W'(deadband);
  endfunction

  assign gate_band   = band_of(gate_ctrl.agc_deadband, agc_track && !converging);
  assign window_band = band_of(window_ctrl.agc_deadband, agc_track && !converging);
  assign following   = agc_track && track_last && converging;

  // STEP DECISIONS
  logic              gated_judge;
  logic              gated_down;
  logic              gated_up;
  logic              window_judge;
  logic              window_down;
  logic              window_up;
  logic [BAND_W-1:0] gated_value;
  logic [BAND_W-1:0] window_value;
  logic [BAND_W-1:0] window_scaled;
  logic [BAND_W-1:0] gate_target;
  logic [BAND_W-1:0] window_target;
  logic [BAND_W-1:0] track_band;
  logic              gated_high;
  logic              gated_low;
  logic              follow_up;
  logic              follow_down;
  logic              ended;
  logic [IDLE_W-1:0] idle_count;
  logic              window_ended;
  logic              idle_window;
  logic              window_signal;
  logic [BAND_W-1:0] window_deadband;
  logic              step_down;
  logic              step_up;

  assign gated_value = BAND_W'(gated_mean);
  assign window_value = BAND_W'(mean);
  assign window_scaled = window_value + BAND_W'(mean >> 3);
  assign gate_target = BAND_W'(gate_ctrl.agc_target);
  assign window_target = BAND_W'(window_ctrl.agc_target);

  assign gated_judge = gated_end && gated_full && gate_ctrl.agc_en && agc_run;
  assign gated_high = gated_value > gate_target + gate_band;
  assign gated_low = gated_value + gate_band < gate_target;

  // A move that started in TRACK ends on the lowest gain that reads above the target. The end
  // lies half a code or more above the band centre, so a noisy window seldom stops it low.
  assign track_band = band_of(gate_ctrl.agc_deadband, 1'b1);
  assign follow_up = gated_value <= gate_target;
  assign follow_down = !follow_up && (!rising || (gated_value > gate_target + track_band));
  assign gated_down = gated_judge && (following ? follow_down : gated_high);
  assign gated_up = gated_judge && (following ? follow_up : gated_low);

  // The cycle window never steps on a line without signal, so a dead line leaves the gain alone
  assign window_ended = ended || gated_end;
  assign idle_window = !window_ended && (idle_count == '1);
  assign window_signal = mean >= window_ctrl.sd_deassert;
  assign window_deadband = BAND_W'(window_ctrl.agc_deadband);
  assign window_judge = window_last && !gated_end && window_signal && window_ctrl.agc_en && agc_run;

  always_comb begin
    window_down = 1'b0;
    window_up   = 1'b0;
    idle_step   = 1'b0;
    if (window_judge && window_ctrl.agc_ungated) begin
      window_down = window_value > window_target + window_deadband;
      window_up   = window_value + window_deadband < window_target;
    end else if (window_judge) begin
      if (window_value > window_target + window_band) begin
        window_down = 1'b1;
      end else if (window_scaled + window_band < window_target) begin
        window_up = 1'b1;
      end else if (idle_window && (window_value > window_target + window_deadband)) begin
        window_down = 1'b1;
        idle_step   = 1'b1;
      end else if (idle_window && (window_value + window_deadband < window_target)) begin
        window_up = 1'b1;
        idle_step = 1'b1;
      end
    end
  end

  // A decision at the end of the range is not a step, so it neither restarts nor keeps converging
  assign step_down = (gated_down || window_down) && (vga_code != '0);
  assign step_up   = (gated_up || window_up) && (vga_code != VGA_MAX);
  assign step      = step_down || step_up;

  // GAIN AND LOOP STATE
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      vga_code <= VGA_RESET;
    end else if (step_down) begin
      vga_code <= vga_code - 1'b1;
    end else if (step_up) begin
      vga_code <= vga_code + 1'b1;
    end
  end

  // TRACK starts with the wide band whatever the AGC state left
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      converging <= 1'b1;
      rising     <= 1'b0;
      track_last <= 1'b0;
      skip_count <= '0;
    end else begin
      track_last <= agc_track;
      if (step) begin
        converging <= 1'b1;
      end else if (gated_judge || (agc_track && !track_last)) begin
        converging <= 1'b0;
      end

      if (step_up) begin
        rising <= 1'b1;
      end else if (step_down) begin
        rising <= 1'b0;
      end

      if (step) begin
        skip_count <= SKIP_W'(SKIP_CYCLES);
      end else if (skip_count != '0) begin
        skip_count <= skip_count - 1'b1;
      end
    end
  end

  // IDLE WINDOWS
  // Cycle windows in which no gated window ended
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      ended      <= 1'b0;
      idle_count <= '0;
    end else if (window_last) begin
      ended <= 1'b0;
      if (window_ended) begin
        idle_count <= '0;
      end else if (idle_count != '1) begin
        idle_count <= idle_count + 1'b1;
      end
    end else if (gated_end) begin
      ended <= 1'b1;
    end
  end

endmodule
