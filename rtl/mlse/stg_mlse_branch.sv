// Branch metrics of one symbol against the sixteen references.
module stg_mlse_branch
  import stg_pkg::*;
#(
    parameter int unsigned STATES = 4
) (
    input y_t sample,
    input ref_t [STATES-1:0][STATES-1:0] refs,  // refs[s][t]
    output logic [STATES-1:0][STATES-1:0][BM_W-1:0] metric  // metric[s][t]
);

  // The references stay within -255 to +255 (an 8-bit level plus an echo of at most 128), so
  // every difference fits in REF_W bits.
  localparam int unsigned DIFF_W = REF_W;
  localparam logic [DIFF_W-1:0] METRIC_MAX = DIFF_W'((1 << BM_W) - 1);

  for (genvar s = 0; s < STATES; s++) begin : g_from
    for (genvar t = 0; t < STATES; t++) begin : g_to
      logic signed [DIFF_W-1:0] difference;
      logic [DIFF_W-1:0] distance;

      assign difference = DIFF_W'(sample) - DIFF_W'(refs[s][t]);
      assign distance = difference[DIFF_W-1] ? DIFF_W'(-difference) : DIFF_W'(difference);
      assign metric[s][t] = (distance > METRIC_MAX) ? BM_W'(METRIC_MAX) : BM_W'(distance);
    end
  end

endmodule
