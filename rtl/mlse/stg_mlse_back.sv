// Forward and backward recursions, decisions and reliability flags of one MLSE sub-block.
module stg_mlse_back
  import stg_pkg::*;
#(
    parameter int unsigned STATES  = 4,
    parameter int unsigned PAIR_W  = BM_W + 1,
    parameter int unsigned QUAD_W  = BM_W + 2,
    parameter int unsigned OCTET_W = BM_W + 3
) (
    input logic clk_dsp,
    input logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] metric,  // stage 2
    input logic [SUB_BLOCK/2-1:0][STATES-1:0][STATES-1:0][PAIR_W-1:0] pair,  // stage 3
    input logic [SUB_BLOCK/4-1:0][STATES-1:0][STATES-1:0][QUAD_W-1:0] quad,  // stage 4
    input logic [1:0][STATES-1:0][STATES-1:0][QUAD_W-1:0] triple,  // stage 4, symbols 1-3, 12-14
    input logic [1:0][STATES-1:0][STATES-1:0][OCTET_W-1:0] octet,  // stage 5
    input logic [1:0][STATES-1:0][STATES-1:0][OCTET_W-1:0] warm_octet,  // stage 5, chunk before
    input logic [1:0][STATES-1:0][STATES-1:0][OCTET_W-1:0] ahead_octet,  // stage 5, chunk after
    input logic [7:0] threshold,  // stage 11, mlse_rel_thr
    output sym_t [SUB_BLOCK-1:0] decision,  // stage 12
    output logic [SUB_BLOCK-1:0] flag  // stage 12
);

  // Metric widths: a metric over at most 2^n branches of at most 63 fits BM_W + n bits
  localparam int unsigned WARM_W = BM_W + 4;  // 16 branches
  localparam int unsigned CORE_W = BM_W + 5;  // up to 32 branches
  localparam int unsigned SCORE_W = PM_W;  // 48 branches

  // Pipeline stages, counted from the FFE block at the unit input
  localparam int unsigned METRIC_STAGE = 2;
  localparam int unsigned PAIR_STAGE = 3;
  localparam int unsigned QUAD_STAGE = 4;
  localparam int unsigned OCTET_STAGE = 5;
  localparam int unsigned VECTOR_STAGE = 7;  // F before the core, B at its last symbol
  localparam int unsigned SCORE_STAGE = 10;  // all F and B of the core
  localparam int unsigned DECIDE_STAGE = 11;

  // Product list: 16 metrics, 8 pairs, 4 quads, 2 triples, 2 octets of the core chunk
  localparam int PAIR_BASE = SUB_BLOCK;
  localparam int QUAD_BASE = PAIR_BASE + SUB_BLOCK / 2;
  localparam int TRIPLE_BASE = QUAD_BASE + SUB_BLOCK / 4;
  localparam int OCTET_BASE = TRIPLE_BASE + 2;
  localparam int PRODUCTS = OCTET_BASE + 2;
  localparam int LAST = SUB_BLOCK - 1;

  typedef logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] product_t;
  typedef logic [STATES-1:0][CORE_W-1:0] vector_t;
  typedef logic [STATES-1:0][OCTET_W-1:0] partial_t;
  typedef sym_t [STATES-1:0] map_t;

  // SCHEDULE
  // F_k is F_{k-span} times the product of the span symbols ending at k, F_{-1} being the
  // warm-up vector. Spans follow the binary length of the prefix, and two triples keep every
  // F and B within three steps of the warm-up and lookahead vectors.
  function automatic int lowest_bit(int value);
    return value & -value;
  endfunction

  function automatic int forward_span(int k);
    if (k == LAST - 1) return 3;
    if (k == LAST) return SUB_BLOCK / 2;
    return lowest_bit(k + 1);
  endfunction

  // B_k is the product of the span symbols after k times B_{k+span}
  function automatic int backward_span(int k);
    if (k == 0) return 3;
    return lowest_bit(LAST - k);
  endfunction

  function automatic int forward_stage(int k);
    int position;
    int stage;
    position = k;
    stage = VECTOR_STAGE;
    while (position >= 0) begin
      stage++;
      position = position - forward_span(position);
    end
    return stage;
  endfunction

  function automatic int backward_stage(int k);
    int position;
    int stage;
    position = k;
    stage = VECTOR_STAGE;
    while (position < LAST) begin
      stage++;
      position = position + backward_span(position);
    end
    return stage;
  endfunction

  function automatic int product_index(int first, int span);
    case (span)
      1: return first;
      2: return PAIR_BASE + first / 2;
      3: return (first == 1) ? TRIPLE_BASE : TRIPLE_BASE + 1;
      4: return QUAD_BASE + first / 4;
      default: return OCTET_BASE + first / 8;
    endcase
  endfunction

  function automatic int product_ready(int index);
    if (index < PAIR_BASE) return METRIC_STAGE;
    if (index < QUAD_BASE) return PAIR_STAGE;
    if (index < OCTET_BASE) return QUAD_STAGE;
    return OCTET_STAGE;
  endfunction

  // Last stage a product is read in, by a forward or backward step or a survivor map
  function automatic int product_last(int index);
    int last;
    last = product_ready(index);
    for (int k = 0; k <= LAST; k++) begin
      if (product_index(k - forward_span(k) + 1, forward_span(k)) == index) begin
        last = (forward_stage(k) - 1 > last) ? forward_stage(k) - 1 : last;
      end
    end
    for (int k = 0; k < LAST; k++) begin
      if (product_index(k + 1, backward_span(k)) == index) begin
        last = (backward_stage(k) - 1 > last) ? backward_stage(k) - 1 : last;
      end
    end
    if (index > 0 && index < PAIR_BASE && backward_stage(index) > last) begin
      last = backward_stage(index);
    end
    return last;
  endfunction

  vector_t warm_vector_7;  // F before the first core symbol
  logic [SUB_BLOCK-1:0][STATES-1:0][SCORE_W-1:0] score;
  sym_t first_choice;
  logic [SCORE_W-1:0] unused_first_minimum;  // only the index is needed
  map_t [LAST:1] step;
  sym_t [SUB_BLOCK-1:0] path;

  // Stage 6: F and B eight symbols into the neighbour chunks
  partial_t warm_partial;
  partial_t ahead_partial;
  partial_t warm_partial_6;
  partial_t ahead_partial_6;
  product_t warm_octet_6;
  product_t ahead_octet_6;

  // Stage 7
  logic [STATES-1:0][WARM_W-1:0] warm_vector;
  logic [STATES-1:0][WARM_W-1:0] ahead_vector;

  // Stage 11
  logic [SUB_BLOCK-1:0][SCORE_W-1:0] minimum_11;
  logic [SUB_BLOCK-1:0][SCORE_W-1:0] second_11;
  sym_t first_11;

  // PRODUCTS OF THE CORE CHUNK
  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    localparam int READY = product_ready(p);
    localparam int FINAL = product_last(p);

    product_t tap[READY:FINAL];  // tap[n]: the product as seen in stage n

    if (p < PAIR_BASE) begin : g_metric
      always_comb begin
        for (int s = 0; s < STATES; s++) begin
          for (int t = 0; t < STATES; t++) begin
            tap[READY][s][t] = OCTET_W'(metric[p][s][t]);
          end
        end
      end
    end else if (p < QUAD_BASE) begin : g_pair
      always_comb begin
        for (int s = 0; s < STATES; s++) begin
          for (int t = 0; t < STATES; t++) begin
            tap[READY][s][t] = OCTET_W'(pair[p-PAIR_BASE][s][t]);
          end
        end
      end
    end else if (p < TRIPLE_BASE) begin : g_quad
      always_comb begin
        for (int s = 0; s < STATES; s++) begin
          for (int t = 0; t < STATES; t++) begin
            tap[READY][s][t] = OCTET_W'(quad[p-QUAD_BASE][s][t]);
          end
        end
      end
    end else if (p < OCTET_BASE) begin : g_triple
      always_comb begin
        for (int s = 0; s < STATES; s++) begin
          for (int t = 0; t < STATES; t++) begin
            tap[READY][s][t] = OCTET_W'(triple[p-TRIPLE_BASE][s][t]);
          end
        end
      end
    end else begin : g_octet
      assign tap[READY] = octet[p-OCTET_BASE];
    end

    always_ff @(posedge clk_dsp) begin
      for (int n = READY + 1; n <= FINAL; n++) begin
        tap[n] <= tap[n-1];
      end
    end
  end

  // WARM-UP AND LOOKAHEAD
  stg_mlse_vecmat #(
      .STATES(STATES),
      .VEC_W (1),
      .MAT_W (OCTET_W),
      .OUT_W (OCTET_W)
  ) u_warm_partial (
      .vector('0),
      .matrix(warm_octet[0]),
      .result(warm_partial)
  );

  stg_mlse_matvec #(
      .STATES(STATES),
      .MAT_W (OCTET_W),
      .VEC_W (1),
      .OUT_W (OCTET_W)
  ) u_ahead_partial (
      .matrix(ahead_octet[1]),
      .vector('0),
      .result(ahead_partial)
  );

  always_ff @(posedge clk_dsp) begin
    warm_partial_6 <= warm_partial;
    ahead_partial_6 <= ahead_partial;
    warm_octet_6 <= warm_octet[1];
    ahead_octet_6 <= ahead_octet[0];
  end

  stg_mlse_vecmat #(
      .STATES(STATES),
      .VEC_W (OCTET_W),
      .MAT_W (OCTET_W),
      .OUT_W (WARM_W)
  ) u_warm_vector (
      .vector(warm_partial_6),
      .matrix(warm_octet_6),
      .result(warm_vector)
  );

  stg_mlse_matvec #(
      .STATES(STATES),
      .MAT_W (OCTET_W),
      .VEC_W (OCTET_W),
      .OUT_W (WARM_W)
  ) u_ahead_vector (
      .matrix(ahead_octet_6),
      .vector(ahead_partial_6),
      .result(ahead_vector)
  );

  always_ff @(posedge clk_dsp) begin
    for (int s = 0; s < STATES; s++) begin
      warm_vector_7[s] <= CORE_W'(warm_vector[s]);
    end
  end

  // FORWARD METRICS
  for (genvar k = 0; k <= LAST; k++) begin : g_forward
    localparam int SPAN = forward_span(k);
    localparam int STAGE = forward_stage(k);
    localparam int OPERAND = product_index(k - SPAN + 1, SPAN);

    vector_t source;
    vector_t result;
    vector_t tap[STAGE:SCORE_STAGE];

    if (k < SPAN) begin : g_warm
      assign source = warm_vector_7;
    end else begin : g_chain
      assign source = g_forward[k-SPAN].tap[STAGE-1];
    end

    stg_mlse_vecmat #(
        .STATES(STATES),
        .VEC_W (CORE_W),
        .MAT_W (OCTET_W),
        .OUT_W (CORE_W)
    ) u_step (
        .vector(source),
        .matrix(g_product[OPERAND].tap[STAGE-1]),
        .result(result)
    );

    always_ff @(posedge clk_dsp) begin
      tap[STAGE] <= result;
      for (int n = STAGE + 1; n <= SCORE_STAGE; n++) begin
        tap[n] <= tap[n-1];
      end
    end
  end

  // BACKWARD METRICS
  for (genvar k = 0; k <= LAST; k++) begin : g_backward
    localparam int STAGE = backward_stage(k);

    vector_t result;
    vector_t tap[STAGE:SCORE_STAGE];

    if (k == LAST) begin : g_ahead
      always_comb begin
        for (int s = 0; s < STATES; s++) begin
          result[s] = CORE_W'(ahead_vector[s]);
        end
      end
    end else if (backward_span(k) == 1) begin : g_single
      sym_t [STATES-1:0] choice;  // survivor map of symbol k + 1

      stg_mlse_survivor #(
          .STATES(STATES),
          .MAT_W (OCTET_W),
          .VEC_W (CORE_W),
          .OUT_W (CORE_W)
      ) u_step (
          .matrix(g_product[k+1].tap[STAGE-1]),
          .vector(g_backward[k+1].tap[STAGE-1]),
          .result(result),
          .choice(choice)
      );
    end else begin : g_multiple
      localparam int SPAN = backward_span(k);

      stg_mlse_matvec #(
          .STATES(STATES),
          .MAT_W (OCTET_W),
          .VEC_W (CORE_W),
          .OUT_W (CORE_W)
      ) u_step (
          .matrix(g_product[product_index(k+1, SPAN)].tap[STAGE-1]),
          .vector(g_backward[k+SPAN].tap[STAGE-1]),
          .result(result)
      );
    end

    always_ff @(posedge clk_dsp) begin
      tap[STAGE] <= result;
      for (int n = STAGE + 1; n <= SCORE_STAGE; n++) begin
        tap[n] <= tap[n-1];
      end
    end
  end

  // SURVIVOR MAPS
  // The map of symbol k picks d_k from d_{k-1}. Where B_{k-1} is a single step from B_k
  // the backward step already holds it.
  for (genvar k = 1; k <= LAST; k++) begin : g_map
    localparam int STAGE = backward_stage(k) + 1;

    map_t choice;
    map_t tap[STAGE:DECIDE_STAGE];

    if (backward_span(k - 1) == 1) begin : g_shared
      assign choice = g_backward[k-1].g_single.choice;
    end else begin : g_own
      vector_t unused_result;  // B_{k-1} comes from a longer step

      stg_mlse_survivor #(
          .STATES(STATES),
          .MAT_W (OCTET_W),
          .VEC_W (CORE_W),
          .OUT_W (CORE_W)
      ) u_step (
          .matrix(g_product[k].tap[STAGE-1]),
          .vector(g_backward[k].tap[STAGE-1]),
          .result(unused_result),
          .choice(choice)
      );
    end

    always_ff @(posedge clk_dsp) begin
      tap[STAGE] <= choice;
      for (int n = STAGE + 1; n <= DECIDE_STAGE; n++) begin
        tap[n] <= tap[n-1];
      end
    end

    assign step[k] = tap[DECIDE_STAGE];
  end

  // SCORES
  for (genvar k = 0; k <= LAST; k++) begin : g_score
    logic [SCORE_W-1:0] minimum;
    logic [SCORE_W-1:0] second;

    always_comb begin
      for (int t = 0; t < STATES; t++) begin
        score[k][t] = SCORE_W'(g_forward[k].tap[SCORE_STAGE][t])
            + SCORE_W'(g_backward[k].tap[SCORE_STAGE][t]);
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

    always_ff @(posedge clk_dsp) begin
      minimum_11[k] <= minimum;
      second_11[k]  <= second;
    end
  end

  stg_mlse_argmin4 #(
      .WIDTH(SCORE_W)
  ) u_first (
      .value  (score[0]),
      .minimum(unused_first_minimum),
      .index  (first_choice)
  );

  always_ff @(posedge clk_dsp) begin
    first_11 <= first_choice;
  end

  // DECISIONS AND FLAGS
  stg_mlse_path #(
      .STATES(STATES),
      .LENGTH(SUB_BLOCK)
  ) u_path (
      .first   (first_11),
      .step    (step),
      .decision(path)
  );

  always_ff @(posedge clk_dsp) begin
    decision <= path;
    for (int k = 0; k <= LAST; k++) begin
      flag[k] <= (second_11[k] - minimum_11[k]) < SCORE_W'(threshold);
    end
  end

endmodule
