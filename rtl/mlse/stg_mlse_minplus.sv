// Min-plus product of two 4x4 branch-metric matrices.
module stg_mlse_minplus #(
    parameter int unsigned STATES  = 4,
    parameter int unsigned LEFT_W  = 6,
    parameter int unsigned RIGHT_W = 6,
    parameter int unsigned OUT_W   = 7
) (
    input  logic [STATES-1:0][STATES-1:0][ LEFT_W-1:0] left,    // left[s][m], earlier symbols
    input  logic [STATES-1:0][STATES-1:0][RIGHT_W-1:0] right,   // right[m][t], later symbols
    output logic [STATES-1:0][STATES-1:0][  OUT_W-1:0] product
);

  for (genvar s = 0; s < STATES; s++) begin : g_from
    for (genvar t = 0; t < STATES; t++) begin : g_to
      logic [STATES-1:0][OUT_W-1:0] through;  // cost through middle state m

      always_comb begin
        for (int m = 0; m < STATES; m++) begin
          through[m] = OUT_W'(left[s][m]) + OUT_W'(right[m][t]);
        end
      end

      stg_mlse_min4 #(
          .WIDTH(OUT_W)
      ) u_min (
          .value  (through),
          .minimum(product[s][t])
      );
    end
  end

endmodule
