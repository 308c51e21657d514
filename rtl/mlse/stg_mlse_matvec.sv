// Backward step: a branch-metric matrix applied to a state-metric column vector.
module stg_mlse_matvec #(
    parameter int unsigned STATES = 4,
    parameter int unsigned MAT_W  = 9,
    parameter int unsigned VEC_W  = 11,
    parameter int unsigned OUT_W  = 11
) (
    input logic [STATES-1:0][STATES-1:0][MAT_W-1:0] matrix,  // matrix[s][t]
    input logic [STATES-1:0][VEC_W-1:0] vector,  // vector[t]
    output logic [STATES-1:0][OUT_W-1:0] result  // result[s]
);

  for (genvar s = 0; s < STATES; s++) begin : g_from
    logic [STATES-1:0][OUT_W-1:0] through;

    always_comb begin
      for (int t = 0; t < STATES; t++) begin
        through[t] = OUT_W'(matrix[s][t]) + OUT_W'(vector[t]);
      end
    end

    stg_mlse_min4 #(
        .WIDTH(OUT_W)
    ) u_min (
        .value  (through),
        .minimum(result[s])
    );
  end

endmodule
