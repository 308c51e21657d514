// Proof model of the synchronizer wrapper whose first stage may resolve a changing bit late.
module stg_sync_2ff #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);
  // A bit whose input changed before this edge keeps its old value when the solver picks
  // keep, but never on two edges in a row, so every crossing takes two or three edges.
  (* anyseq *) logic [WIDTH-1:0] keep;
  logic [WIDTH-1:0] first_q;
  logic [WIDTH-1:0] second_q;
  logic [WIDTH-1:0] late_q;
  logic [WIDTH-1:0] hold;
  logic torn;  // some changing bits taken and others kept on this edge

  assign hold = keep & ~late_q & (d ^ first_q);
  assign torn = |hold && |(~hold & (d ^ first_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q  <= RESET_VALUE;
      second_q <= RESET_VALUE;
      late_q   <= '0;
    end else begin
      first_q  <= (first_q & hold) | (d & ~hold);
      second_q <= first_q;
      late_q   <= hold;
    end
  end

  assign q = second_q;

endmodule
