// Branch metrics and shared look-ahead products of the MLSE windows of one block.
module stg_mlse_front
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter int unsigned STATES = 4,
    parameter int unsigned PAIR_W = BM_W + 1,
    parameter int unsigned QUAD_W = BM_W + 2,
    parameter int unsigned OCTET_W = BM_W + 3,
    localparam int unsigned SUBS = LANES / SUB_BLOCK,
    localparam int unsigned CHUNKS = SUBS + 2
) (
    input logic clk_dsp,
    input y_t [LANES-1:0] sample,  // stage 0, FFE output
    input level_t [STATES-1:0] level,  // stage 0, from the set of the incoming block
    input fb_t feedback,
    // core chunks, chunk j + 1 for sub-block j
    output logic [SUBS-1:0][SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] core_metric,  // stage 2
    output logic [SUBS-1:0][SUB_BLOCK/2-1:0][STATES-1:0][STATES-1:0][PAIR_W-1:0] core_pair,  // stage 3
    output logic [SUBS-1:0][SUB_BLOCK/4-1:0][STATES-1:0][STATES-1:0][QUAD_W-1:0] core_quad,  // stage 4
    output logic [SUBS-1:0][1:0][STATES-1:0][STATES-1:0][QUAD_W-1:0] core_triple,  // stage 4
    // every chunk, from the 16 symbols before the block to the 16 after it
    output logic [CHUNKS-1:0][1:0][STATES-1:0][STATES-1:0][OCTET_W-1:0] octet  // stage 5
);

  localparam int unsigned PRODUCT_W = LEVEL_W + FB_W;
  localparam logic signed [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) <<< (FB_FRAC - 1);
  localparam int unsigned WINDOW = LANES + 2 * SUB_BLOCK;
  localparam int unsigned PAIRS = SUB_BLOCK / 2;
  localparam int unsigned QUADS = SUB_BLOCK / 4;

  typedef logic [STATES-1:0][STATES-1:0][BM_W-1:0] metric_t;
  typedef logic [STATES-1:0][STATES-1:0][PAIR_W-1:0] pair_t;
  typedef logic [STATES-1:0][STATES-1:0][QUAD_W-1:0] quad_t;
  typedef logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] octet_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  product_t [STATES-1:0] echo;  // rounded h * L[s] before the shift
  ref_t [STATES-1:0][STATES-1:0] refs;
  y_t [WINDOW-1:0] window;  // stage 1 symbols of all windows, oldest first

  // Stage 1: block b with its references, and the tail of block b - 1
  ref_t [STATES-1:0][STATES-1:0] refs_1;
  y_t [LANES-1:0] sample_1;
  y_t [SUB_BLOCK-1:0] tail_1;

  // Stages 2 to 5: metrics and products per chunk
  metric_t [CHUNKS-1:0][SUB_BLOCK-1:0] metric_2;
  pair_t [CHUNKS-1:0][PAIRS-1:0] pair_3;
  metric_t [SUBS-1:0][1:0] edge_3;  // symbols 1 and 14 of the core chunks
  quad_t [CHUNKS-1:0][QUADS-1:0] quad_4;
  quad_t [SUBS-1:0][1:0] triple_4;
  octet_t [CHUNKS-1:0][1:0] octet_5;

  // STAGE 1
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      echo[s] = PRODUCT_W'(feedback) * PRODUCT_W'(level[s]) + ROUND;
      for (int t = 0; t < STATES; t++) begin
        refs[s][t] = REF_W'(level[t]) + REF_W'(echo[s] >>> FB_FRAC);
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    refs_1   <= refs;
    sample_1 <= sample;
    tail_1   <= sample_1[LANES-1-:SUB_BLOCK];
  end

  // STAGE 2
  // The lookahead symbols come straight from the input, with the references of block b.
  assign window = {sample[SUB_BLOCK-1:0], sample_1, tail_1};

  for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
    for (genvar k = 0; k < SUB_BLOCK; k++) begin : g_symbol
      metric_t metric;

      stg_mlse_branch #(
          .STATES(STATES)
      ) u_branch (
          .sample(window[c*SUB_BLOCK+k]),
          .refs  (refs_1),
          .metric(metric)
      );

      always_ff @(posedge clk_dsp) begin
        metric_2[c][k] <= metric;
      end
    end
  end

  // STAGE 3
  for (genvar c = 0; c < CHUNKS; c++) begin : g_pair_chunk
    for (genvar i = 0; i < PAIRS; i++) begin : g_pair
      pair_t product;

      stg_mlse_minplus #(
          .STATES (STATES),
          .LEFT_W (BM_W),
          .RIGHT_W(BM_W),
          .OUT_W  (PAIR_W)
      ) u_product (
          .left   (metric_2[c][2*i]),
          .right  (metric_2[c][2*i+1]),
          .product(product)
      );

      always_ff @(posedge clk_dsp) begin
        pair_3[c][i] <= product;
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    for (int j = 0; j < SUBS; j++) begin
      edge_3[j][0] <= metric_2[j+1][1];
      edge_3[j][1] <= metric_2[j+1][SUB_BLOCK-2];
    end
  end

  // STAGE 4
  for (genvar c = 0; c < CHUNKS; c++) begin : g_quad_chunk
    for (genvar i = 0; i < QUADS; i++) begin : g_quad
      quad_t product;

      stg_mlse_minplus #(
          .STATES (STATES),
          .LEFT_W (PAIR_W),
          .RIGHT_W(PAIR_W),
          .OUT_W  (QUAD_W)
      ) u_product (
          .left   (pair_3[c][2*i]),
          .right  (pair_3[c][2*i+1]),
          .product(product)
      );

      always_ff @(posedge clk_dsp) begin
        quad_4[c][i] <= product;
      end
    end
  end

  // Triples of core symbols 1 to 3 and 12 to 14 close the longest prefix and suffix
  for (genvar j = 0; j < SUBS; j++) begin : g_triple
    quad_t head;
    quad_t tail;

    stg_mlse_minplus #(
        .STATES (STATES),
        .LEFT_W (BM_W),
        .RIGHT_W(PAIR_W),
        .OUT_W  (QUAD_W)
    ) u_head (
        .left   (edge_3[j][0]),
        .right  (pair_3[j+1][1]),
        .product(head)
    );

    stg_mlse_minplus #(
        .STATES (STATES),
        .LEFT_W (PAIR_W),
        .RIGHT_W(BM_W),
        .OUT_W  (QUAD_W)
    ) u_tail (
        .left   (pair_3[j+1][PAIRS-2]),
        .right  (edge_3[j][1]),
        .product(tail)
    );

    always_ff @(posedge clk_dsp) begin
      triple_4[j][0] <= head;
      triple_4[j][1] <= tail;
    end
  end

  // STAGE 5
  for (genvar c = 0; c < CHUNKS; c++) begin : g_octet_chunk
    for (genvar i = 0; i < 2; i++) begin : g_octet
      octet_t product;

      stg_mlse_minplus #(
          .STATES (STATES),
          .LEFT_W (QUAD_W),
          .RIGHT_W(QUAD_W),
          .OUT_W  (OCTET_W)
      ) u_product (
          .left   (quad_4[c][2*i]),
          .right  (quad_4[c][2*i+1]),
          .product(product)
      );

      always_ff @(posedge clk_dsp) begin
        octet_5[c][i] <= product;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int j = 0; j < SUBS; j++) begin
      core_metric[j] = metric_2[j+1];
      core_pair[j]   = pair_3[j+1];
      core_quad[j]   = quad_4[j+1];
    end
  end

  assign core_triple = triple_4;
  assign octet = octet_5;

endmodule
