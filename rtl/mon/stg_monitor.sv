// Monitors of the data path: SNR meter, histogram and PRBS checker.
module stg_monitor
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                               clk_dsp,
    input  logic                               rst_dsp_n,
           stg_blk_if.dst                      ffe_blk,
    input  logic            [             4:0] in_slice,        // ADC slice at the input register
           stg_dec_if.dst                      slc_dec,
           stg_blk_if.dst                      bits_blk,
           stg_set_if.stage                    sets,
    input  logic            [        CMDS-1:0] cmd_pulse,
    input  logic                               hist_rd_req,
    input  logic            [  HIST_BIN_W-1:0] hist_rd_addr,
    output logic                               hist_rd_valid,
    output logic            [HIST_COUNT_W-1:0] hist_rd_data,
    output logic            [  PRBS_ERR_W-1:0] prbs_errors,
    output logic            [  PRBS_ERR_W-1:0] prbs_bits_hi,
    output logic                               prbs_sync,
    output logic            [   SNR_SUM_W-1:0] snr_signal,
    output logic            [   SNR_SUM_W-1:0] snr_error,
    output logic                               prbs_event,
    output logic                               hist_full_event
);

  // Trim and FFE stages between the input register and the FFE output
  localparam int unsigned SLICE_DELAY = LAT_TRIM + lat_ffe(VARIANT, LANES);

  // SLICE ALIGNMENT
  logic [SLICE_DELAY-1:0][4:0] slice_pipe;

  always_ff @(posedge clk_dsp) begin
    slice_pipe <= {slice_pipe[SLICE_DELAY-2:0], in_slice};
  end

  // CONFIGURATION OF EACH MONITORED BLOCK
  /* verilator lint_off UNUSEDSIGNAL */
  set_t hist_set;
  set_t prbs_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hist_set = sets.view(ffe_blk.tag);
  assign prbs_set = sets.view(bits_blk.tag);

  // MONITORS
  stg_snr #(
      .LANES(LANES)
  ) u_snr (
      .clk_dsp   (clk_dsp),
      .rst_dsp_n (rst_dsp_n),
      .ffe_blk   (ffe_blk),
      .slc_dec   (slc_dec),
      .sets      (sets),
      .signal_sum(snr_signal),
      .error_sum (snr_error)
  );

  stg_hist u_hist (
      .clk_dsp     (clk_dsp),
      .rst_dsp_n   (rst_dsp_n),
      .sample_valid(ffe_blk.valid),
      .y0          (ffe_blk.data[0]),
      .y1          (ffe_blk.data[1]),
      .slice       (slice_pipe[SLICE_DELAY-1]),
      .mode        (hist_set.ctrl.hist_mode),
      .run         (cmd_pulse[CMD_HIST_RUN]),
      .stop        (cmd_pulse[CMD_HIST_STOP]),
      .rd_req      (hist_rd_req),
      .rd_addr     (hist_rd_addr),
      .rd_valid    (hist_rd_valid),
      .rd_data     (hist_rd_data),
      .full_event  (hist_full_event)
  );

  stg_prbs #(
      .LANES(LANES)
  ) u_prbs (
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .bits_valid (bits_blk.valid),
      .bits       (bits_blk.data),
      .enable     (prbs_set.ctrl.prbs_en),
      .poly       (prbs_set.ctrl.prbs_poly),
      .clear      (cmd_pulse[CMD_CLEAR]),
      .errors     (prbs_errors),
      .bits_hi    (prbs_bits_hi),
      .sync       (prbs_sync),
      .error_event(prbs_event)
  );

  // START and SNAPSHOT belong to the sequencer and the command unit
  logic unused_commands;
  assign unused_commands = ^{cmd_pulse[CMD_START], cmd_pulse[CMD_SNAPSHOT]};

endmodule
