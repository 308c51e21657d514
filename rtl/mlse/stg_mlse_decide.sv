// Scores, reliability flags and decisions of the core symbols of one MLSE sub-block.
module stg_mlse_decide
  import stg_pkg::*;
  import stg_mlse_pkg::*;
#(
    parameter int unsigned STATES = 4,
    parameter int unsigned LATENCY = 3,  // register stages to the output
    localparam int unsigned CORE_W = BM_W + 5  // up to 32 branches
) (
    input logic clk_dsp,
    input logic [SUB_BLOCK-1:0][STATES-1:0][CORE_W-1:0] forward,
    input logic [SUB_BLOCK-1:0][STATES-1:0][CORE_W-1:0] backward,
    input sym_t [SUB_BLOCK-1:1][STATES-1:0] step,  // step[k][s]: d_k after d_{k-1} = s
    input logic [7:0] threshold,  // mlse_rel_thr
    output sym_t [SUB_BLOCK-1:0] decision,
    output logic [SUB_BLOCK-1:0] flag
);

  localparam int unsigned SCORE_W = PM_W;  // 48 branches

  logic [SUB_BLOCK-1:0][STATES-1:0][SCORE_W-1:0] score;
  logic [SUB_BLOCK-1:0] close;  // second-smallest score within the threshold
  sym_t first;
  logic [SCORE_W-1:0] unused_first_minimum;  // only the index is needed
  sym_t [SUB_BLOCK-1:0] path;
  sym_t [SUB_BLOCK-1:0] decision_q[1:LATENCY];
  logic [SUB_BLOCK-1:0] flag_q[1:LATENCY];

  // SCORES AND FLAGS
  for (genvar k = 0; k < SUB_BLOCK; k++) begin : g_score
    logic [SCORE_W-1:0] minimum;
    logic [SCORE_W-1:0] second;
    logic [SPREAD_W-1:0] gap;  // at most 126
    logic [1:0][SCORE_W-SPREAD_W-1:0] unused_high;  // the gap needs only the low bits

    always_comb begin
      for (int t = 0; t < STATES; t++) begin
        score[k][t] = SCORE_W'(forward[k][t]) + SCORE_W'(backward[k][t]);
      end
    end

    stg_mlse_rank #(
        .STATES(STATES),
        .WIDTH (SCORE_W)
    ) u_rank (
        .score  (score[k]),
        .minimum(minimum),
        .second (second)
    );

    assign gap = SPREAD_W'(second) - SPREAD_W'(minimum);
    assign unused_high = {second[SCORE_W-1:SPREAD_W], minimum[SCORE_W-1:SPREAD_W]};
    assign close[k] = gap < threshold;
  end

  // DECISIONS
  stg_mlse_argmin4 #(
      .WIDTH(SCORE_W)
  ) u_first (
      .value  (score[0]),
      .minimum(unused_first_minimum),
      .index  (first)
  );

  stg_mlse_path #(
      .STATES(STATES),
      .LENGTH(SUB_BLOCK)
  ) u_path (
      .first   (first),
      .step    (step),
      .decision(path)
  );

  // OUTPUT
  always_ff @(posedge clk_dsp) begin
    decision_q[1] <= path;
    flag_q[1] <= close;
    for (int n = 2; n <= LATENCY; n++) begin
      decision_q[n] <= decision_q[n-1];
      flag_q[n] <= flag_q[n-1];
    end
  end

  assign decision = decision_q[LATENCY];
  assign flag = flag_q[LATENCY];

endmodule
