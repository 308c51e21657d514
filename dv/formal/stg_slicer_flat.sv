// Slicer with its interfaces opened into flat ports, for equivalence runs.
module stg_slicer_flat
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic                        clk_dsp,
    input  logic                        rst_dsp_n,
    input  logic                        in_valid,
    input  logic                        in_tag,
    input  logic [LANES-1:0][Y_W-1:0]   in_data,
    input  set_t                        set0,
    input  set_t                        set1,
    input  logic                        work_tag,
    output logic                        out_valid,
    output logic                        out_tag,
    output sym_t [LANES-1:0]            out_sym,
    output err_t [LANES-1:0]            out_err,
    output logic [LANES-1:0]            out_flag,
    output logic [LANES-1:0]            out_rail,
    output fb_t                         out_feedback
);

  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) in_blk ();
  stg_set_if sets ();
  stg_dec_if #(.LANES(LANES)) out_dec ();

  assign in_blk.valid  = in_valid;
  assign in_blk.tag    = in_tag;
  assign in_blk.data   = in_data;
  assign sets.set0     = set0;
  assign sets.set1     = set1;
  assign sets.work_tag = work_tag;

  stg_slicer #(
      .LANES(LANES)
  ) u_dut (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk   (in_blk.dst),
      .sets     (sets.stage),
      .out_dec  (out_dec.src)
  );

  assign out_valid    = out_dec.valid;
  assign out_tag      = out_dec.tag;
  assign out_sym      = out_dec.sym;
  assign out_err      = out_dec.err;
  assign out_flag     = out_dec.flag;
  assign out_rail     = out_dec.rail;
  assign out_feedback = out_dec.feedback;

endmodule
