// Trim tables, statistics and tracking with the set view opened into flat ports for unit layout.
module stg_trim_track_flat
  import stg_pkg::*;
#(
    parameter  int unsigned LANES       = 160,
    localparam int unsigned SLICE_W     = $clog2(SLICES),
    localparam int unsigned TABLE_LANES = (LANES < SLICES) ? LANES : SLICES
) (
    input  logic                                 clk_dsp,
    input  logic                                 rst_dsp_n,
    input  logic                                 in_valid,
    input  logic                                 in_tag,
    input  logic [    SLICE_W-1:0]               in_slice,
    input  set_t                                 set0,
    input  set_t                                 set1,
    input  logic                                 work_tag,
    input  logic                                 agc_run,
    input  logic                                 agc_fast,
    input  logic                                 agc_track,
    input  logic                                 eye_valid,
    input  logic [EYE_COUNT_W-1:0]               eye_closed,
    input  logic [      LANES-1:0][SAMPLE_W-1:0] trimmed,
    output logic [TABLE_LANES-1:0][  GAIN_W-1:0] stage_gain,
    output logic [TABLE_LANES-1:0][   OFS_W-1:0] stage_offset,
    output logic                                 out_valid,
    output logic                                 out_tag,
    output logic [      VGA_W-1:0]               vga_code,
    output logic                                 signal_detect,
    output logic                                 agc_settled,
    output logic [     SLICES-1:0][   OFS_W-1:0] offset
);
  stg_set_if sets ();

  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = work_tag;

  stg_trim_track #(
      .LANES(LANES)
  ) u_track (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .in_valid     (in_valid),
      .in_tag       (in_tag),
      .in_slice     (in_slice),
      .sets         (sets.stage),
      .agc_run      (agc_run),
      .agc_fast     (agc_fast),
      .agc_track    (agc_track),
      .eye_valid    (eye_valid),
      .eye_closed   (eye_closed),
      .trimmed      (trimmed),
      .stage_gain   (stage_gain),
      .stage_offset (stage_offset),
      .out_valid    (out_valid),
      .out_tag      (out_tag),
      .vga_code     (vga_code),
      .signal_detect(signal_detect),
      .agc_settled  (agc_settled),
      .offset       (offset)
  );

endmodule
