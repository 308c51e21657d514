// Adaptation engine with its interfaces opened into flat ports for unit synthesis.
module stg_adapt_flat
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                                clk_dsp,
    input  logic                                rst_dsp_n,
    input  logic                                adapt_run,
    input  logic                                level_catchup,
    input  logic                                flip,
    input  logic                                trim_valid,
    input  logic                                trim_tag,
    input  logic  [    LANES-1:0][SAMPLE_W-1:0] trim_data,
    input  logic                                dec_valid,
    input  logic                                dec_tag,
    input  sym_t  [    LANES-1:0]               dec_sym,
    input  err_t  [    LANES-1:0]               dec_err,
    input  logic  [    LANES-1:0]               dec_flag,
    input  logic  [    LANES-1:0]               dec_rail,
    input  fb_t                                 dec_feedback,
    input  set_t                                set0,
    input  set_t                                set1,
    input  logic                                work_tag,
    output logic                                upd_valid,
    output logic                                upd_tag,
    output logic  [UPD_SEL_W-1:0]               upd_sel,
    output coef_t                               upd_value
);
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) trim_blk ();
  stg_dec_if #(.LANES(LANES)) slc_dec ();
  stg_set_if sets ();
  stg_upd_if upd ();

  assign trim_blk.valid = trim_valid;
  assign trim_blk.tag = trim_tag;
  assign trim_blk.data = trim_data;
  assign slc_dec.valid = dec_valid;
  assign slc_dec.tag = dec_tag;
  assign slc_dec.sym = dec_sym;
  assign slc_dec.err = dec_err;
  assign slc_dec.flag = dec_flag;
  assign slc_dec.rail = dec_rail;
  assign slc_dec.feedback = dec_feedback;
  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = work_tag;
  assign upd_valid = upd.valid;
  assign upd_tag = upd.tag;
  assign upd_sel = upd.sel;
  assign upd_value = upd.value;

  stg_adapt #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_adapt (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .adapt_run(adapt_run),
      .level_catchup(level_catchup),
      .flip     (flip),
      .trim_blk (trim_blk.dst),
      .slc_dec  (slc_dec.dst),
      .sets     (sets.stage),
      .upd      (upd.adapt)
  );

endmodule
