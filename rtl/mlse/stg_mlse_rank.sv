// Smallest and second-smallest of the four state scores of one symbol.
module stg_mlse_rank
  import stg_mlse_pkg::*;
#(
    parameter int unsigned STATES = 4,
    parameter int unsigned WIDTH  = 12
) (
    input logic [STATES-1:0][WIDTH-1:0] score,
    output logic [WIDTH-1:0] minimum,
    output logic [WIDTH-1:0] second
);

  localparam int unsigned COUNT_W = $clog2(STATES);
  localparam bit MODULAR = WIDTH > SPREAD_W;

  logic [STATES-1:0][ STATES-1:0] ahead;  // ahead[i][j]: score i ranks ahead of score j
  logic [STATES-1:0][COUNT_W-1:0] rank;

  function automatic logic below(logic [WIDTH-1:0] left, logic [WIDTH-1:0] right);
    if (MODULAR) return precedes(SPREAD_W'(left), SPREAD_W'(right));
    return left < right;
  endfunction

  // PAIRWISE ORDER
  // Equal scores are ordered by index, so every score gets a distinct rank.
  always_comb begin
    for (int i = 0; i < STATES; i++) begin
      for (int j = 0; j < STATES; j++) begin
        if (i < j) begin
          ahead[i][j] = !below(score[j], score[i]);
        end else if (i > j) begin
          ahead[i][j] = below(score[i], score[j]);
        end else begin
          ahead[i][j] = 1'b0;
        end
      end
    end
  end

  // RANKS
  always_comb begin
    for (int i = 0; i < STATES; i++) begin
      rank[i] = '0;
      for (int j = 0; j < STATES; j++) begin
        rank[i] = rank[i] + COUNT_W'(ahead[j][i]);
      end
    end
  end

  // SELECTION
  always_comb begin
    minimum = '0;
    second  = '0;
    for (int i = 0; i < STATES; i++) begin
      minimum = minimum | ((rank[i] == COUNT_W'(0)) ? score[i] : '0);
      second  = second | ((rank[i] == COUNT_W'(1)) ? score[i] : '0);
    end
  end

endmodule
