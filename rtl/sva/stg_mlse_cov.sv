// Cover points of the MLSE: an enable switch whose warm-up or lookahead spans the flip.
module stg_mlse_cov (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,        // block b + 1
    input logic in_tag,
    input logic stage_valid,     // block b
    input logic stage_tag,
    input logic previous_valid,  // block b - 1
    input logic previous_tag,
    input logic set0_enable,
    input logic set1_enable
);
  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  logic in_enable;
  logic stage_enable;
  logic previous_enable;
  logic lookahead_span;
  logic warmup_span;

  assign in_enable = in_tag ? set1_enable : set0_enable;
  assign stage_enable = stage_tag ? set1_enable : set0_enable;
  assign previous_enable = previous_tag ? set1_enable : set0_enable;
  assign lookahead_span = in_valid && stage_valid && (in_tag != stage_tag);
  assign warmup_span = previous_valid && stage_valid && (previous_tag != stage_tag);

  // ENABLE SWITCH ACROSS THE WINDOW
  c_mlse_on_lookahead_span :
  cover property (lookahead_span && in_enable && !stage_enable);
  c_mlse_on_warmup_span :
  cover property (warmup_span && stage_enable && !previous_enable);
  c_mlse_off_lookahead_span :
  cover property (lookahead_span && !in_enable && stage_enable);
  c_mlse_off_warmup_span :
  cover property (warmup_span && !stage_enable && previous_enable);

endmodule

bind stg_mlse stg_mlse_cov u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .in_valid(in_blk.valid),
    .in_tag(in_blk.tag),
    .stage_valid(u_front.valid[1]),
    .stage_tag(u_front.tag[1]),
    .previous_valid(u_front.previous_valid_1),
    .previous_tag(u_front.tag[2]),
    .set0_enable(sets.set0.mlse.enable),
    .set1_enable(sets.set1.mlse.enable)
);
