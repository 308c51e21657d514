// Assertions of the MLSE: valid rule, fixed latency, decision rule and reliability flags.
module stg_mlse_chk
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter int unsigned DECIDE_STAGE = 9  // stage of the scores and survivor maps
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,
    input logic in_tag,
    input y_t [LANES-1:0] in_data,
    input coef_grp_t set0_coef,
    input coef_grp_t set1_coef,
    input logic [7:0] threshold,  // mlse_rel_thr of the block in the decision stage
    input logic out_valid,
    input logic out_tag,
    input logic [LANES-1:0][2:0] out_data
);

  localparam int unsigned STATES = 4;
  localparam int unsigned SUBS = LANES / SUB_BLOCK;
  localparam int unsigned DEPTH = LAT_MLSE + 1;  // block b - 1 entered one cycle before b
  localparam int unsigned DELAY = LAT_MLSE - DECIDE_STAGE;  // decision stage to the output

  // INPUT HISTORY
  logic [DEPTH:1] valid_history;
  logic [LAT_MLSE:1] tag_history;
  int settled;  // cycles since the end of reset

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      valid_history <= '0;
      tag_history <= '0;
      settled <= 0;
    end else begin
      valid_history <= {valid_history[DEPTH-1:1], in_valid};
      tag_history   <= {tag_history[LAT_MLSE-1:1], in_tag};
      if (settled <= DEPTH) begin
        settled <= settled + 1;
      end
    end
  end

  // BLOCK CONTROL
  // The first edge has no past sample, so the check starts one edge later
  logic past_known;
  initial past_known = 1'b0;
  always @(posedge clk_dsp) past_known <= 1'b1;

  a_reset_valid :
  assert property (@(posedge clk_dsp) past_known && $past(!rst_dsp_n) |-> !out_valid);

  a_valid_rule :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    out_valid == (valid_history[LAT_MLSE-1] && valid_history[LAT_MLSE] && valid_history[DEPTH]));

  a_tag_latency :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    out_valid |-> out_tag == tag_history[LAT_MLSE]);

  // PER SUB-BLOCK
  for (genvar j = 0; j < SUBS; j++) begin : g_sub_check
    logic [SUB_BLOCK-1:0][STATES-1:0][PM_W-1:0] score;  // S of the core
    logic [SUB_BLOCK-1:0] tie;  // two S values share the minimum
    logic [SUB_BLOCK-1:0][PM_W-1:0] spread;  // second smallest minus smallest S
    logic [SUB_BLOCK-1:0][PM_W-1:0] score_range;  // largest minus smallest S
    logic first_is_argmin;  // the first decision is the lowest index of the smallest S_c0
    logic [SUB_BLOCK-1:0] follows_map;  // decision k is the survivor of decision k - 1
    sym_t first;
    sym_t [SUB_BLOCK-1:0] decided;
    logic [SUB_BLOCK-1:0] flagged;

    assign score = g_sub[j].u_decide.score;
    assign first = g_sub[j].u_decide.first;

    always_comb begin
      for (int k = 0; k < SUB_BLOCK; k++) begin
        decided[k] = out_data[j*SUB_BLOCK+k][1:0];
        flagged[k] = out_data[j*SUB_BLOCK+k][2];
      end
    end

    // Scores sorted by insertion, written independently of the rank cell
    always_comb begin
      logic [PM_W-1:0] sorted[STATES];
      logic [PM_W-1:0] value;
      int hits;
      value = '0;
      hits = 0;
      spread = '0;
      score_range = '0;
      tie = '0;
      for (int k = 0; k < SUB_BLOCK; k++) begin
        for (int t = 0; t < STATES; t++) begin
          sorted[t] = score[k][t];
        end
        for (int i = 1; i < STATES; i++) begin
          for (int m = i; m > 0; m--) begin
            if (sorted[m] < sorted[m-1]) begin
              value = sorted[m];
              sorted[m] = sorted[m-1];
              sorted[m-1] = value;
            end
          end
        end
        spread[k] = sorted[1] - sorted[0];
        score_range[k] = sorted[STATES-1] - sorted[0];
        hits = 0;
        for (int t = 0; t < STATES; t++) begin
          if (score[k][t] == sorted[0]) hits++;
        end
        tie[k] = hits > 1;
      end
    end

    always_comb begin
      first_is_argmin = 1'b1;
      for (int t = 0; t < STATES; t++) begin
        if (score[0][t] < score[0][first]) first_is_argmin = 1'b0;
        if ((score[0][t] == score[0][first]) && (t < int'(first))) first_is_argmin = 1'b0;
      end
    end

    // Values of the decision stage lined up with the output
    logic [SUB_BLOCK-1:0][PM_W-1:0] spread_line[DELAY];
    logic [7:0] threshold_line[DELAY];
    sym_t first_line[DELAY];
    sym_t [SUB_BLOCK-1:1][STATES-1:0] step_line[DELAY];

    always_ff @(posedge clk_dsp) begin
      spread_line[0] <= spread;
      threshold_line[0] <= threshold;
      first_line[0] <= first;
      step_line[0] <= g_sub[j].u_decide.step;
      for (int n = 1; n < DELAY; n++) begin
        spread_line[n] <= spread_line[n-1];
        threshold_line[n] <= threshold_line[n-1];
        first_line[n] <= first_line[n-1];
        step_line[n] <= step_line[n-1];
      end
    end

    always_comb begin
      follows_map[0] = decided[0] == first_line[DELAY-1];
      for (int k = 1; k < SUB_BLOCK; k++) begin
        follows_map[k] = decided[k] == step_line[DELAY-1][k][decided[k-1]];
      end
    end

    a_first_argmin :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      (settled > LAT_MLSE) |-> first_is_argmin);

    a_decision_path :
    assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) out_valid |-> &follows_map);

    for (genvar k = 0; k < SUB_BLOCK; k++) begin : g_symbol
      a_flag_rule :
      assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        (settled > LAT_MLSE) |->
          flagged[k] == (spread_line[DELAY-1][k] < PM_W'(threshold_line[DELAY-1])));

      // The decision unit orders the scores by the low bits of their differences
      a_score_range :
      assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        (settled > LAT_MLSE) |-> score_range[k] <= PM_W'(2 * ((1 << BM_W) - 1)));

      a_tie_flag :
      assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        (settled > LAT_MLSE) && tie[k] && (threshold != 0) |-> ##DELAY flagged[k]);
    end
  end

  // DECISIONS OF THE BLOCK LAT_MLSE CYCLES AGO
  // Output block b is decided from FFE blocks b - 1, b and b + 1 by the window rule, with the
  // references of block b's set read when block b entered.
  localparam int unsigned METRIC_MAX = (1 << BM_W) - 1;

  typedef int unsigned vector_t[STATES];

  y_t [DEPTH:1][LANES-1:0] data_history;
  coef_grp_t [LAT_MLSE:1] coef_history;
  logic [LANES-1:0][2:0] expected_data;

  always_ff @(posedge clk_dsp) begin
    data_history <= {data_history[DEPTH-1:1], in_data};
    coef_history <= {coef_history[LAT_MLSE-1:1], in_tag ? set1_coef : set0_coef};
  end

  function automatic int unsigned branch(coef_grp_t coef, y_t y, int s, int t);
    int reference;
    int distance;
    reference = int'(coef.level[t]) + ((int'(coef.feedback) * int'(coef.level[s]) + 64) >>> 7);
    distance  = int'(y) - reference;
    if (distance < 0) distance = -distance;
    return (distance > METRIC_MAX) ? METRIC_MAX : distance;
  endfunction

  always_comb begin
    y_t samples[3*LANES];
    coef_grp_t coef;
    vector_t forward[SUB_BLOCK];
    vector_t backward[SUB_BLOCK];
    vector_t metric;
    vector_t next;
    int unsigned best;
    int unsigned second;
    int unsigned cost;
    int start;
    int core;
    int decision;
    int previous;

    // Every local is set first, or the lint infers latches for them
    forward = '{default: '{default: 0}};
    backward = '{default: '{default: 0}};
    metric = '{default: 0};
    next = '{default: 0};
    best = 0;
    second = 0;
    cost = 0;
    decision = 0;
    previous = 0;
    for (int block = 0; block < 3; block++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        samples[block*LANES+lane] = data_history[DEPTH-block][lane];
      end
    end
    coef = coef_history[LAT_MLSE];
    expected_data = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      core  = LANES + sub * SUB_BLOCK;
      start = core - SUB_BLOCK;

      // Forward metrics from the warm-up through the core
      for (int t = 0; t < STATES; t++) metric[t] = 0;
      for (int n = start; n < core + SUB_BLOCK; n++) begin
        for (int t = 0; t < STATES; t++) begin
          next[t] = '1;
          for (int s = 0; s < STATES; s++) begin
            cost = metric[s] + branch(coef, samples[n], s, t);
            if (cost < next[t]) next[t] = cost;
          end
        end
        metric = next;
        if (n >= core) forward[n-core] = metric;
      end

      // Backward metrics from the end of the lookahead down to the core
      for (int t = 0; t < STATES; t++) metric[t] = 0;
      for (int n = core + 2 * SUB_BLOCK - 2; n >= core; n--) begin
        for (int s = 0; s < STATES; s++) begin
          next[s] = '1;
          for (int t = 0; t < STATES; t++) begin
            cost = branch(coef, samples[n+1], s, t) + metric[t];
            if (cost < next[s]) next[s] = cost;
          end
        end
        metric = next;
        if (n < core + SUB_BLOCK) backward[n-core] = metric;
      end

      // Decisions along one path and the spread of every score
      previous = 0;
      for (int k = 0; k < SUB_BLOCK; k++) begin
        decision = 0;
        best = '1;
        for (int t = 0; t < STATES; t++) begin
          cost = (k == 0) ? forward[k][t] + backward[k][t] :
              branch(coef, samples[core+k], previous, t) + backward[k][t];
          if (cost < best) begin
            best = cost;
            decision = t;
          end
        end
        best   = '1;
        second = '1;
        for (int t = 0; t < STATES; t++) begin
          cost = forward[k][t] + backward[k][t];
          if (cost < best) begin
            second = best;
            best   = cost;
          end else if (cost < second) begin
            second = cost;
          end
        end
        expected_data[sub*SUB_BLOCK+k] = {second - best < int'(coef.mlse_rel_thr), 2'(decision)};
        previous = decision;
      end
    end
  end

  a_decision_latency :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > DEPTH) && out_valid |-> out_data == expected_data)
  else $error("MLSE output block differs from the decisions of the block LAT_MLSE cycles ago");

endmodule

bind stg_mlse stg_mlse_chk #(
    .LANES(LANES),
    .DECIDE_STAGE(DECIDE_STAGE)
) u_stg_mlse_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .in_valid(in_blk.valid),
    .in_tag(in_blk.tag),
    .in_data(in_blk.data),
    .set0_coef(sets.set0.coef),
    .set1_coef(sets.set1.coef),
    .threshold(threshold),
    .out_valid(out_blk.valid),
    .out_tag(out_blk.tag),
    .out_data(out_blk.data)
);
