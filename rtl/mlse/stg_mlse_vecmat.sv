// Forward step: a state-metric row vector through a branch-metric matrix.
module stg_mlse_vecmat #(
    parameter int unsigned STATES = 4,
    parameter int unsigned VEC_W  = 11,
    parameter int unsigned MAT_W  = 9,
    parameter int unsigned OUT_W  = 11
) (
    input logic [STATES-1:0][VEC_W-1:0] vector,  // vector[s]
    input logic [STATES-1:0][STATES-1:0][MAT_W-1:0] matrix,  // matrix[s][t]
    output logic [STATES-1:0][OUT_W-1:0] result  // result[t]
);

  for (genvar t = 0; t < STATES; t++) begin : g_to
    logic [STATES-1:0][OUT_W-1:0] through;

    always_comb begin
      for (int s = 0; s < STATES; s++) begin
        through[s] = OUT_W'(vector[s]) + OUT_W'(matrix[s][t]);
      end
    end

    stg_mlse_min4 #(
        .WIDTH(OUT_W)
    ) u_min (
        .value  (through),
        .minimum(result[t])
    );
  end

endmodule
