// Branch metrics of one sixteen-symbol chunk of an MLSE window.
module stg_mlse_metrics
  import stg_pkg::*;
#(
    parameter int unsigned STATES = 4
) (
    input logic clk_dsp,
    input y_t [SUB_BLOCK-1:0] sample,  // stage 1
    input ref_t [STATES-1:0][STATES-1:0] refs,  // stage 1, references of block b
    output logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] metric  // stage 2
);

  for (genvar k = 0; k < SUB_BLOCK; k++) begin : g_symbol
    logic [STATES-1:0][STATES-1:0][BM_W-1:0] branch;

    stg_mlse_branch #(
        .STATES(STATES)
    ) u_branch (
        .sample(sample[k]),
        .refs  (refs),
        .metric(branch)
    );

    always_ff @(posedge clk_dsp) begin
      metric[k] <= branch;
    end
  end

endmodule
