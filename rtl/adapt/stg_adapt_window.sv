// Sign bits of the trimmed samples that the tap correlations of a block read, aligned to its slicer output.
module stg_adapt_window
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR,
    localparam int unsigned NT = ntaps(VARIANT),
    localparam int unsigned WINDOW = OBS_LANES + NT - 1
) (
    input logic clk_dsp,
    stg_blk_if.dst trim_blk,
    stg_set_if.stage sets,
    output logic [WINDOW-1:0] x_sign  // x_sign[w] = 1 when x_t[OBS_FIRST + w + M - NT + 1] < 0
);

  // The span of block b is complete once block b + LOOKAHEAD is at the trim output
  localparam int unsigned OBS_FIRST = obs_first(LANES);
  localparam int unsigned LOOKAHEAD = (OBS_FIRST + OBS_LANES + NT - 2) / LANES;
  localparam int unsigned HISTORY = LOOKAHEAD * LANES + NT - 1;
  localparam int unsigned SPAN = OBS_LANES + 2 * (NT - 1);
  localparam int unsigned ALIGN = lat_ffe(VARIANT, LANES) + LAT_SLICER - LOOKAHEAD;

  // SIGN STREAM
  // stream[0] is the sign of x_t[-(NT - 1)] of block b
  logic [LANES-1:0] block_sign;
  logic [HISTORY-1:0] history;
  // Bits of the stream outside the span are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HISTORY+LANES-1:0] stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPAN-1:0] span;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      block_sign[lane] = trim_blk.data[lane][SAMPLE_W-1];
    end
  end

  assign stream = {block_sign, history};
  assign span = stream[OBS_FIRST+:SPAN];

  always_ff @(posedge clk_dsp) begin
    history <= stream[HISTORY+LANES-1:LANES];
  end

  // MAIN CURSOR OF BLOCK B
  logic block_tag;
  logic [4:0] main;

  if (LOOKAHEAD == 0) begin : g_tag_now
    assign block_tag = trim_blk.tag;
  end else begin : g_tag_delay
    logic [LOOKAHEAD-1:0] tag_hist;

    always_ff @(posedge clk_dsp) begin
      tag_hist[0] <= trim_blk.tag;
      for (int stage = 1; stage < LOOKAHEAD; stage++) begin
        tag_hist[stage] <= tag_hist[stage-1];
      end
    end

    assign block_tag = tag_hist[LOOKAHEAD-1];
  end

  assign main = block_tag ? sets.set1.shape.main : sets.set0.shape.main;

  // WINDOW SELECT
  // A main cursor beyond NT - 1 shifts in zeros; the spec leaves those updates open.
  logic [WINDOW-1:0] selected;

  assign selected = WINDOW'(span >> main);

  // ALIGNMENT
  logic [ALIGN-1:0][WINDOW-1:0] delay;

  always_ff @(posedge clk_dsp) begin
    delay[0] <= selected;
    for (int stage = 1; stage < ALIGN; stage++) begin
      delay[stage] <= delay[stage-1];
    end
  end

  assign x_sign = delay[ALIGN-1];

endmodule
