// FFE window with its interfaces opened into flat ports, for equivalence runs. Only main
// cursors of 0 to NT - 1 are passed on, because the data is unspecified for larger ones.
module stg_ffe_window_flat
  import stg_pkg::*;
#(
    parameter  int unsigned LANES        = 16,
    parameter  variant_e    VARIANT      = VARIANT_LR,
    localparam int unsigned NT           = ntaps(VARIANT),
    localparam int unsigned LANE_GROUPS  = (LANES + COPY_LANES - 1) / COPY_LANES,
    localparam int unsigned GROUP_WINDOW = COPY_LANES + NT - 1,
    localparam int unsigned TAP_COPIES   = (LANES + TAP_COPY_LANES - 1) / TAP_COPY_LANES
) (
    input  logic                                                    clk_dsp,
    input  logic                                                    rst_dsp_n,
    input  logic                                                    in_valid,
    input  logic                                                    in_tag,
    input  logic  [      LANES-1:0][    SAMPLE_W-1:0]               in_data,
    input  set_t                                                    set0,
    input  set_t                                                    set1,
    input  logic                                                    work_tag,
    output logic  [LANE_GROUPS-1:0][GROUP_WINDOW-1:0][SAMPLE_W-1:0] window,
    output coef_t [ TAP_COPIES-1:0][          NT-1:0]               coef,
    output logic                                                    out_valid,
    output logic                                                    out_tag
);

  function automatic set_t in_range(set_t set);
    set_t result = set;
    if (int'(set.shape.main) >= int'(NT)) result.shape.main = '0;
    return result;
  endfunction

  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) in_blk ();
  stg_set_if sets ();

  assign in_blk.valid  = in_valid;
  assign in_blk.tag    = in_tag;
  assign in_blk.data   = in_data;
  assign sets.set0     = in_range(set0);
  assign sets.set1     = in_range(set1);
  assign sets.work_tag = work_tag;

  stg_ffe_window #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_dut (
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
