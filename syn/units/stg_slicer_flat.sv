// Slicer with its interfaces opened into flat ports for unit synthesis.
module stg_slicer_flat
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input  logic             clk_dsp,
    input  logic             rst_dsp_n,
    input  logic             in_valid,
    input  logic             in_tag,
    input  y_t   [LANES-1:0] in_data,
    input  set_t             set0,
    input  set_t             set1,
    input  logic             work_tag,
    output logic             dec_valid,
    output logic             dec_tag,
    output sym_t [LANES-1:0] dec_sym,
    output err_t [LANES-1:0] dec_err,
    output logic [LANES-1:0] dec_flag
);
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) in_blk ();
  stg_set_if sets ();
  stg_dec_if #(.LANES(LANES)) out_dec ();

  assign in_blk.valid = in_valid;
  assign in_blk.tag = in_tag;
  assign in_blk.data = in_data;
  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = work_tag;
  assign dec_valid = out_dec.valid;
  assign dec_tag = out_dec.tag;
  assign dec_sym = out_dec.sym;
  assign dec_err = out_dec.err;
  assign dec_flag = out_dec.flag;

  stg_slicer #(
      .LANES(LANES)
  ) u_slicer (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk   (in_blk.dst),
      .sets     (sets.stage),
      .out_dec  (out_dec.src)
  );

endmodule
