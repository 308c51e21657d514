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
  localparam int unsigned PAIR_W = BM_W + 1;
  localparam int unsigned QUAD_W = BM_W + 2;
  localparam int unsigned OCTET_W = BM_W + 3;
  localparam int unsigned DECIDE_STAGE = LAT_MLSE - 1;

  typedef logic [STATES-1:0][STATES-1:0][BM_W-1:0] metric_t;
  typedef logic [STATES-1:0][STATES-1:0][PAIR_W-1:0] pair_t;
  typedef logic [STATES-1:0][STATES-1:0][QUAD_W-1:0] quad_t;
  typedef logic [STATES-1:0][STATES-1:0][OCTET_W-1:0] octet_t;

  level_t [STATES-1:0] level;
  fb_t feedback;
  logic [7:0] relative_threshold;
  y_t [LANES-1:0] sample;
  metric_t [SUBS-1:0][SUB_BLOCK-1:0] core_metric;
  pair_t [SUBS-1:0][SUB_BLOCK/2-1:0] core_pair;
  quad_t [SUBS-1:0][SUB_BLOCK/4-1:0] core_quad;
  quad_t [SUBS-1:0][1:0] core_triple;
  octet_t [CHUNKS-1:0][1:0] octet;
  sym_t [SUBS-1:0][SUB_BLOCK-1:0] decision;
  logic [SUBS-1:0][SUB_BLOCK-1:0] flag;

  // Block control: valid[n] and tag[n] belong to the block in stage n
  logic previous_valid_1;  // FFE block b - 1
  logic [LAT_MLSE:1] valid;  // from stage 2 on, blocks b - 1 to b + 1 were all valid
  logic [LAT_MLSE:1] tag;
  logic [DECIDE_STAGE:1][7:0] threshold;

  // SET OF THE INCOMING BLOCK
  assign level = in_blk.tag ? sets.set1.coef.level : sets.set0.coef.level;
  assign feedback = in_blk.tag ? sets.set1.coef.feedback : sets.set0.coef.feedback;
  assign relative_threshold = in_blk.tag ? sets.set1.coef.mlse_rel_thr : sets.set0.coef.mlse_rel_thr;
  assign sample = in_blk.data;

  // BLOCK CONTROL
  // Block b is in stage 1 while block b + 1 is at the input, so the window valid is formed on
  // the way into stage 2.
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      previous_valid_1 <= 1'b0;
      valid <= '0;
      tag <= '0;
    end else begin
      previous_valid_1 <= valid[1];
      valid[1] <= in_blk.valid;
      valid[2] <= previous_valid_1 && valid[1] && in_blk.valid;
      tag[1] <= in_blk.tag;
      for (int n = 3; n <= LAT_MLSE; n++) begin
        valid[n] <= valid[n-1];
      end
      for (int n = 2; n <= LAT_MLSE; n++) begin
        tag[n] <= tag[n-1];
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    threshold[1] <= relative_threshold;
    for (int n = 2; n <= DECIDE_STAGE; n++) begin
      threshold[n] <= threshold[n-1];
    end
  end

  // BRANCH METRICS AND PRODUCTS
  stg_mlse_front #(
      .LANES  (LANES),
      .STATES (STATES),
      .PAIR_W (PAIR_W),
      .QUAD_W (QUAD_W),
      .OCTET_W(OCTET_W)
  ) u_front (
      .clk_dsp    (clk_dsp),
      .sample     (sample),
      .level      (level),
      .feedback   (feedback),
      .core_metric(core_metric),
      .core_pair  (core_pair),
      .core_quad  (core_quad),
      .core_triple(core_triple),
      .octet      (octet)
  );

  // SUB-BLOCKS
  for (genvar j = 0; j < SUBS; j++) begin : g_sub
    stg_mlse_back #(
        .STATES (STATES),
        .PAIR_W (PAIR_W),
        .QUAD_W (QUAD_W),
        .OCTET_W(OCTET_W)
    ) u_back (
        .clk_dsp    (clk_dsp),
        .metric     (core_metric[j]),
        .pair       (core_pair[j]),
        .quad       (core_quad[j]),
        .triple     (core_triple[j]),
        .octet      (octet[j+1]),
        .warm_octet (octet[j]),
        .ahead_octet(octet[j+2]),
        .threshold  (threshold[DECIDE_STAGE]),
        .decision   (decision[j]),
        .flag       (flag[j])
    );
  end

  // OUTPUT
  always_comb begin
    for (int j = 0; j < SUBS; j++) begin
      for (int k = 0; k < SUB_BLOCK; k++) begin
        out_blk.data[j*SUB_BLOCK+k] = {flag[j][k], decision[j][k]};
      end
    end
  end

  assign out_blk.valid = valid[LAT_MLSE];
  assign out_blk.tag   = tag[LAT_MLSE];

endmodule
