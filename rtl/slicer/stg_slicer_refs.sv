// Branch references, speculative thresholds and margin bounds of one block's set.
module stg_slicer_refs
  import stg_pkg::*;
#(
    parameter int unsigned STATES = 4,
    parameter int unsigned THRESHOLDS = STATES - 1,
    parameter int unsigned BOUND_W = REF_W + 1
) (
    input level_t [STATES-1:0] level,
    input fb_t feedback,
    input logic [7:0] margin,
    output ref_t [STATES-1:0][STATES-1:0] refs,  // refs[s][t], s previous, t current
    output ref_t [STATES-1:0][THRESHOLDS-1:0] thresholds,
    output logic [STATES-1:0][THRESHOLDS-1:0][BOUND_W-1:0] bound_low,  // threshold - margin
    output logic [STATES-1:0][THRESHOLDS-1:0][BOUND_W-1:0] bound_high  // threshold + margin
);

  localparam int unsigned PRODUCT_W = LEVEL_W + FB_W;
  localparam logic signed [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) <<< (FB_FRAC - 1);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [BOUND_W-1:0] bound_t;

  product_t [STATES-1:0] echo;  // rounded h * L[s] before the shift
  ref_t [STATES-1:0] echo_level;
  bound_t margin_wide;

  // FEEDBACK PRODUCTS
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      echo[s] = PRODUCT_W'(feedback) * PRODUCT_W'(level[s]) + ROUND;
      echo_level[s] = REF_W'(echo[s] >>> FB_FRAC);
    end
  end

  // REFERENCES
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      for (int t = 0; t < STATES; t++) begin
        refs[s][t] = REF_W'(level[t]) + echo_level[s];
      end
    end
  end

  // THRESHOLDS AND BOUNDS
  assign margin_wide = BOUND_W'(margin);

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      for (int t = 0; t < THRESHOLDS; t++) begin
        thresholds[s][t] = REF_W'((BOUND_W'(refs[s][t]) + BOUND_W'(refs[s][t+1])) >>> 1);
        bound_low[s][t]  = bound_t'(thresholds[s][t]) - margin_wide;
        bound_high[s][t] = bound_t'(thresholds[s][t]) + margin_wide;
      end
    end
  end

endmodule
