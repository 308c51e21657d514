// FFE window with its interfaces opened into flat ports for unit layout.
module stg_ffe_window_layout
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR,
    localparam int unsigned NT = ntaps(VARIANT),
    localparam int unsigned LANE_GROUPS = (LANES + COPY_LANES - 1) / COPY_LANES,
    localparam int unsigned GROUP_WINDOW = COPY_LANES + NT - 1,
    localparam int unsigned TAP_COPIES = (LANES + TAP_COPY_LANES - 1) / TAP_COPY_LANES
) (
    input  logic                                                    clk_dsp,
    input  logic                                                    rst_dsp_n,
    input  logic                                                    in_valid,
    input  logic                                                    in_tag,
    input  logic  [      LANES-1:0][    SAMPLE_W-1:0]               in_data,
    input  set_t                                                    set0,
    input  set_t                                                    set1,
    output logic  [LANE_GROUPS-1:0][GROUP_WINDOW-1:0][SAMPLE_W-1:0] window,
    output coef_t [ TAP_COPIES-1:0][          NT-1:0]               coef,
    output logic                                                    out_valid,
    output logic                                                    out_tag
);
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) in_blk ();
  stg_set_if sets ();

  assign in_blk.valid = in_valid;
  assign in_blk.tag = in_tag;
  assign in_blk.data = in_data;
  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = 1'b0;  // the window reads the sets by block tag only

  stg_ffe_window #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_window (
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .in_blk     (in_blk.dst),
      .sets       (sets.stage),
      .window     (window),
      .coef       (coef),
      .out_valid  (out_valid),
      .out_tag    (out_tag)
  );

endmodule
