// Sklansky prefix composition of per-lane decision maps across one block.
module stg_slicer_prefix
  import stg_pkg::*;
#(
    parameter int unsigned LANES  = 160,
    parameter int unsigned STATES = 4
) (
    input  sym_t [LANES-1:0][STATES-1:0] step,   // step[k][s]: decision of lane k after level s
    output sym_t [LANES-1:0][STATES-1:0] prefix  // prefix[k][c]: decision of lane k after carry c
);

  localparam int unsigned LEVELS = $clog2(LANES);

  // COMPOSITION LEVELS
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    sym_t [LANES-1:0][STATES-1:0] partial;

    if (l == 0) begin : g_first
      assign partial = step;
    end else begin : g_compose
      for (genvar k = 0; k < LANES; k++) begin : g_lane
        if (((k >> (l - 1)) & 1) == 1) begin : g_join
          localparam int unsigned SOURCE = ((k >> (l - 1)) << (l - 1)) - 1;

          for (genvar c = 0; c < STATES; c++) begin : g_carry
            assign partial[k][c] = g_level[l-1].partial[k][g_level[l-1].partial[SOURCE][c]];
          end
        end else begin : g_pass
          assign partial[k] = g_level[l-1].partial[k];
        end
      end
    end
  end

  assign prefix = g_level[LEVELS].partial;

endmodule
