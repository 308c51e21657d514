// Backward metrics and survivor maps of the core symbols of one MLSE sub-block.
module stg_mlse_backward
  import stg_pkg::*;
  import stg_mlse_pkg::*;
#(
    parameter  int unsigned STATES  = 4,
    localparam int unsigned OCTET_W = BM_W + 3,  // 8 branches
    localparam int unsigned CORE_W  = BM_W + 5   // up to 32 branches
) (
    input logic clk_dsp,
    input logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] metric,  // backward_read_stage(k)
    input logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] core_octet,  // stage 4, core symbols 8-15
    input logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] ahead_octet,  // stage 4, lookahead 0-7
    input logic [STATES-1:0][OCTET_W-1:0] ahead_vector,  // stage 4, B before lookahead symbol 8
    output logic [SUB_BLOCK-1:0][STATES-1:0][CORE_W-1:0] backward,  // stage 9
    output sym_t [SUB_BLOCK-1:1][STATES-1:0] step  // stage 9, step[k][s]: d_k after d_{k-1} = s
);

  localparam int unsigned AHEAD_W = BM_W + 4;  // 16 branches
  localparam int LAST = CORE_LAST;
  localparam int JUMP = CORE_JUMP;  // B_7 is the second core octet times A

  typedef logic [STATES-1:0][CORE_W-1:0] vector_t;
  typedef logic [STATES-1:0][STATES-1:0][BM_W-1:0] metric_t;
  typedef sym_t [STATES-1:0] map_t;

  logic [STATES-1:0][AHEAD_W-1:0] ahead;  // A, B after the last core symbol
  vector_t ahead_core;
  metric_t unused_first_metric;  // B starts after symbol 0

  assign unused_first_metric = metric[0];

  // LOOKAHEAD
  stg_mlse_matvec #(
      .STATES(STATES),
      .MAT_W (OCTET_W),
      .VEC_W (OCTET_W),
      .OUT_W (AHEAD_W)
  ) u_ahead (
      .matrix(ahead_octet),
      .vector(ahead_vector),
      .result(ahead)
  );

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      ahead_core[s] = CORE_W'(ahead[s]);
    end
  end

  // CHAINS
  // Each single step from B_k to B_{k-1} also gives the survivor map of symbol k.
  for (genvar k = 0; k <= LAST; k++) begin : g_step
    localparam int STAGE = backward_stage(k);

    vector_t result;
    vector_t tap[STAGE:LAST_STAGE];

    if (k == LAST) begin : g_ahead
      assign result = ahead_core;
    end else begin : g_chain
      vector_t source;

      if (k == LAST - 1 || k == JUMP) begin : g_from_ahead
        assign source = ahead_core;
      end else if (backward_stage(k + 1) == STAGE) begin : g_same_stage
        assign source = g_step[k+1].result;
      end else begin : g_registered
        assign source = g_step[k+1].tap[STAGE-1];
      end

      if (k == JUMP) begin : g_jump
        stg_mlse_matvec #(
            .STATES(STATES),
            .MAT_W (OCTET_W),
            .VEC_W (CORE_W),
            .OUT_W (CORE_W)
        ) u_step (
            .matrix(core_octet),
            .vector(source),
            .result(result)
        );
      end else begin : g_single
        map_t choice;
        map_t map_tap[STAGE:LAST_STAGE];

        stg_mlse_survivor #(
            .STATES(STATES),
            .MAT_W (BM_W),
            .VEC_W (CORE_W),
            .OUT_W (CORE_W)
        ) u_step (
            .matrix(metric[k+1]),
            .vector(source),
            .result(result),
            .choice(choice)
        );

        always_ff @(posedge clk_dsp) begin
          map_tap[STAGE] <= choice;
          for (int n = STAGE + 1; n <= LAST_STAGE; n++) begin
            map_tap[n] <= map_tap[n-1];
          end
        end

        assign step[k+1] = map_tap[LAST_STAGE];
      end
    end

    always_ff @(posedge clk_dsp) begin
      tap[STAGE] <= result;
      for (int n = STAGE + 1; n <= LAST_STAGE; n++) begin
        tap[n] <= tap[n-1];
      end
    end

    assign backward[k] = tap[LAST_STAGE];
  end

  // SURVIVOR MAP OF SYMBOL 8
  // B_7 comes from the octet, so the map of symbol 8 is one more step from B_8.
  vector_t unused_own_result;  // B_7 is already known
  map_t own_choice;

  stg_mlse_survivor #(
      .STATES(STATES),
      .MAT_W (BM_W),
      .VEC_W (CORE_W),
      .OUT_W (CORE_W)
  ) u_own_map (
      .matrix(metric[JUMP+1]),
      .vector(g_step[JUMP+1].tap[OWN_MAP_STAGE-1]),
      .result(unused_own_result),
      .choice(own_choice)
  );

  always_ff @(posedge clk_dsp) begin
    step[JUMP+1] <= own_choice;
  end

endmodule
