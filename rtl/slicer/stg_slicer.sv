// Speculative 1-tap DFE slicer with a prefix-resolved decision carry.
module stg_slicer
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_blk_if.dst in_blk,
    stg_set_if.stage sets,
    stg_dec_if.src out_dec
);

  localparam int unsigned STATES = 4;
  localparam int unsigned THRESHOLDS = STATES - 1;
  localparam int unsigned BOUND_W = REF_W + 1;
  localparam y_t Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};
  localparam y_t Y_MAX = {1'b0, {(Y_W - 1) {1'b1}}};

  typedef logic [STATES-1:0][THRESHOLDS-1:0][BOUND_W-1:0] bounds_t;

  level_t [STATES-1:0] level;
  fb_t feedback;
  logic [7:0] margin;
  ref_t [STATES-1:0][STATES-1:0] refs;
  ref_t [STATES-1:0][THRESHOLDS-1:0] thresholds;
  bounds_t bound_low;
  bounds_t bound_high;

  // Stage 1 registers, set-derived values once per group of lanes
  localparam int unsigned GROUP_LANES = 16;
  localparam int unsigned LANE_GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  logic valid_1;
  logic tag_1;
  fb_t feedback_1;
  y_t [LANES-1:0] sample_1;
  ref_t [LANE_GROUPS-1:0][STATES-1:0][STATES-1:0] refs_1;
  ref_t [LANE_GROUPS-1:0][STATES-1:0][THRESHOLDS-1:0] thresholds_1;
  bounds_t [LANE_GROUPS-1:0] bound_low_1;
  bounds_t [LANE_GROUPS-1:0] bound_high_1;

  sym_t [LANES-1:0][STATES-1:0] step;
  err_t [LANES-1:0][STATES-1:0] step_error;
  logic [LANES-1:0][STATES-1:0] step_flag;
  sym_t [LANES-1:0][STATES-1:0] prefix;
  sym_t [LANES-1:0][STATES-1:0] previous;  // decision of lane k-1 per carry
  err_t [LANES-1:0][STATES-1:0] carry_error;
  logic [LANES-1:0][STATES-1:0] carry_flag;

  // Stage 2 registers, indexed by the carry
  logic valid_2;
  logic tag_2;
  fb_t feedback_2;
  sym_t [LANES-1:0][STATES-1:0] decision_2;
  err_t [LANES-1:0][STATES-1:0] error_2;
  logic [LANES-1:0][STATES-1:0] flag_2;
  logic [LANES-1:0] rail_2;

  // Decision carry, one copy per group of lanes
  logic previous_valid;  // FFE block before the one in stage 2 was valid
  sym_t [LANE_GROUPS-1:0] carry;

  // STAGE 1
  assign level = in_blk.tag ? sets.set1.coef.level : sets.set0.coef.level;
  assign feedback = in_blk.tag ? sets.set1.coef.feedback : sets.set0.coef.feedback;
  assign margin = in_blk.tag ? sets.set1.coef.slicer_margin : sets.set0.coef.slicer_margin;

  stg_slicer_refs #(
      .STATES(STATES),
      .THRESHOLDS(THRESHOLDS),
      .BOUND_W(BOUND_W)
  ) u_refs (
      .level(level),
      .feedback(feedback),
      .margin(margin),
      .refs(refs),
      .thresholds(thresholds),
      .bound_low(bound_low),
      .bound_high(bound_high)
  );

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      valid_1 <= 1'b0;
      tag_1   <= 1'b0;
    end else begin
      valid_1 <= in_blk.valid;
      tag_1   <= in_blk.tag;
    end
  end

  always_ff @(posedge clk_dsp) begin
    sample_1   <= in_blk.data;
    feedback_1 <= feedback;
  end

  // Every group of lanes reads its own copy to bound the fanout of a register bit. The keep
  // sits on the block because Yosys merges identical flops, and a keep on the variable does
  // not reach the cells.
  (* keep *)
  always_ff @(posedge clk_dsp) begin
    for (int group = 0; group < LANE_GROUPS; group++) begin
      refs_1[group] <= refs;
      thresholds_1[group] <= thresholds;
      bound_low_1[group] <= bound_low;
      bound_high_1[group] <= bound_high;
    end
  end

  // STAGE 2
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    stg_slicer_lane #(
        .STATES(STATES),
        .THRESHOLDS(THRESHOLDS),
        .BOUND_W(BOUND_W)
    ) u_lane (
        .sample(sample_1[k]),
        .refs(refs_1[k/GROUP_LANES]),
        .thresholds(thresholds_1[k/GROUP_LANES]),
        .bound_low(bound_low_1[k/GROUP_LANES]),
        .bound_high(bound_high_1[k/GROUP_LANES]),
        .decision(step[k]),
        .error(step_error[k]),
        .flag(step_flag[k])
    );
  end

  stg_slicer_prefix #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_prefix (
      .step  (step),
      .prefix(prefix)
  );

  // Index the candidates by the carry instead of by the previous decision
  always_comb begin
    for (int c = 0; c < STATES; c++) begin
      previous[0][c] = sym_t'(c);
    end
    for (int k = 1; k < LANES; k++) begin
      previous[k] = prefix[k-1];
    end
    for (int k = 0; k < LANES; k++) begin
      for (int c = 0; c < STATES; c++) begin
        carry_error[k][c] = step_error[k][previous[k][c]];
        carry_flag[k][c]  = step_flag[k][previous[k][c]];
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      valid_2 <= 1'b0;
      tag_2   <= 1'b0;
    end else begin
      valid_2 <= valid_1;
      tag_2   <= tag_1;
    end
  end

  always_ff @(posedge clk_dsp) begin
    feedback_2 <= feedback_1;
    decision_2 <= prefix;
    error_2 <= carry_error;
    flag_2 <= carry_flag;
    for (int k = 0; k < LANES; k++) begin
      rail_2[k] <= (sample_1[k] == Y_MIN) || (sample_1[k] == Y_MAX);
    end
  end

  // STAGE 3
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      previous_valid <= 1'b0;
      out_dec.valid <= 1'b0;
      out_dec.tag <= 1'b0;
    end else begin
      previous_valid <= valid_2;
      out_dec.valid <= valid_2 && previous_valid;
      out_dec.tag <= tag_2;
    end
  end

  // Carry copies, kept apart like the stage 1 copies
  (* keep *)
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      carry <= '0;
    end else begin
      for (int group = 0; group < LANE_GROUPS; group++) begin
        carry[group] <= valid_2 ? decision_2[LANES-1][carry[LANE_GROUPS-1]] : '0;
      end
    end
  end

  always_ff @(posedge clk_dsp) begin
    out_dec.feedback <= feedback_2;
    for (int k = 0; k < LANES; k++) begin
      out_dec.sym[k]  <= decision_2[k][carry[k/GROUP_LANES]];
      out_dec.err[k]  <= error_2[k][carry[k/GROUP_LANES]];
      out_dec.flag[k] <= flag_2[k][carry[k/GROUP_LANES]];
      out_dec.rail[k] <= rail_2[k];
    end
  end

endmodule
