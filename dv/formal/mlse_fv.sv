// MLSE on noiseless blocks: a marked block comes out a fixed number of cycles after it went in.
module mlse_fv
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 16,
    parameter bit CHECK_DATA = 1'b0  // the data, or else the valid rule and the tag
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
  localparam int unsigned AGE_W = 4;

  // SETS AND SAMPLES
  // Every sample is the level of its symbol. Every other branch then costs at least 63, so
  // the spread of every symbol is exactly 63 and its decision is its own symbol, whatever
  // the neighbouring blocks hold. The reliability threshold is free and may change on every
  // cycle. Every block holds symbol 0 on every lane except one marked block, entered on any
  // cycle, whose lane k holds in_first + k x in_step.
  `include "noiseless_fv.svh"
  localparam logic [7:0] SPREAD = 8'd63;

  set_t dut_set0;
  set_t dut_set1;
  sym_t [LANES-1:0] in_sym;
  logic [LANES-1:0][Y_W-1:0] in_data;
  logic in_close;  // reliability flag of every symbol of the incoming block

  assign dut_set0 = noiseless(set0);
  assign dut_set1 = noiseless(set1);
  assign in_close = SPREAD < (in_tag ? set1.coef.mlse_rel_thr : set0.coef.mlse_rel_thr);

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
  // Index d holds the input of d cycles ago. The marked block is kept as its two symbols and
  // its age, so the history of the data is one counter.
  logic [   DEPTH:1] valid_h;
  logic [LAT_MLSE:1] tag_h;
  logic [LAT_MLSE:1] close_h;
  logic [ AGE_W-1:0] age_q = '0;  // 0 before the mark, then cycles since it entered
  sym_t              first_q;
  sym_t              step_q;
  logic [       7:0] run_q = '0;  // cycles out of reset, saturating
  logic              init_q = 1'b1;

  always_ff @(posedge clk_dsp) begin
    init_q  <= 1'b0;
    valid_h <= {valid_h[DEPTH-1:1], in_valid};
    tag_h   <= {tag_h[LAT_MLSE-1:1], in_tag};
    close_h <= {close_h[LAT_MLSE-1:1], in_close};
    if (in_mark) begin
      age_q   <= AGE_W'(1);
      first_q <= in_first;
      step_q  <= in_step;
    end else if (age_q != '0 && age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
    if (!rst_dsp_n) run_q <= '0;
    else if (run_q != '1) run_q <= run_q + 1'b1;
  end

  always_comb begin
    if (init_q) assume (!rst_dsp_n);
    assume (!(age_q != '0 && in_mark));
  end

  // REFERENCE
  logic                      valid_ref;
  logic [LANES-1:0][SYM_W:0] data_ref;

  always_comb begin
    valid_ref = &valid_h[DEPTH:LAT_MLSE-1];
    for (int lane = 0; lane < LANES; lane++) begin
      data_ref[lane][SYM_W] = close_h[LAT_MLSE];
      data_ref[lane][SYM_W-1:0] = (age_q == AGE_W'(LAT_MLSE)) ? first_q + sym_t'(lane) * step_q : '0;
    end
  end

  // PROPERTIES
  if (CHECK_DATA) begin : g_data
    always_comb begin
      if (rst_dsp_n && run_q > 8'(DEPTH) && valid_ref) begin
        a_data : assert (out_data == data_ref);
      end
    end
  end else begin : g_control
    always_comb begin
      if (rst_dsp_n && run_q > 8'(DEPTH)) begin
        a_valid : assert (out_valid == valid_ref);
        a_tag : assert (out_tag == tag_h[LAT_MLSE]);
      end
    end

    // Stage n of the block control holds the valid and tag of the block that entered n
    // cycles ago, and from stage 2 on its valid is that of the window around the block.
    always_comb begin
      if (run_q >= 8'd1) i_valid_1 : assert (u_mlse.u_dut.u_front.valid[1] == valid_h[1]);
      if (run_q >= 8'd2) i_previous_valid : assert (u_mlse.u_dut.u_front.previous_valid_1 == valid_h[2]);
    end

    for (genvar n = 2; n <= LAT_MLSE; n++) begin : g_valid
      always_comb begin
        if (run_q >= 8'(n + 1)) i_valid : assert (u_mlse.u_dut.u_front.valid[n] == &valid_h[n+1-:3]);
      end
    end

    for (genvar n = 1; n <= LAT_MLSE; n++) begin : g_tag
      always_comb begin
        if (run_q >= 8'(n)) i_tag : assert (u_mlse.u_dut.u_front.tag[n] == tag_h[n]);
      end
    end
  end
endmodule
