// Four-state sliding-block MLSE on the 1 + alpha D target with per-symbol reliability flags.
module stg_mlse
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_blk_if.dst in_blk,
    stg_set_if.stage sets,
    stg_blk_if.src out_blk
);

  localparam int unsigned STATES = 4;
  localparam int unsigned SUBS = LANES / SUB_BLOCK;
  localparam int unsigned CHUNKS = SUBS + 2;
  localparam int unsigned HALF = SUB_BLOCK / 2;
  localparam int unsigned WINDOW = LANES + 2 * SUB_BLOCK;
  localparam int unsigned OCTET_W = BM_W + 3;
  localparam int unsigned CORE_W = BM_W + 5;
  localparam int unsigned DECIDE_STAGE = 9;  // forward and backward metrics complete
  localparam int unsigned REF_COPY_CHUNKS = 4;  // chunks served by one copy of the references
  localparam int unsigned REF_COPIES = (CHUNKS + REF_COPY_CHUNKS - 1) / REF_COPY_CHUNKS;

  typedef logic [SUB_BLOCK-1:0][STATES-1:0][STATES-1:0][BM_W-1:0] chunk_metric_t;
  typedef logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] octet_t;
  typedef logic [SUB_BLOCK-1:0][STATES-1:0][CORE_W-1:0] core_vector_t;

  logic out_valid;
  logic out_tag;
  logic [7:0] threshold;  // block in the decision stage
  ref_t [REF_COPIES-1:0][STATES-1:0][STATES-1:0] refs_1;
  y_t [LANES-1:0] sample_1;
  y_t [SUB_BLOCK-1:0] tail_1;  // end of block b - 1
  y_t [WINDOW-1:0] window;  // symbols of every window, oldest first

  // BLOCK CONTROL, REFERENCES AND WINDOW
  stg_mlse_front #(
      .LANES          (LANES),
      .STATES         (STATES),
      .DECIDE_STAGE   (DECIDE_STAGE),
      .REF_COPY_CHUNKS(REF_COPY_CHUNKS)
  ) u_front (
      .clk_dsp                (clk_dsp),
      .rst_dsp_n              (rst_dsp_n),
      .in_valid               (in_blk.valid),
      .in_tag                 (in_blk.tag),
      .in_data                (in_blk.data),
      .set0_level             (sets.set0.coef.level),
      .set1_level             (sets.set1.coef.level),
      .set0_feedback          (sets.set0.coef.feedback),
      .set1_feedback          (sets.set1.coef.feedback),
      .set0_relative_threshold(sets.set0.coef.mlse_rel_thr),
      .set1_relative_threshold(sets.set1.coef.mlse_rel_thr),
      .out_valid              (out_valid),
      .out_tag                (out_tag),
      .out_threshold          (threshold),
      .refs_1                 (refs_1),
      .sample_1               (sample_1),
      .tail_1                 (tail_1)
  );

  // The lookahead symbols come straight from the input, with the references of block b.
  assign window = {in_blk.data[SUB_BLOCK-1:0], sample_1, tail_1};

  // BRANCH METRICS AND PRODUCTS PER CHUNK
  // Chunk c is the warm-up of sub-block c, the core of sub-block c - 1 and the lookahead of
  // sub-block c - 2. Half 0 of a chunk gives its column minimum, half 1 its row minimum.
  chunk_metric_t [CHUNKS-1:0] metric;  // stage 2
  octet_t [CHUNKS-1:0][1:0] octet;  // stage 4
  logic [CHUNKS-1:0][1:0][STATES-1:0][OCTET_W-1:0] edge_vector;  // stage 4

  for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
    stg_mlse_metrics #(
        .STATES(STATES)
    ) u_metrics (
        .clk_dsp(clk_dsp),
        .sample (window[c*SUB_BLOCK+:SUB_BLOCK]),
        .refs   (refs_1[c/REF_COPY_CHUNKS]),
        .metric (metric[c])
    );

    for (genvar h = 0; h < 2; h++) begin : g_half
      stg_mlse_tree #(
          .STATES    (STATES),
          .FIRST_HALF(h == 0)
      ) u_tree (
          .clk_dsp    (clk_dsp),
          .metric     (metric[c][h*HALF+:HALF]),
          .octet      (octet[c][h]),
          .edge_vector(edge_vector[c][h])
      );
    end
  end

  // SUB-BLOCKS
  sym_t [SUBS-1:0][SUB_BLOCK-1:0] decision;
  logic [SUBS-1:0][SUB_BLOCK-1:0] flag;

  for (genvar j = 0; j < SUBS; j++) begin : g_sub
    chunk_metric_t forward_metric;
    chunk_metric_t backward_metric;
    core_vector_t forward;
    core_vector_t backward;
    sym_t [SUB_BLOCK-1:1][STATES-1:0] step;

    stg_mlse_line #(
        .STATES(STATES)
    ) u_line (
        .clk_dsp        (clk_dsp),
        .metric         (metric[j+1]),
        .forward_metric (forward_metric),
        .backward_metric(backward_metric)
    );

    stg_mlse_forward #(
        .STATES(STATES)
    ) u_forward (
        .clk_dsp    (clk_dsp),
        .metric     (forward_metric),
        .core_octet (octet[j+1][0]),
        .warm_octet (octet[j][1]),
        .warm_vector(edge_vector[j][0]),
        .forward    (forward)
    );

    stg_mlse_backward #(
        .STATES(STATES)
    ) u_backward (
        .clk_dsp     (clk_dsp),
        .metric      (backward_metric),
        .core_octet  (octet[j+1][1]),
        .ahead_octet (octet[j+2][0]),
        .ahead_vector(edge_vector[j+2][1]),
        .backward    (backward),
        .step        (step)
    );

    stg_mlse_decide #(
        .STATES (STATES),
        .LATENCY(LAT_MLSE - DECIDE_STAGE)
    ) u_decide (
        .clk_dsp  (clk_dsp),
        .forward  (forward),
        .backward (backward),
        .step     (step),
        .threshold(threshold),
        .decision (decision[j]),
        .flag     (flag[j])
    );
  end

  // Chunk 0 is only a warm-up and the last chunk only a lookahead
  octet_t unused_first_octet;
  octet_t unused_last_octet;
  logic [1:0][STATES-1:0][OCTET_W-1:0] unused_end_vectors;

  assign unused_first_octet = octet[0][0];
  assign unused_last_octet  = octet[CHUNKS-1][1];
  assign unused_end_vectors = {edge_vector[0][1], edge_vector[CHUNKS-1][0]};

  // OUTPUT
  always_comb begin
    for (int j = 0; j < SUBS; j++) begin
      for (int k = 0; k < SUB_BLOCK; k++) begin
        out_blk.data[j*SUB_BLOCK+k] = {flag[j][k], decision[j][k]};
      end
    end
  end

  assign out_blk.valid = out_valid;
  assign out_blk.tag   = out_tag;

endmodule
