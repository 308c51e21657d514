// Delay line of the core branch metrics of one MLSE sub-block, read by its forward and backward units.
module stg_mlse_line
  import stg_pkg::*;
  import stg_mlse_pkg::*;
#(
    parameter int unsigned STATES = 4
) (
    input logic clk_dsp,
    input logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] metric,  // stage 2, core chunk
    output logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] forward_metric,
    output logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] backward_metric
);

  typedef logic [STATES-1:0][STATES-1:0][BM_W-1:0] metric_t;

  // Symbol k reaches forward_metric at forward_read_stage(k) and backward_metric at
  // backward_read_stage(k)
  for (genvar k = 0; k < SUB_BLOCK; k++) begin : g_symbol
    localparam int FORWARD_READ = forward_read_stage(k);
    localparam int BACKWARD_READ = backward_read_stage(k);
    localparam int LAST_READ = (FORWARD_READ > BACKWARD_READ) ? FORWARD_READ : BACKWARD_READ;
    localparam int DEPTH = (LAST_READ > METRIC_STAGE) ? LAST_READ : METRIC_STAGE;

    metric_t tap[METRIC_STAGE:DEPTH];

    assign tap[METRIC_STAGE] = metric[k];

    always_ff @(posedge clk_dsp) begin
      for (int n = METRIC_STAGE + 1; n <= DEPTH; n++) begin
        tap[n] <= tap[n-1];
      end
    end

    // A symbol that a unit does not read gets the stage 2 value
    assign forward_metric[k]  = tap[(FORWARD_READ > 0) ? FORWARD_READ : METRIC_STAGE];
    assign backward_metric[k] = tap[(BACKWARD_READ > 0) ? BACKWARD_READ : METRIC_STAGE];
  end

endmodule
