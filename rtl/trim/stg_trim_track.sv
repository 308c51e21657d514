// Slice tables, block statistics, offset tracking and AGC of the input trim.
module stg_trim_track
  import stg_pkg::*;
#(
    parameter  int unsigned LANES       = 160,
    parameter  int unsigned GATE_DELAY  = 8,
    localparam int unsigned SLICE_W     = $clog2(SLICES),
    localparam int unsigned TABLE_LANES = (LANES < SLICES) ? LANES : SLICES
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,
    input logic in_tag,
    input logic [SLICE_W-1:0] in_slice,
    stg_set_if.stage sets,
    input logic agc_run,  // gain steps allowed
    input logic agc_fast,
    input logic agc_track,
    input logic eye_valid,
    input logic [EYE_COUNT_W-1:0] eye_closed,
    input logic [LANES-1:0][SAMPLE_W-1:0] trimmed,
    output logic [TABLE_LANES-1:0][GAIN_W-1:0] stage_gain,  // entry of lane k is k mod 32
    output logic [TABLE_LANES-1:0][OFS_W-1:0] stage_offset,
    output logic out_valid,
    output logic out_tag,
    output logic [VGA_W-1:0] vga_code,
    output logic signal_detect,
    output logic [SLICES-1:0][OFS_W-1:0] offset
);

  localparam int unsigned LANES_PER_SLICE = (LANES + SLICES - 1) / SLICES;
  localparam int unsigned SUM_W = SAMPLE_W + $clog2(LANES_PER_SLICE);
  localparam int unsigned OBS_FIRST = obs_first(LANES);
  localparam int unsigned MAGNITUDE_W = SAMPLE_W + $clog2(OBS_LANES);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // |-128| is 128, so the magnitude is unsigned
  function automatic logic [SAMPLE_W-1:0] magnitude_of(sample_t sample);
    return sample[SAMPLE_W-1] ? SAMPLE_W'(-sample) : SAMPLE_W'(sample);
  endfunction

  // CONFIGURATION
  // Only the trim fields of the two sets are read here
  /* verilator lint_off UNUSEDSIGNAL */
  set_t in_set;
  set_t out_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_set  = sets.view(in_tag);
  assign out_set = sets.view(out_tag);

  // SLICE TABLES ONTO LANES
  logic [TABLE_LANES-1:0][GAIN_W-1:0] lane_gain;
  logic [TABLE_LANES-1:0][ OFS_W-1:0] lane_offset;

  stg_trim_rotate #(
      .WIDTH   (GAIN_W),
      .OUTPUTS (TABLE_LANES),
      .BACKWARD(1'b0)
  ) u_gain_rotate (
      .entries(in_set.ctrl.trim_gain),
      .amount (in_slice),
      .rotated(lane_gain)
  );

  stg_trim_rotate #(
      .WIDTH   (OFS_W),
      .OUTPUTS (TABLE_LANES),
      .BACKWARD(1'b0)
  ) u_offset_rotate (
      .entries(offset),
      .amount (in_slice),
      .rotated(lane_offset)
  );

  // STAGE 1 REGISTER
  logic               stage_valid;
  logic               stage_tag;
  logic [SLICE_W-1:0] stage_slice;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      stage_valid <= 1'b0;
      stage_tag   <= 1'b0;
      stage_slice <= '0;
    end else begin
      stage_valid <= in_valid;
      stage_tag   <= in_tag;
      stage_slice <= in_slice;
    end
  end

  always_ff @(posedge clk_dsp) begin
    stage_gain   <= lane_gain;
    stage_offset <= lane_offset;
  end

  // BLOCK STATISTICS
  sum_t [TABLE_LANES-1:0] lane_sum;
  logic [MAGNITUDE_W-1:0] magnitude;

  always_comb begin
    lane_sum = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_sum[lane%SLICES] += SUM_W'($signed(trimmed[lane]));
    end
  end

  always_comb begin
    magnitude = '0;
    for (int unsigned lane = 0; lane < OBS_LANES; lane++) begin
      magnitude += MAGNITUDE_W'(magnitude_of(trimmed[OBS_FIRST+lane]));
    end
  end

  // OUTPUT REGISTER
  logic [    SLICE_W-1:0] out_slice;
  sum_t [TABLE_LANES-1:0] out_lane_sum;
  logic [MAGNITUDE_W-1:0] out_magnitude;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      out_valid     <= 1'b0;
      out_tag       <= 1'b0;
      out_slice     <= '0;
      out_magnitude <= '0;
    end else begin
      out_valid     <= stage_valid;
      out_tag       <= stage_tag;
      out_slice     <= stage_slice;
      out_magnitude <= stage_valid ? magnitude : '0;
    end
  end

  always_ff @(posedge clk_dsp) begin
    out_lane_sum <= lane_sum;
  end

  // OFFSET TRACKING
  // The block on the output updates the accumulators at the end of its cycle, so block b + 3 is
  // the first to be trimmed with the update of block b
  logic [SLICES-1:0][SUM_W-1:0] slice_lane_sum;

  always_comb begin
    slice_lane_sum = '0;
    slice_lane_sum[TABLE_LANES-1:0] = out_lane_sum;
  end

  stg_trim_offset #(
      .SUM_W(SUM_W)
  ) u_offset (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .update   (out_valid && out_set.ctrl.ofs_track_en),
      .mu       (out_set.ctrl.ofs_mu),
      .slice    (out_slice),
      .lane_sum (slice_lane_sum),
      .offset   (offset)
  );

  // AGC AND SIGNAL DETECT
  stg_trim_agc #(
      .GATE_DELAY(GATE_DELAY)
  ) u_agc (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .sets         (sets),
      .magnitude    (out_magnitude),
      .mag_valid    (out_valid),
      .mag_tag      (out_tag),
      .agc_run      (agc_run),
      .agc_fast     (agc_fast),
      .agc_track    (agc_track),
      .eye_valid    (eye_valid),
      .eye_closed   (eye_closed),
      .vga_code     (vga_code),
      .signal_detect(signal_detect)
  );

endmodule
