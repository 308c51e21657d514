// Assertions of the slicer: fixed latency, valid rule and the decision rule of every lane.
module stg_slicer_chk
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,
    input logic in_tag,
    input logic [LANES-1:0][Y_W-1:0] in_data,
    input set_t set0,
    input set_t set1,
    input logic out_valid,
    input logic out_tag,
    input sym_t [LANES-1:0] out_sym,
    input err_t [LANES-1:0] out_err,
    input logic [LANES-1:0] out_flag,
    input logic [LANES-1:0] out_rail,
    input fb_t out_feedback
);

  localparam int unsigned STATES = 4;
  localparam int unsigned DEPTH = LAT_SLICER + 1;

  // Reference values of a lane, written from the formulas
  typedef struct packed {
    sym_t sym;
    err_t err;
    logic flag;
    logic rail;
  } lane_t;

  function automatic int reference(coef_grp_t coef, int s, int t);
    return int'(coef.level[t]) + ((int'(coef.feedback) * int'(coef.level[s]) + 64) >>> 7);
  endfunction

  function automatic lane_t slice(coef_grp_t coef, int y, int s);
    lane_t result;
    int threshold;
    int d;
    int e;
    logic near;
    d = 0;
    near = 1'b0;
    for (int t = 0; t < STATES - 1; t++) begin
      threshold = (reference(coef, s, t) + reference(coef, s, t + 1)) >>> 1;
      if (y > threshold) d++;
      if ((y - threshold < int'(coef.slicer_margin)) && (threshold - y < int'(coef.slicer_margin))) begin
        near = 1'b1;
      end
    end
    e = y - reference(coef, s, d);
    e = (e > 127) ? 127 : ((e < -128) ? -128 : e);
    result.sym = sym_t'(d);
    result.err = err_t'(e);
    result.flag = near;
    result.rail = (y == -128) || (y == 127);
    return result;
  endfunction

  // INPUT HISTORY
  logic [DEPTH:1] valid_history;
  logic [LAT_SLICER:1] tag_history;
  logic [LAT_SLICER:1][LANES-1:0][Y_W-1:0] data_history;
  coef_grp_t [LAT_SLICER:1] coef_history;
  sym_t last_sym;  // last decision of the previous output block
  int settled;  // cycles since the end of reset

  always_ff @(posedge clk_dsp) begin
    valid_history <= {valid_history[DEPTH-1:1], in_valid};
    tag_history <= {tag_history[LAT_SLICER-1:1], in_tag};
    data_history <= {data_history[LAT_SLICER-1:1], in_data};
    coef_history <= {coef_history[LAT_SLICER-1:1], in_tag ? set1.coef : set0.coef};
    last_sym <= out_sym[LANES-1];
    if (!rst_dsp_n) begin
      settled <= 0;
    end else if (settled < DEPTH + 1) begin
      settled <= settled + 1;
    end
  end

  // DECISION RULE PER LANE
  logic [LANES-1:0] lane_ok;
  sym_t carry;

  assign carry = valid_history[DEPTH] ? last_sym : sym_t'(0);

  always_comb begin
    lane_t expected;
    for (int k = 0; k < LANES; k++) begin
      expected = slice(
        coef_history[LAT_SLICER],
        int'(signed'(data_history[LAT_SLICER][k])),
        k == 0 ? int'(carry) : int'(out_sym[k-1])
      );
      lane_ok[k] = (out_sym[k] == expected.sym)
                && (out_err[k] == expected.err)
                && (out_flag[k] == expected.flag)
                && (out_rail[k] == expected.rail);
    end
  end

  // ASSERTIONS
  // The first edge has no past sample, so the check starts one edge later
  logic past_known;
  initial past_known = 1'b0;
  always @(posedge clk_dsp) past_known <= 1'b1;

  a_reset_valid :
  assert property (@(posedge clk_dsp) past_known && $past(!rst_dsp_n) |-> !out_valid);

  a_valid_rule :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > DEPTH) |-> out_valid == (valid_history[LAT_SLICER] && valid_history[DEPTH]));

  a_tag_latency :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > LAT_SLICER) |-> out_tag == tag_history[LAT_SLICER]);

  a_feedback_latency :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > LAT_SLICER) |-> out_feedback == coef_history[LAT_SLICER].feedback);

  a_decision_rule :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > DEPTH) && valid_history[LAT_SLICER] |-> &lane_ok);

endmodule

bind stg_slicer stg_slicer_chk #(
    .LANES(LANES)
) u_stg_slicer_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .in_valid(in_blk.valid),
    .in_tag(in_blk.tag),
    .in_data(in_blk.data),
    .set0(sets.set0),
    .set1(sets.set1),
    .out_valid(out_dec.valid),
    .out_tag(out_dec.tag),
    .out_sym(out_dec.sym),
    .out_err(out_dec.err),
    .out_flag(out_dec.flag),
    .out_rail(out_dec.rail),
    .out_feedback(out_dec.feedback)
);
