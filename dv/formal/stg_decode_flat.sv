// Decode unit with its interfaces opened into flat ports, for equivalence runs.
module stg_decode_flat
  import stg_pkg::*;
#(
    parameter int unsigned LANES   = 16,
    parameter variant_e    VARIANT = VARIANT_LR
) (
    input  logic                            clk_dsp,
    input  logic                            rst_dsp_n,
    input  logic                            slc_valid,
    input  logic                            slc_tag,
    input  sym_t [LANES-1:0]                slc_sym,
    input  err_t [LANES-1:0]                slc_err,
    input  logic [LANES-1:0]                slc_flag,
    input  logic [LANES-1:0]                slc_rail,
    input  fb_t                             slc_feedback,
    input  logic                            mlse_valid,
    input  logic                            mlse_tag,
    input  logic [LANES-1:0][SYM_W:0]       mlse_data,
    input  set_t                            set0,
    input  set_t                            set1,
    input  logic                            work_tag,
    output logic                            bits_valid,
    output logic                            bits_tag,
    output logic [LANES-1:0][SYM_W-1:0]     bits_data,
    output logic [2*LANES-1:0]              rx_data,
    output logic                            rx_valid,
    output logic [LANES-1:0]                rx_reliability
);

  stg_dec_if #(.LANES(LANES)) slc_dec ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SYM_W + 1)
  ) mlse_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SYM_W)
  ) bits_blk ();
  stg_set_if sets ();

  assign slc_dec.valid    = slc_valid;
  assign slc_dec.tag      = slc_tag;
  assign slc_dec.sym      = slc_sym;
  assign slc_dec.err      = slc_err;
  assign slc_dec.flag     = slc_flag;
  assign slc_dec.rail     = slc_rail;
  assign slc_dec.feedback = slc_feedback;
  assign mlse_blk.valid   = mlse_valid;
  assign mlse_blk.tag     = mlse_tag;
  assign mlse_blk.data    = mlse_data;
  assign sets.set0        = set0;
  assign sets.set1        = set1;
  assign sets.work_tag    = work_tag;

  stg_decode #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_dut (
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .slc_dec       (slc_dec.dst),
      .mlse_blk      (mlse_blk.dst),
      .sets          (sets.stage),
      .bits_blk      (bits_blk.src),
      .rx_data       (rx_data),
      .rx_valid      (rx_valid),
      .rx_reliability(rx_reliability)
  );

  assign bits_valid = bits_blk.valid;
  assign bits_tag   = bits_blk.tag;
  assign bits_data  = bits_blk.data;

endmodule
