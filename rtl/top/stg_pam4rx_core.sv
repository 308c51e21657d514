// Receive DSP core shared by both variants.
module stg_pam4rx_core
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic pclk,
    input logic presetn,

    // APB4
    input  logic [ADDR_W-1:0] paddr,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,
    output logic              irq,

    // ADC and analog front end
    input  logic [LANES*ADC_W-1:0] adc_data,
    input  logic [            4:0] adc_slice,
    input  logic                   adc_valid,
    output logic [       PI_W-1:0] pi_code,
    output logic [      VGA_W-1:0] vga_code,
    output logic [     CTLE_W-1:0] ctle_code,

    // PCS
    output logic [2*LANES-1:0] rx_data,
    output logic               rx_valid,
    output logic [  LANES-1:0] rx_reliability
);

  stg_cdc_if cdc ();
  stg_set_if sets ();
  stg_seq_if seq ();
  stg_upd_if upd ();

  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(ADC_W)
  ) in_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SAMPLE_W)
  ) trim_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(Y_W)
  ) ffe_blk ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SYM_W + 1)
  ) mlse_blk ();
  stg_dec_if #(.LANES(LANES)) slc_dec ();
  stg_blk_if #(
      .LANES(LANES),
      .WIDTH(SYM_W)
  ) bits_blk ();

  logic                                     in_tag;  // testbench observation point
  logic                                     flip;  // testbench observation point
  logic        [            4:0]            in_slice;
  logic        [       CMDS-1:0]            cmd_pulse;
  status_t                                  status;
  logic        [ DSP_EVENTS-1:0]            event_pulse;
  logic                                     hist_rd_req;
  logic        [            8:0]            hist_rd_addr;
  logic                                     hist_rd_valid;
  logic        [           15:0]            hist_rd_data;
  logic                                     signal_detect;
  logic                                     lock;
  logic signed [     FREQ_W-1:0]            freq;
  logic                                     slip_late;
  logic                                     slip_early;
  logic        [     SLICES-1:0][OFS_W-1:0] offset;

  logic        [ PRBS_ERR_W-1:0]            prbs_errors;
  logic        [ PRBS_ERR_W-1:0]            prbs_bits_hi;
  logic                                     prbs_sync;
  logic        [  SNR_SUM_W-1:0]            snr_signal;
  logic        [  SNR_SUM_W-1:0]            snr_error;
  logic                                     prbs_event;
  logic                                     hist_full_event;

  logic                                     agc_run;
  logic                                     agc_fast;
  logic                                     agc_track;
  logic                                     eye_valid;
  logic        [EYE_COUNT_W-1:0]            eye_closed;
  logic                                     adapt_run;
  logic                                     level_hold;
  logic                                     adapt_engine_run;
  logic                                     eye_state;
  logic                                     agc_settled;
  logic                                     level_catchup;
  logic                                     cdr_hold;
  logic                                     cdr_scale;
  logic                                     cdr_service;
  seq_state_e                               seq_state;
  logic                                     bringup_done;
  logic                                     bringup_fail;
  logic        [  BRINGUP_W-1:0]            bringup_cycles;

  // CONFIGURATION PLANE
  stg_apb_regs #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_regs (
      .pclk   (pclk),
      .presetn(presetn),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cdc    (cdc.apb)
  );

  stg_commit_ctrl #(
      .VARIANT(VARIANT)
  ) u_commit (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .cdc          (cdc.dsp),
      .sets         (sets.ctrl),
      .seq          (seq.ctrl),
      .upd          (upd.ctrl),
      .flip         (flip),
      .cmd_pulse    (cmd_pulse),
      .status       (status),
      .event_pulse  (event_pulse),
      .hist_rd_req  (hist_rd_req),
      .hist_rd_addr (hist_rd_addr),
      .hist_rd_valid(hist_rd_valid),
      .hist_rd_data (hist_rd_data)
  );

  // BRING-UP SEQUENCER
  stg_seq #(
      .VARIANT(VARIANT)
  ) u_seq (
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .sets          (sets.stage),
      .seq           (seq.seq),
      .start         (cmd_pulse[CMD_START]),
      .signal_detect (signal_detect),
      .lock          (lock),
      .agc_run       (agc_run),
      .agc_fast      (agc_fast),
      .agc_track     (agc_track),
      .adapt_run     (adapt_run),
      .cdr_hold      (cdr_hold),
      .cdr_scale     (cdr_scale),
      .cdr_service   (cdr_service),
      .state         (seq_state),
      .bringup_done  (bringup_done),
      .bringup_fail  (bringup_fail),
      .bringup_cycles(bringup_cycles)
  );

  // INPUT REGISTER, ANALOG CONTROL, STATUS AND EVENTS
  stg_core_glue #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_glue (
      .clk_dsp        (clk_dsp),
      .rst_dsp_n      (rst_dsp_n),
      .adc_data       (adc_data),
      .adc_slice      (adc_slice),
      .adc_valid      (adc_valid),
      .flip           (flip),
      .in_valid       (in_blk.valid),
      .in_tag         (in_blk.tag),
      .in_data        (in_blk.data),
      .in_slice       (in_slice),
      .set0           (sets.set0),
      .set1           (sets.set1),
      .work_tag       (sets.work_tag),
      .pi_code        (pi_code),
      .freq           (freq),
      .lock           (lock),
      .vga_code       (vga_code),
      .signal_detect  (signal_detect),
      .offset         (offset),
      .seq_state      (seq_state),
      .bringup_done   (bringup_done),
      .bringup_fail   (bringup_fail),
      .bringup_cycles (bringup_cycles),
      .prbs_errors    (prbs_errors),
      .prbs_bits_hi   (prbs_bits_hi),
      .prbs_sync      (prbs_sync),
      .snr_signal     (snr_signal),
      .snr_error      (snr_error),
      .prbs_event     (prbs_event),
      .hist_full_event(hist_full_event),
      .ctle_code      (ctle_code),
      .status         (status),
      .event_pulse    (event_pulse)
  );
  assign in_tag = in_blk.tag;

  // DATAPATH
  stg_trim #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_trim (
      .clk_dsp      (clk_dsp),
      .rst_dsp_n    (rst_dsp_n),
      .in_blk       (in_blk.dst),
      .in_slice     (in_slice),
      .sets         (sets.stage),
      .agc_run      (agc_run),
      .agc_fast     (agc_fast),
      .agc_track    (agc_track),
      .eye_valid    (eye_valid),
      .eye_closed   (eye_closed),
      .out_blk      (trim_blk.src),
      .vga_code     (vga_code),
      .signal_detect(signal_detect),
      .agc_settled  (agc_settled),
      .offset       (offset)
  );

  stg_ffe #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_ffe (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk   (trim_blk.dst),
      .sets     (sets.stage),
      .out_blk  (ffe_blk.src)
  );

  stg_slicer #(
      .LANES(LANES)
  ) u_slicer (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_blk   (ffe_blk.dst),
      .sets     (sets.stage),
      .out_dec  (slc_dec.src)
  );

  stg_cdr #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_cdr (
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .in_dec     (slc_dec.dst),
      .sets       (sets.stage),
      .cdr_hold   (cdr_hold),
      .cdr_scale  (cdr_scale),
      .cdr_service(cdr_service),
      .vga_code   (vga_code),
      .pi_code    (pi_code),
      .lock       (lock),
      .freq       (freq),
      .slip_late  (slip_late),
      .slip_early (slip_early),
      .eye_valid  (eye_valid),
      .eye_closed (eye_closed),
      .level_hold (level_hold),
      .eye_state  (eye_state)
  );

  // ADAPTATION
  // The level hold stops the engine only, so adapt_run keeps the sequencer's state table. The
  // service gate sits here rather than in the clock recovery, so that no path runs straight
  // through that unit from its service input to an output.
  // Inside the hold the levels alone catch up with the gain that a follow has left, on an open
  // eye once the follow has ended. Levels left off the gain put the next level step beyond the
  // range of the detector.
  assign level_catchup = cdr_service && level_hold;
  assign adapt_engine_run = adapt_run && !(level_catchup && !(agc_settled && eye_state));

  stg_adapt #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_adapt (
      .clk_dsp  (clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .adapt_run(adapt_engine_run),
      .level_catchup(level_catchup),
      .flip     (flip),
      .trim_blk (trim_blk.dst),
      .slc_dec  (slc_dec.dst),
      .sets     (sets.stage),
      .upd      (upd.adapt)
  );

  if (VARIANT == VARIANT_LR) begin : g_mlse
    stg_mlse #(
        .LANES(LANES)
    ) u_mlse (
        .clk_dsp  (clk_dsp),
        .rst_dsp_n(rst_dsp_n),
        .in_blk   (ffe_blk.dst),
        .sets     (sets.stage),
        .out_blk  (mlse_blk.src)
    );
  end else begin : g_no_mlse
    assign mlse_blk.valid = 1'b0;
    assign mlse_blk.tag   = 1'b0;
    assign mlse_blk.data  = '0;
  end

  stg_decode #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_decode (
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

  // MONITORS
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

  // Slips are counted inside the clock recovery and only observed by testbenches here
  logic unused_inputs;
  assign unused_inputs = ^{slip_late, slip_early, in_tag, seq.sw_pending, seq.flip};

endmodule
