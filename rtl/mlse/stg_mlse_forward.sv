// Forward metrics of the core symbols of one MLSE sub-block.
module stg_mlse_forward
  import stg_pkg::*;
#(
    parameter  int unsigned STATES  = 4,
    localparam int unsigned OCTET_W = BM_W + 3,  // 8 branches
    localparam int unsigned CORE_W  = BM_W + 5   // up to 32 branches
) (
    input logic clk_dsp,
    input logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] metric,  // stage 2, core chunk
    input logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] core_octet,  // stage 4, core symbols 0-7
    input logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] warm_octet,  // stage 4, warm-up 8-15
    input logic [STATES-1:0][OCTET_W-1:0] warm_vector,  // stage 4, F after warm-up symbol 7
    output logic [SUB_BLOCK-1:0][STATES-1:0][CORE_W-1:0] forward  // stage 9
);

  localparam int unsigned WARM_W = BM_W + 4;  // 16 branches
  localparam int METRIC_STAGE = 2;
  localparam int START_STAGE = 5;  // W and the first step of each chain
  localparam int LAST_STAGE = 9;
  localparam int JUMP = SUB_BLOCK / 2 - 1;  // F_7 is W times the first core octet

  typedef logic [STATES-1:0][CORE_W-1:0] vector_t;
  typedef logic [STATES-1:0][STATES-1:0][BM_W-1:0] metric_t;

  // SCHEDULE
  // Two steps per stage, and forward_stage(k) is the stage that registers F_k. The lower
  // chain runs F_0 to F_6 from W and the upper chain F_8 to F_15 from F_7.
  function automatic int forward_stage(int k);
    if (k < JUMP) return START_STAGE + (k + 1) / 2;
    return START_STAGE + (k - JUMP + 1) / 2;
  endfunction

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
      metric_t metric_tap[METRIC_STAGE:STAGE-1];

      assign metric_tap[METRIC_STAGE] = metric[k];

      always_ff @(posedge clk_dsp) begin
        for (int n = METRIC_STAGE + 1; n < STAGE; n++) begin
          metric_tap[n] <= metric_tap[n-1];
        end
      end

      stg_mlse_vecmat #(
          .STATES(STATES),
          .VEC_W (CORE_W),
          .MAT_W (BM_W),
          .OUT_W (CORE_W)
      ) u_step (
          .vector(source),
          .matrix(metric_tap[STAGE-1]),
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
