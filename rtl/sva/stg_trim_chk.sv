// Assertions for the input trim, its offset tracking and the AGC.
module stg_trim_chk
  import stg_pkg::*;
#(
    parameter  int unsigned LANES      = 160,
    parameter  int unsigned GATE_DELAY = 8,
    localparam int unsigned SLICE_W    = $clog2(SLICES)
) (
    input logic                                  clk_dsp,
    input logic                                  rst_dsp_n,
    input logic                                  in_valid,
    input logic                                  in_tag,
    input logic [      LANES-1:0][    ADC_W-1:0] in_data,
    input logic [    SLICE_W-1:0]                in_slice,
    input set_t                                  set0,
    input set_t                                  set1,
    input logic                                  agc_run,
    input logic                                  agc_fast,
    input logic                                  agc_track,
    input logic                                  eye_valid,
    input logic [EYE_COUNT_W-1:0]                eye_closed,
    input logic                                  out_valid,
    input logic                                  out_tag,
    input logic [      LANES-1:0][ SAMPLE_W-1:0] out_data,
    input logic [      VGA_W-1:0]                vga_code,
    input logic                                  signal_detect,
    input logic [     SLICES-1:0][    OFS_W-1:0] offset,
    input logic [     SLICES-1:0][OFS_ACC_W-1:0] accumulator,
    input logic                                  window_last,
    input logic                                  gate_tag,
    input logic                                  gate_enter,
    input logic                                  gated_end,
    input logic                                  converging_now,
    input logic                                  rising_now
);

  localparam int OBS_FIRST = int'(obs_first(LANES));
  localparam longint ACC_MAX = (longint'(1) << (OFS_ACC_W - 1)) - 1;
  localparam longint ACC_MIN = -(longint'(1) << (OFS_ACC_W - 1));

  function automatic int trimmed_value(int sample, int gain, int offset_value);
    int product;
    int quotient;
    product  = (sample * 16 - offset_value) * gain;
    quotient = (product + 1024) >>> 11;
    if (quotient > 127) return 127;
    if (quotient < -128) return -128;
    return quotient;
  endfunction

  function automatic int slice_of(logic [SLICE_W-1:0] first, int lane);
    return (int'(first) + lane) % SLICES;
  endfunction

  function automatic int magnitude_sum(logic [LANES-1:0][SAMPLE_W-1:0] data);
    int sum;
    int value;
    sum = 0;
    for (int lane = OBS_FIRST; lane < OBS_FIRST + OBS_LANES; lane++) begin
      value = int'($signed(data[lane]));
      sum += (value < 0) ? -value : value;
    end
    return sum;
  endfunction

  function automatic int mean_of(longint sum, int window_log2);
    longint scaled;
    scaled = sum >>> (window_log2 + 4);
    return (scaled > 255) ? 255 : int'(scaled);
  endfunction

  // Only the trim fields of the sets are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  set_t in_set;
  set_t out_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_set  = in_tag ? set1 : set0;
  assign out_set = out_tag ? set1 : set0;

  // CYCLES SINCE RESET
  logic [1:0] settled;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      settled <= '0;
    end else if (settled != '1) begin
      settled <= settled + 1'b1;
    end
  end

  // BLOCK STREAM
  logic [1:0] valid_delay;
  logic [1:0] tag_delay;

  always_ff @(posedge clk_dsp) begin
    valid_delay <= {valid_delay[0], in_valid};
    tag_delay   <= {tag_delay[0], in_tag};
  end

  a_valid_latency :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 2 |-> out_valid == valid_delay[1]);

  // The blocks at the output in the first two cycles after reset entered during reset
  a_valid_after_reset :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) settled < 2 |-> !out_valid);

  a_tag_latency :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 2 |-> out_tag == tag_delay[1]);

  a_invalid_zero :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 && !out_valid |-> out_data == '0);

  // TRIM ARITHMETIC PER LANE
  // The offsets are those in force when the block enters, so this also checks the b + 3 rule
  logic [LANES-1:0][SAMPLE_W-1:0] expected_trim;
  logic [LANES-1:0][SAMPLE_W-1:0] expected_stage;
  logic [LANES-1:0][SAMPLE_W-1:0] expected_out;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      expected_trim[lane] = SAMPLE_W'(trimmed_value(
        int'($signed(
            in_data[lane]
        )),
        int'(in_set.ctrl.trim_gain[slice_of(
          in_slice, lane
        )]),
        int'($signed(
            offset[slice_of(in_slice, lane)]))
      ));
    end
  end

  always_ff @(posedge clk_dsp) begin
    expected_stage <= expected_trim;
    expected_out   <= expected_stage;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_trim :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      settled >= 2 && out_valid |-> out_data[lane] == expected_out[lane]);
  end

  // OFFSET TRACKING
  logic [SLICE_W-1:0]                stage_slice;
  logic [SLICE_W-1:0]                out_slice;
  logic                              tracking;
  int                                slice_sum            [SLICES];
  logic [ SLICES-1:0]                rising;
  logic [ SLICES-1:0]                falling;
  logic [ SLICES-1:0]                rising_last;
  logic [ SLICES-1:0]                falling_last;
  logic [ SLICES-1:0][OFS_ACC_W-1:0] expected_accumulator;
  logic [ SLICES-1:0][OFS_ACC_W-1:0] expected_next;
  logic [ SLICES-1:0][OFS_ACC_W-1:0] accumulator_last;

  always_ff @(posedge clk_dsp) begin
    stage_slice <= in_slice;
    out_slice   <= stage_slice;
  end

  assign tracking = out_valid && out_set.ctrl.ofs_track_en;

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_sum[slice] = 0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      slice_sum[slice_of(out_slice, lane)] += int'($signed(out_data[lane]));
    end
  end

  always_comb begin
    longint next;
    for (int slice = 0; slice < SLICES; slice++) begin
      next = longint'($signed(accumulator[slice]));
      if (tracking) begin
        next += longint'(slice_sum[slice]) <<< (OFS_ACC_FRAC - int'(out_set.ctrl.ofs_mu));
      end
      next = (next > ACC_MAX) ? ACC_MAX : (next < ACC_MIN) ? ACC_MIN : next;
      expected_accumulator[slice] = OFS_ACC_W'(next);
      rising[slice] = tracking && slice_sum[slice] > 0;
      falling[slice] = tracking && slice_sum[slice] < 0;
    end
  end

  always_ff @(posedge clk_dsp) begin
    expected_next    <= expected_accumulator;
    accumulator_last <= accumulator;
    rising_last      <= rising;
    falling_last     <= falling;
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_offset_update :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      settled >= 1 |-> accumulator[slice] == expected_next[slice]);

    // A wrapped accumulator would move against the sign of the slice sum
    a_offset_no_wrap_up :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      settled >= 1 && rising_last[slice] |->
        $signed(
        accumulator[slice]
    ) >= $signed(
        accumulator_last[slice]
    ));

    a_offset_no_wrap_down :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      settled >= 1 && falling_last[slice] |->
        $signed(
        accumulator[slice]
    ) <= $signed(
        accumulator_last[slice]
    ));

    a_offset_applied :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      offset[slice] == accumulator[slice][OFS_ACC_W-1-:OFS_W]);
  end

  // AGC WINDOW
  int     window_count;
  longint window_sum;
  int     block_magnitude;
  int     window_mean;
  logic   window_end;

  assign block_magnitude = out_valid ? magnitude_sum(out_data) : 0;
  assign window_mean = mean_of(
      window_sum + longint'(block_magnitude), int'(out_set.ctrl.agc_window)
  );
  assign window_end = window_count >= (1 << out_set.ctrl.agc_window) - 1;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      window_count <= 0;
      window_sum   <= 0;
    end else if (window_end) begin
      window_count <= 0;
      window_sum   <= 0;
    end else begin
      window_count <= window_count + 1;
      window_sum   <= window_sum + longint'(block_magnitude);
    end
  end

  a_window_end :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) window_last == window_end);

  // SIGNAL DETECT
  logic             detect_on;
  logic             detect_off;
  logic [VGA_W-1:0] vga_below;
  logic [VGA_W-1:0] vga_above;

  assign vga_below  = (vga_code == '0) ? vga_code : vga_code - 1'b1;
  assign vga_above  = (vga_code == '1) ? vga_code : vga_code + 1'b1;

  // Set takes priority when both thresholds are met
  assign detect_on  = window_end && window_mean >= int'(out_set.ctrl.sd_assert);
  assign detect_off = window_end && window_mean < int'(out_set.ctrl.sd_deassert) && !detect_on;

  // AGC GATE
  // The model delays the block's magnitude to the detector's stage-3 input and applies the gate
  int     delay_magnitude[GATE_DELAY];
  logic   delay_valid    [GATE_DELAY];
  logic   delay_tag      [GATE_DELAY];
  int     late_magnitude;
  logic   late_valid;
  logic   late_tag;
  set_t   gate_set;
  int     skip;
  logic   enter;
  int     gated_log;
  int     gated_count;
  longint gated_sum;
  logic   gated_last;
  logic   gated_full;
  int     gated_mean;

  assign late_magnitude = delay_magnitude[GATE_DELAY-1];
  assign late_valid = delay_valid[GATE_DELAY-1];
  assign late_tag = delay_tag[GATE_DELAY-1];
  assign gate_set = late_tag ? set1 : set0;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      for (int stage = 0; stage < GATE_DELAY; stage++) begin
        delay_magnitude[stage] <= 0;
        delay_valid[stage]     <= 1'b0;
        delay_tag[stage]       <= 1'b0;
      end
    end else begin
      delay_magnitude[0] <= block_magnitude;
      delay_valid[0]     <= out_valid;
      delay_tag[0]       <= out_tag;
      for (int stage = 1; stage < GATE_DELAY; stage++) begin
        delay_magnitude[stage] <= delay_magnitude[stage-1];
        delay_valid[stage]     <= delay_valid[stage-1];
        delay_tag[stage]       <= delay_tag[stage-1];
      end
    end
  end

  assign enter = late_valid && eye_valid && int'(eye_closed) < AGC_GATE_CLOSED &&
      late_magnitude > 16 * int'(gate_set.ctrl.sd_deassert) && !gate_set.ctrl.agc_ungated &&
      skip == 0;
  assign gated_log = !agc_fast ? int'(gate_set.ctrl.agc_window) :
      ((int'(gate_set.ctrl.agc_window) > AGC_SHORT_SHIFT) ?
       int'(gate_set.ctrl.agc_window) - AGC_SHORT_SHIFT : 0);
  assign gated_last = enter && gated_count >= (1 << gated_log) - 1;
  assign gated_full = gated_count == (1 << gated_log) - 1;
  assign gated_mean = mean_of(gated_sum + longint'(late_magnitude), gated_log);

  // AGC DECISIONS
  logic converging;
  logic gain_rising;
  logic track_last;
  logic ended;
  int   idle_windows;
  int   gate_band;
  int   window_band;
  logic gated_judge;
  logic window_judge;
  logic window_ended;
  logic window_signal;
  logic idle_step;
  logic gain_down;
  logic gain_up;
  logic step;
  logic restart;

  assign gate_band = (agc_track && !converging) ? 2 * int'(gate_set.ctrl.agc_deadband) :
      int'(gate_set.ctrl.agc_deadband);
  assign window_band = (agc_track && !converging) ? 2 * int'(out_set.ctrl.agc_deadband) :
      int'(out_set.ctrl.agc_deadband);
  assign gated_judge = gated_last && gated_full && gate_set.ctrl.agc_en && agc_run;
  assign window_signal = window_mean >= int'(out_set.ctrl.sd_deassert);
  assign window_judge = window_end && !gated_last && window_signal && out_set.ctrl.agc_en &&
      agc_run;
  assign window_ended = ended || gated_last;

  always_comb begin
    int target;
    gain_down = 1'b0;
    gain_up   = 1'b0;
    idle_step = 1'b0;
    target    = int'(out_set.ctrl.agc_target);
    if (gated_judge && agc_track && track_last && converging) begin
      gain_up = gated_mean <= int'(gate_set.ctrl.agc_target);
      gain_down = !gain_up && (!gain_rising ||
          gated_mean > int'(gate_set.ctrl.agc_target) + 2 * int'(gate_set.ctrl.agc_deadband));
    end else if (gated_judge) begin
      gain_down = gated_mean > int'(gate_set.ctrl.agc_target) + gate_band;
      gain_up   = gated_mean < int'(gate_set.ctrl.agc_target) - gate_band;
    end else if (window_judge && out_set.ctrl.agc_ungated) begin
      gain_down = window_mean > target + int'(out_set.ctrl.agc_deadband);
      gain_up   = window_mean < target - int'(out_set.ctrl.agc_deadband);
    end else if (window_judge) begin
      if (window_mean > target + window_band) begin
        gain_down = 1'b1;
      end else if (window_mean + window_mean / 8 + window_band < target) begin
        gain_up = 1'b1;
      end else if (!window_ended && idle_windows == 3) begin
        gain_down = window_mean > target + int'(out_set.ctrl.agc_deadband);
        gain_up   = window_mean < target - int'(out_set.ctrl.agc_deadband);
        idle_step = gain_down || gain_up;
      end
    end

    // A decision at the end of the range is no step
    if (vga_code == '0) gain_down = 1'b0;
    if (vga_code == '1) gain_up = 1'b0;
  end

  assign step    = gain_down || gain_up;
  assign restart = (step && !idle_step) || (signal_detect && detect_off);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      gated_count  <= 0;
      gated_sum    <= 0;
      converging   <= 1'b1;
      gain_rising  <= 1'b0;
      skip         <= 0;
      ended        <= 1'b0;
      track_last   <= 1'b0;
      idle_windows <= 0;
    end else begin
      if (restart || gated_last || gate_set.ctrl.agc_ungated) begin
        gated_count <= 0;
        gated_sum   <= 0;
      end else if (enter) begin
        gated_count <= gated_count + 1;
        gated_sum   <= gated_sum + longint'(late_magnitude);
      end
      track_last <= agc_track;
      if (step) converging <= 1'b1;
      else if (gated_judge || (agc_track && !track_last)) converging <= 1'b0;
      if (gain_up) gain_rising <= 1'b1;
      else if (gain_down) gain_rising <= 1'b0;
      if (step) skip <= GATE_DELAY + AGC_SKIP_MARGIN;
      else if (skip > 0) skip <= skip - 1;
      if (window_end) begin
        ended <= 1'b0;
        if (window_ended) idle_windows <= 0;
        else if (idle_windows < 3) idle_windows <= idle_windows + 1;
      end else if (gated_last) begin
        ended <= 1'b1;
      end
    end
  end

  a_gate_tag :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) gate_tag == late_tag);

  a_gate_enter :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) gate_enter == enter);

  a_gated_end :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) gated_end == gated_last);

  a_gated_count_bound :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) gated_count < (1 << 15));

  // A window that outgrew its length never steps the gain
  a_gated_long_no_step :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    gated_last && !gated_full |-> !gain_down && !gain_up);

  // TRACK starts with the wide band unless its first cycle steps
  a_converging :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) converging_now == converging);

  a_rising :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) rising_now == gain_rising);

  a_skip_no_entry :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) skip > 0 |-> !gate_enter);

  logic             gain_down_last;
  logic             gain_up_last;
  logic             detect_on_last;
  logic             detect_off_last;
  logic             detect_last;
  logic [VGA_W-1:0] vga_last;
  logic [VGA_W-1:0] vga_below_last;
  logic [VGA_W-1:0] vga_above_last;

  always_ff @(posedge clk_dsp) begin
    gain_down_last  <= gain_down;
    gain_up_last    <= gain_up;
    detect_on_last  <= detect_on;
    detect_off_last <= detect_off;
    detect_last     <= signal_detect;
    vga_last        <= vga_code;
    vga_below_last  <= vga_below;
    vga_above_last  <= vga_above;
  end

  a_vga_reset :
  assert property (@(posedge clk_dsp) !rst_dsp_n |=> vga_code == VGA_W'(32) && !signal_detect);

  // Integer difference, so a wrap from 63 to 0 fails
  a_vga_step :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 |-> int'(vga_code) - int'(vga_last) inside {-1, 0, 1});

  a_vga_down :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 && gain_down_last |-> vga_code == vga_below_last);

  a_vga_up :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 && gain_up_last |-> vga_code == vga_above_last);

  a_vga_hold :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 && !gain_down_last && !gain_up_last |-> vga_code == vga_last);

  a_detect_set :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 && detect_on_last |-> signal_detect);

  a_detect_clear :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 && detect_off_last |-> !signal_detect);

  a_detect_hold :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    settled >= 1 && !detect_on_last && !detect_off_last |-> signal_detect == detect_last);

endmodule

bind stg_trim stg_trim_chk #(
    .LANES     (LANES),
    .GATE_DELAY(agc_gate_delay(VARIANT, LANES))
) u_trim_chk (
    .clk_dsp       (clk_dsp),
    .rst_dsp_n     (rst_dsp_n),
    .in_valid      (in_blk.valid),
    .in_tag        (in_blk.tag),
    .in_data       (in_blk.data),
    .in_slice      (in_slice),
    .set0          (sets.set0),
    .set1          (sets.set1),
    .agc_run       (agc_run),
    .agc_fast      (agc_fast),
    .agc_track     (agc_track),
    .eye_valid     (eye_valid),
    .eye_closed    (eye_closed),
    .out_valid     (out_blk.valid),
    .out_tag       (out_blk.tag),
    .out_data      (out_blk.data),
    .vga_code      (vga_code),
    .signal_detect (signal_detect),
    .offset        (offset),
    .accumulator   (u_track.u_offset.accumulator),
    .window_last   (u_track.u_agc.window_last),
    .gate_tag      (u_track.u_agc.gate_tag),
    .gate_enter    (u_track.u_agc.u_gate.enter),
    .gated_end     (u_track.u_agc.gated_end),
    .converging_now(u_track.u_agc.converging),
    .rising_now    (u_track.u_agc.rising)
);
