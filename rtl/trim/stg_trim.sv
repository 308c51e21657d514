// Input trim: per-slice offset and gain, offset tracking, AGC and signal detect.
module stg_trim
  import stg_pkg::*;
#(
    parameter  int unsigned LANES   = 160,
    parameter  variant_e    VARIANT = VARIANT_LR,
    localparam int unsigned SLICE_W = $clog2(SLICES)
) (
    input  logic                                         clk_dsp,
    input  logic                                         rst_dsp_n,
           stg_blk_if.dst                                in_blk,
    input  logic            [    SLICE_W-1:0]            in_slice,
           stg_set_if.stage                              sets,
    input  logic                                         agc_run,        // gain steps allowed
    input  logic                                         agc_fast,       // 1 in the AGC state
    input  logic                                         agc_track,      // 1 in TRACK and REACQUIRE
    input  logic                                         eye_valid,      // detector stage-3 input
    input  logic            [EYE_COUNT_W-1:0]            eye_closed,
           stg_blk_if.src                                out_blk,
    output logic            [      VGA_W-1:0]            vga_code,
    output logic                                         signal_detect,
    output logic                                         agc_settled,
    output logic            [     SLICES-1:0][OFS_W-1:0] offset
);

  localparam int unsigned TABLE_LANES = (LANES < SLICES) ? LANES : SLICES;
  localparam int unsigned LANE_GROUPS = (LANES + COPY_LANES - 1) / COPY_LANES;

  logic [      LANES-1:0][SAMPLE_W-1:0] trimmed;
  logic [TABLE_LANES-1:0][  GAIN_W-1:0] stage_gain;
  logic [TABLE_LANES-1:0][   OFS_W-1:0] stage_offset;

  // TABLES, STATISTICS AND TRACKING
  stg_trim_track #(
      .LANES     (LANES),
      .GATE_DELAY(agc_gate_delay(VARIANT, LANES))
  ) u_track (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .in_valid     (in_blk.valid),
      .in_tag       (in_blk.tag),
      .in_slice     (in_slice),
      .sets         (sets),
      .agc_run      (agc_run),
      .agc_fast     (agc_fast),
      .agc_track    (agc_track),
      .eye_valid    (eye_valid),
      .eye_closed   (eye_closed),
      .trimmed      (trimmed),
      .stage_gain   (stage_gain),
      .stage_offset (stage_offset),
      .out_valid    (out_blk.valid),
      .out_tag      (out_blk.tag),
      .vga_code     (vga_code),
      .signal_detect(signal_detect),
      .agc_settled  (agc_settled),
      .offset       (offset)
  );

  // LANE GROUPS
  // Lane k is trimmed with the table entry of slice position k mod 32
  for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
    localparam int unsigned FIRST = group * COPY_LANES;
    localparam int unsigned COUNT = (LANES - FIRST < COPY_LANES) ? LANES - FIRST : COPY_LANES;

    logic [COUNT-1:0][GAIN_W-1:0] gain;
    logic [COUNT-1:0][ OFS_W-1:0] lane_offset;

    for (genvar lane = 0; lane < COUNT; lane++) begin : g_lane
      assign gain[lane]        = stage_gain[(FIRST+lane)%SLICES];
      assign lane_offset[lane] = stage_offset[(FIRST+lane)%SLICES];
    end

    stg_trim_lanes #(
        .LANES(COUNT)
    ) u_lanes (
        .clk_dsp  (clk_dsp),
        .rst_dsp_n(rst_dsp_n),
        .in_valid (in_blk.valid),
        .in_data  (in_blk.data[FIRST+:COUNT]),
        .gain     (gain),
        .offset   (lane_offset),
        .trimmed  (trimmed[FIRST+:COUNT]),
        .out_data (out_blk.data[FIRST+:COUNT])
    );
  end

endmodule
