// Speculative decisions, errors and margin flags of one lane for every previous level.
module stg_slicer_lane
  import stg_pkg::*;
#(
    parameter int unsigned STATES = 4,
    parameter int unsigned THRESHOLDS = STATES - 1,
    parameter int unsigned BOUND_W = REF_W + 1
) (
    input y_t sample,
    input ref_t [STATES-1:0][STATES-1:0] refs,
    input ref_t [STATES-1:0][THRESHOLDS-1:0] thresholds,
    input logic [STATES-1:0][THRESHOLDS-1:0][BOUND_W-1:0] bound_low,
    input logic [STATES-1:0][THRESHOLDS-1:0][BOUND_W-1:0] bound_high,
    output sym_t [STATES-1:0] decision,  // decision[s] for previous level s
    output err_t [STATES-1:0] error,
    output logic [STATES-1:0] flag
);

  localparam int unsigned DIFF_W = REF_W + 1;
  localparam int ERR_MAX = (1 << (ERR_W - 1)) - 1;
  localparam int ERR_MIN = -(1 << (ERR_W - 1));

  typedef logic signed [BOUND_W-1:0] bound_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  bound_t sample_wide;
  logic [STATES-1:0][THRESHOLDS-1:0] above;
  logic [STATES-1:0][THRESHOLDS-1:0] near;
  diff_t [STATES-1:0] difference;

  assign sample_wide = BOUND_W'(sample);

  // THRESHOLD COMPARES
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      for (int t = 0; t < THRESHOLDS; t++) begin
        above[s][t] = sample_wide > bound_t'(thresholds[s][t]);
        near[s][t]  = (sample_wide > bound_t'(bound_low[s][t]))
                    && (sample_wide < bound_t'(bound_high[s][t]));
      end
    end
  end

  // DECISION PER PREVIOUS LEVEL
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      decision[s] = '0;
      for (int t = 0; t < THRESHOLDS; t++) begin
        decision[s] = decision[s] + SYM_W'(above[s][t]);
      end
      flag[s] = |near[s];
    end
  end

  // ERROR PER PREVIOUS LEVEL
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      difference[s] = diff_t'(sample) - diff_t'(refs[s][decision[s]]);
      if (difference[s] > diff_t'(ERR_MAX)) begin
        error[s] = err_t'(ERR_MAX);
      end else if (difference[s] < diff_t'(ERR_MIN)) begin
        error[s] = err_t'(ERR_MIN);
      end else begin
        error[s] = err_t'(difference[s]);
      end
    end
  end

endmodule
