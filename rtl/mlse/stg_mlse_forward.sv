// Forward metrics of the core symbols of one MLSE sub-block.
module stg_mlse_forward
  import stg_pkg::*;
  import stg_mlse_pkg::*;
#(
    parameter  int unsigned STATES  = 4,
    localparam int unsigned OCTET_W = BM_W + 3,  // 8 branches
    localparam int unsigned CORE_W  = BM_W + 5   // up to 32 branches
) (
    input logic clk_dsp,
    input logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] metric,  // forward_read_stage(k)
    input logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] core_octet,  // stage 4, core symbols 0-7
    input logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] warm_octet,  // stage 4, warm-up 8-15
    input logic [STATES-1:0][OCTET_W-1:0] warm_vector,  // stage 4, F after warm-up symbol 7
    output logic [SUB_BLOCK-1:0][STATES-1:0][CORE_W-1:0] forward  // stage 9
);

  localparam int unsigned WARM_W = BM_W + 4;  // 16 branches
  localparam int JUMP = CORE_JUMP;  // F_7 is W times the first core octet

  typedef logic [STATES-1:0][CORE_W-1:0] vector_t;
  typedef logic [STATES-1:0][STATES-1:0][BM_W-1:0] metric_t;

  logic [STATES-1:0][WARM_W-1:0] warm;  // W, F after the warm-up
  vector_t warm_core;
  metric_t unused_jump_metric;  // symbol 7 is inside the octet

  assign unused_jump_metric = metric[JUMP];

  // WARM-UP
  stg_mlse_vecmat #(
      .STATES(STATES),
      .VEC_W (OCTET_W),
      .MAT_W (OCTET_W),
      .OUT_W (WARM_W)
  ) u_warm (
      .vector(warm_vector),
      .matrix(warm_octet),
      .result(warm)
  );

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      warm_core[s] = CORE_W'(warm[s]);
    end
  end

  // CHAINS
  for (genvar k = 0; k < SUB_BLOCK; k++) begin : g_step
    localparam int STAGE = forward_stage(k);

    vector_t source;
    vector_t result;
    vector_t tap[STAGE:LAST_STAGE];

    if (k == 0 || k == JUMP) begin : g_from_warm
      assign source = warm_core;
    end else if (forward_stage(k - 1) == STAGE) begin : g_same_stage
      assign source = g_step[k-1].result;
    end else begin : g_registered
      assign source = g_step[k-1].tap[STAGE-1];
    end

    if (k == JUMP) begin : g_jump
      stg_mlse_vecmat #(
          .STATES(STATES),
          .VEC_W (CORE_W),
          .MAT_W (OCTET_W),
          .OUT_W (CORE_W)
      ) u_step (
          .vector(source),
          .matrix(core_octet),
          .result(result)
      );
    end else begin : g_single
      stg_mlse_vecmat #(
          .STATES(STATES),
          .VEC_W (CORE_W),
          .MAT_W (BM_W),
          .OUT_W (CORE_W)
      ) u_step (
          .vector(source),
          .matrix(metric[k]),
          .result(result)
      );
    end

    always_ff @(posedge clk_dsp) begin
      tap[STAGE] <= result;
      for (int n = STAGE + 1; n <= LAST_STAGE; n++) begin
        tap[n] <= tap[n-1];
      end
    end

    assign forward[k] = tap[LAST_STAGE];
  end

endmodule
