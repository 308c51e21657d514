// Decisions of one core from the first decision and the per-symbol survivor maps.
module stg_mlse_path
  import stg_pkg::*;
#(
    parameter int unsigned STATES = 4,
    parameter int unsigned LENGTH = SUB_BLOCK
) (
    input sym_t first,
    input sym_t [LENGTH-1:1][STATES-1:0] step,  // step[k][s]: decision k after decision s
    output sym_t [LENGTH-1:0] decision
);

  localparam int unsigned LEVELS = $clog2(LENGTH);

  // Kogge-Stone composition. Position k is resolved to a single decision once the
  // span it covers reaches back to the first decision, so every later level only
  // selects with it.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    for (genvar k = 0; k < LENGTH; k++) begin : g_position
      localparam int unsigned SPAN = 1 << l;
      localparam int unsigned HALF = SPAN >> 1;

      if (l == 0 && k == 0) begin : g_known
        sym_t value;
        assign value = first;
      end else if (l == 0) begin : g_open
        sym_t [STATES-1:0] map;
        assign map = step[k];
      end else if (k < HALF) begin : g_known
        sym_t value;
        assign value = g_level[l-1].g_position[k].g_known.value;
      end else if (k < SPAN) begin : g_known
        sym_t value;
        assign value = g_level[l-1].g_position[k].g_open.map[
            g_level[l-1].g_position[k-HALF].g_known.value];
      end else begin : g_open
        sym_t [STATES-1:0] map;
        for (genvar s = 0; s < STATES; s++) begin : g_state
          assign map[s] = g_level[l-1].g_position[k].g_open.map[
              g_level[l-1].g_position[k-HALF].g_open.map[s]];
        end
      end
    end
  end

  for (genvar k = 0; k < LENGTH; k++) begin : g_decision
    assign decision[k] = g_level[LEVELS].g_position[k].g_known.value;
  end

endmodule
