// Slicer on noiseless blocks: every decision comes out a fixed number of cycles after its sample.
module slicer_fv
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic             clk_dsp,
    input logic             rst_dsp_n,
    input logic             in_valid,
    input logic             in_tag,
    input sym_t [LANES-1:0] in_sym,
    input set_t             set0,
    input set_t             set1,
    input logic             work_tag
);
  localparam int unsigned DEPTH = LAT_SLICER + 1;  // block b - 1 of the output block b

  // SETS AND SAMPLES
  // Both sets have levels -96, -32, 32 and 96 and a feedback tap of 0, and every sample is
  // the level of its symbol. Each sample then lies 32 from its nearest threshold and on its
  // own reference, whatever the previous decision. The margin is free and may change on
  // every cycle.
  `include "noiseless_fv.svh"
  localparam logic [7:0] DISTANCE = 8'd32;

  set_t                      dut_set0;
  set_t                      dut_set1;
  logic [LANES-1:0][Y_W-1:0] in_data;

  assign dut_set0 = noiseless(set0);
  assign dut_set1 = noiseless(set1);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_data[lane] = LEVELS[in_sym[lane]];
    end
  end

  logic             out_valid;
  logic             out_tag;
  sym_t [LANES-1:0] out_sym;
  err_t [LANES-1:0] out_err;
  logic [LANES-1:0] out_flag;
  logic [LANES-1:0] out_rail;
  fb_t              out_feedback;

  stg_slicer_flat #(
      .LANES(LANES)
  ) u_slicer (
      .clk_dsp     (clk_dsp),
      .rst_dsp_n   (rst_dsp_n),
      .in_valid    (in_valid),
      .in_tag      (in_tag),
      .in_data     (in_data),
      .set0        (dut_set0),
      .set1        (dut_set1),
      .work_tag    (work_tag),
      .out_valid   (out_valid),
      .out_tag     (out_tag),
      .out_sym     (out_sym),
      .out_err     (out_err),
      .out_flag    (out_flag),
      .out_rail    (out_rail),
      .out_feedback(out_feedback)
  );

  // INPUT HISTORY
  // Index d holds the input of d cycles ago
  logic [     DEPTH:1]            valid_h;
  logic [LAT_SLICER:1]            tag_h;
  sym_t [LAT_SLICER:1][LANES-1:0] sym_h;
  logic [LAT_SLICER:1][      7:0] margin_h;
  logic [         7:0]            run_q = '0;  // cycles out of reset, saturating
  logic                           init_q = 1'b1;

  always_ff @(posedge clk_dsp) begin
    init_q <= 1'b0;
    valid_h <= {valid_h[DEPTH-1:1], in_valid};
    tag_h <= {tag_h[LAT_SLICER-1:1], in_tag};
    sym_h <= {sym_h[LAT_SLICER-1:1], in_sym};
    margin_h <= {
      margin_h[LAT_SLICER-1:1], in_tag ? set1.coef.slicer_margin : set0.coef.slicer_margin
    };
    if (!rst_dsp_n) run_q <= '0;
    else if (run_q != '1) run_q <= run_q + 1'b1;
  end

  always_comb begin
    if (init_q) assume (!rst_dsp_n);
  end

  // PROPERTIES
  // The slicer reads COEF when the block enters it
  always_comb begin
    if (rst_dsp_n && run_q > 8'(DEPTH)) begin
      a_valid : assert (out_valid == (valid_h[LAT_SLICER] && valid_h[DEPTH]));
      a_tag : assert (out_tag == tag_h[LAT_SLICER]);
      if (out_valid) begin
        a_sym : assert (out_sym == sym_h[LAT_SLICER]);
        a_err : assert (out_err == '0);
        a_flag : assert (out_flag == {LANES{DISTANCE < margin_h[LAT_SLICER]}});
        a_rail : assert (out_rail == '0);
      end
    end
  end
endmodule
