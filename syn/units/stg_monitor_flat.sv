// Monitors with their interfaces opened into flat ports for unit layout.
module stg_monitor_flat
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                               clk_dsp,
    input  logic                               rst_dsp_n,
    input  logic                               ffe_valid,
    input  logic                               ffe_tag,
    input  logic [       LANES-1:0][  Y_W-1:0] ffe_data,
    input  logic [             4:0]            in_slice,
    input  logic                               dec_valid,
    input  logic                               dec_tag,
    input  sym_t [       LANES-1:0]            dec_sym,
    input  err_t [       LANES-1:0]            dec_err,
    input  logic [       LANES-1:0]            dec_flag,
    input  logic [       LANES-1:0]            dec_rail,
    input  fb_t                                dec_feedback,
    input  logic                               bits_valid,
    input  logic                               bits_tag,
    input  logic [       LANES-1:0][SYM_W-1:0] bits_data,
    input  set_t                               set0,
    input  set_t                               set1,
    input  logic                               work_tag,
    input  logic [        CMDS-1:0]            cmd_pulse,
    input  logic                               hist_rd_req,
    input  logic [  HIST_BIN_W-1:0]            hist_rd_addr,
    output logic                               hist_rd_valid,
    output logic [HIST_COUNT_W-1:0]            hist_rd_data,
    output logic [  PRBS_ERR_W-1:0]            prbs_errors,
    output logic [  PRBS_ERR_W-1:0]            prbs_bits_hi,
    output logic                               prbs_sync,
    output logic [   SNR_SUM_W-1:0]            snr_signal,
    output logic [   SNR_SUM_W-1:0]            snr_error,
    output logic                               prbs_event,
    output logic                               hist_full_event
);
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) ffe_blk ();
  stg_dec_if #(.LANES(LANES)) slc_dec ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SYM_W)
  ) bits_blk ();
  stg_set_if sets ();

  assign ffe_blk.valid = ffe_valid;
  assign ffe_blk.tag = ffe_tag;
  assign ffe_blk.data = ffe_data;
  assign slc_dec.valid = dec_valid;
  assign slc_dec.tag = dec_tag;
  assign slc_dec.sym = dec_sym;
  assign slc_dec.err = dec_err;
  assign slc_dec.flag = dec_flag;
  assign slc_dec.rail = dec_rail;
  assign slc_dec.feedback = dec_feedback;
  assign bits_blk.valid = bits_valid;
  assign bits_blk.tag = bits_tag;
  assign bits_blk.data = bits_data;
  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = work_tag;

  stg_monitor #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_monitor (
      .clk_dsp        (clk_dsp),
      .rst_dsp_n      (rst_dsp_n),
      .ffe_blk        (ffe_blk.dst),
      .in_slice       (in_slice),
      .slc_dec        (slc_dec.dst),
      .bits_blk       (bits_blk.dst),
      .sets           (sets.stage),
      .cmd_pulse      (cmd_pulse),
      .hist_rd_req    (hist_rd_req),
      .hist_rd_addr   (hist_rd_addr),
      .hist_rd_valid  (hist_rd_valid),
      .hist_rd_data   (hist_rd_data),
      .prbs_errors    (prbs_errors),
      .prbs_bits_hi   (prbs_bits_hi),
      .prbs_sync      (prbs_sync),
      .snr_signal     (snr_signal),
      .snr_error      (snr_error),
      .prbs_event     (prbs_event),
      .hist_full_event(hist_full_event)
  );

endmodule
