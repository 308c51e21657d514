// MLSE with its interfaces opened into flat ports, for equivalence runs.
module stg_mlse_flat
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
    output logic [LANES-1:0][SYM_W:0]   out_data
);

  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) in_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SYM_W + 1)
  ) out_blk ();
  stg_set_if sets ();

  assign in_blk.valid  = in_valid;
  assign in_blk.tag    = in_tag;
  assign in_blk.data   = in_data;
  assign sets.set0     = set0;
  assign sets.set1     = set1;
  assign sets.work_tag = work_tag;

  stg_mlse #(
      .LANES(LANES)
  ) u_dut (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk   (in_blk.dst),
      .sets     (sets.stage),
      .out_blk  (out_blk.src)
  );

  assign out_valid = out_blk.valid;
  assign out_tag   = out_blk.tag;
  assign out_data  = out_blk.data;

endmodule
