// Feed-forward equalizer over the trimmed block stream.
module stg_ffe
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_blk_if.dst in_blk,
    stg_set_if.stage sets,
    stg_blk_if.src out_blk
);

  localparam int unsigned NT = ntaps(VARIANT);
  localparam int unsigned LANE_GROUPS = (LANES + COPY_LANES - 1) / COPY_LANES;
  localparam int unsigned GROUP_WINDOW = COPY_LANES + NT - 1;
  localparam int unsigned TAP_COPIES = (LANES + TAP_COPY_LANES - 1) / TAP_COPY_LANES;

  // WINDOW
  logic [LANE_GROUPS-1:0][GROUP_WINDOW-1:0][SAMPLE_W-1:0] window;
  coef_t [TAP_COPIES-1:0][NT-1:0] coef;

  stg_ffe_window #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_window (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk(in_blk),
      .sets(sets),
      .window(window),
      .coef(coef),
      .out_valid(out_blk.valid),
      .out_tag(out_blk.tag)
  );

  // LANES
  // Lane k reads window samples k .. k + NT - 1 from its group's copy and the taps from
  // its own tap copy, and tap j meets sample k + NT - 1 - j.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned GROUP = lane / COPY_LANES;
    localparam int unsigned OFFSET = lane % COPY_LANES;
    localparam int unsigned TAP_COPY = lane / TAP_COPY_LANES;
    logic [NT-1:0][SAMPLE_W-1:0] samples;

    always_comb begin
      for (int tap = 0; tap < NT; tap++) begin
        samples[tap] = window[GROUP][OFFSET+NT-1-tap];
      end
    end

    stg_ffe_lane #(
        .VARIANT(VARIANT)
    ) u_lane (
        .clk_dsp(clk_dsp),
        .samples(samples),
        .coef(coef[TAP_COPY]),
        .y(out_blk.data[lane])
    );
  end

endmodule
