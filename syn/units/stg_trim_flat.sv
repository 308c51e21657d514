// Input trim with its interfaces opened into flat ports for unit layout.
module stg_trim_flat
  import stg_pkg::*;
#(
    parameter  int unsigned LANES   = 160,
    localparam int unsigned SLICE_W = $clog2(SLICES)
) (
    input  logic                             clk_dsp,
    input  logic                             rst_dsp_n,
    input  logic                             in_valid,
    input  logic                             in_tag,
    input  logic [  LANES-1:0][   ADC_W-1:0] in_data,
    input  logic [SLICE_W-1:0]               in_slice,
    input  set_t                             set0,
    input  set_t                             set1,
    input  logic                             work_tag,
    input  logic                             agc_run,
    output logic                             out_valid,
    output logic                             out_tag,
    output logic [  LANES-1:0][SAMPLE_W-1:0] out_data,
    output logic [  VGA_W-1:0]               vga_code,
    output logic                             signal_detect,
    output logic [ SLICES-1:0][   OFS_W-1:0] offset
);
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(ADC_W)
  ) in_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) out_blk ();
  stg_set_if sets ();

  assign in_blk.valid = in_valid;
  assign in_blk.tag = in_tag;
  assign in_blk.data = in_data;
  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = work_tag;
  assign out_valid = out_blk.valid;
  assign out_tag = out_blk.tag;
  assign out_data = out_blk.data;

  stg_trim #(
      .LANES(LANES)
  ) u_trim (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .in_blk       (in_blk.dst),
      .in_slice     (in_slice),
      .sets         (sets.stage),
      .agc_run      (agc_run),
      .out_blk      (out_blk.src),
      .vga_code     (vga_code),
      .signal_detect(signal_detect),
      .offset       (offset)
  );

endmodule
