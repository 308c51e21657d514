// MLSE on noiseless blocks: a marked block comes out a fixed number of cycles after it went in.
module mlse_fv
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,
    input logic in_tag,
    input logic in_mark,    // this block is the marked one
    input sym_t in_first,   // symbol of lane 0 of the marked block
    input sym_t in_step,    // added from lane to lane
    input set_t set0,
    input set_t set1,
    input logic work_tag
);
  localparam int unsigned DEPTH = LAT_MLSE + 1;  // block b - 1 of the output block b

  // SETS AND SAMPLES
  // Both sets have levels -96, -32, 32 and 96 and alpha 0, and every sample is the level of
  // its symbol. Every other branch then costs at least 63, so the spread of every symbol is
  // exactly 63 and its decision is its own symbol, whatever the neighbouring blocks hold.
  // The reliability threshold is free and may change on every cycle. Every block holds
  // symbol 0 on every lane except one marked block, entered on any cycle, whose lane k holds
  // in_first + k x in_step. A free symbol on every lane (k-induction) and a free ramp in
  // every block (the first bounded check) each ran for more than three minutes unanswered.
  localparam level_t [3:0] LEVELS = {8'sd96, 8'sd32, -8'sd32, -8'sd96};
  localparam logic [7:0] SPREAD = 8'd63;

  function automatic set_t noiseless(set_t set);
    set_t result = set;
    result.coef.level = LEVELS;
    result.coef.feedback = '0;
    return result;
  endfunction

  set_t dut_set0;
  set_t dut_set1;
  sym_t [LANES-1:0] in_sym;
  logic [LANES-1:0][Y_W-1:0] in_data;

  assign dut_set0 = noiseless(set0);
  assign dut_set1 = noiseless(set1);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_sym[lane]  = in_mark ? in_first + sym_t'(lane) * in_step : '0;
      in_data[lane] = LEVELS[in_sym[lane]];
    end
  end

  logic                      out_valid;
  logic                      out_tag;
  logic [LANES-1:0][SYM_W:0] out_data;

  stg_mlse_flat #(
      .LANES(LANES)
  ) u_mlse (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_data  (in_data),
      .set0     (dut_set0),
      .set1     (dut_set1),
      .work_tag (work_tag),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_data (out_data)
  );

  // INPUT HISTORY
  // Index d holds the input of d cycles ago
  logic [   DEPTH:1]            valid_h;
  logic [LAT_MLSE:1]            tag_h;
  sym_t [LAT_MLSE:1][LANES-1:0] sym_h;
  logic [LAT_MLSE:1][      7:0] threshold_h;
  logic [       7:0]            run_q = '0;  // cycles out of reset, saturating
  logic                         init_q = 1'b1;
  logic                         marked_q = 1'b0;

  always_ff @(posedge clk_dsp) begin
    init_q <= 1'b0;
    marked_q <= marked_q || in_mark;
    valid_h <= {valid_h[DEPTH-1:1], in_valid};
    tag_h <= {tag_h[LAT_MLSE-1:1], in_tag};
    sym_h <= {sym_h[LAT_MLSE-1:1], in_sym};
    threshold_h <= {
      threshold_h[LAT_MLSE-1:1], in_tag ? set1.coef.mlse_rel_thr : set0.coef.mlse_rel_thr
    };
    if (!rst_dsp_n) run_q <= '0;
    else if (run_q != '1) run_q <= run_q + 1'b1;
  end

  always_comb begin
    if (init_q) assume (!rst_dsp_n);
    assume (!(marked_q && in_mark));
  end

  // REFERENCE
  logic                      valid_ref;
  logic [LANES-1:0][SYM_W:0] data_ref;

  always_comb begin
    valid_ref = &valid_h[DEPTH:LAT_MLSE-1];
    for (int lane = 0; lane < LANES; lane++) begin
      data_ref[lane] = {SPREAD < threshold_h[LAT_MLSE], sym_h[LAT_MLSE][lane]};
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_dsp_n && run_q > 8'(DEPTH)) begin
      a_valid : assert (out_valid == valid_ref);
      a_tag : assert (out_tag == tag_h[LAT_MLSE]);
      if (valid_ref) begin
        a_data : assert (out_data == data_ref);
      end
    end
  end
endmodule
