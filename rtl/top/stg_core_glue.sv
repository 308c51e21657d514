// Input register, CTLE code, status snapshot and event pulses of the core.
module stg_core_glue
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic clk_dsp,
    input logic rst_dsp_n,

    // ADC and input block
    input  logic [LANES*ADC_W-1:0] adc_data,
    input  logic [            4:0] adc_slice,
    input  logic                   adc_valid,
    input  logic                   flip,
    output logic                   in_valid,
    output logic                   in_tag,
    output logic [LANES*ADC_W-1:0] in_data,
    output logic [            4:0] in_slice,

    // Only the CTLE code and FAID enable of the sets are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input set_t set0,
    input set_t set1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic work_tag,

    // Status sources
    input logic        [      PI_W-1:0]            pi_code,
    input logic signed [    FREQ_W-1:0]            freq,
    input logic                                    lock,
    input logic        [     VGA_W-1:0]            vga_code,
    input logic                                    signal_detect,
    input logic        [    SLICES-1:0][OFS_W-1:0] offset,
    input seq_state_e                              seq_state,
    input logic                                    bringup_done,
    input logic                                    bringup_fail,
    input logic        [ BRINGUP_W-1:0]            bringup_cycles,
    input logic        [PRBS_ERR_W-1:0]            prbs_errors,
    input logic        [PRBS_ERR_W-1:0]            prbs_bits_hi,
    input logic                                    prbs_sync,
    input logic        [ SNR_SUM_W-1:0]            snr_signal,
    input logic        [ SNR_SUM_W-1:0]            snr_error,
    input logic                                    prbs_event,
    input logic                                    hist_full_event,

    output logic    [    CTLE_W-1:0] ctle_code,
    output status_t                  status,
    output logic    [DSP_EVENTS-1:0] event_pulse
);

  logic              signal_detect_q;
  logic              lock_q;
  logic [      15:0] flip_count;
  logic [CTLE_W-1:0] work_ctle_code;
  logic              work_faid_en;

  // INPUT REGISTER
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      in_valid <= 1'b0;
      in_tag   <= 1'b0;
      in_data  <= '0;
      in_slice <= '0;
    end else begin
      in_valid <= adc_valid;
      in_tag   <= work_tag ^ flip;  // the block taken on the flip edge is the first new one
      in_data  <= adc_valid ? adc_data : '0;
      in_slice <= adc_slice;
    end
  end

  // ANALOG CONTROL
  assign work_ctle_code = work_tag ? set1.ctrl.ctle_code : set0.ctrl.ctle_code;
  assign work_faid_en   = work_tag ? set1.gear.faid_en : set0.gear.faid_en;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      ctle_code <= ctrl_default(VARIANT).ctle_code;
    end else begin
      ctle_code <= work_ctle_code;
    end
  end

  // STATUS AND EVENTS
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      flip_count      <= '0;
      signal_detect_q <= 1'b0;
      lock_q          <= 1'b0;
    end else begin
      flip_count      <= flip_count + 16'(flip);
      signal_detect_q <= signal_detect;
      lock_q          <= lock;
    end
  end

  always_comb begin
    event_pulse                    = '0;
    event_pulse[EV_LOS-1]          = signal_detect_q & ~signal_detect;
    event_pulse[EV_LOL-1]          = lock_q & ~lock;

    event_pulse[EV_BRINGUP_DONE-1] = bringup_done;
    event_pulse[EV_BRINGUP_FAIL-1] = bringup_fail;

    // Monitor events
    event_pulse[EV_PRBS-1]         = prbs_event;
    event_pulse[EV_HIST_FULL-1]    = hist_full_event;

    status                         = '0;
    status.pi_code                 = pi_code;
    status.freq                    = freq;
    status.lock                    = lock;
    status.gear_trk                = ~work_faid_en;
    status.vga_code                = vga_code;
    status.signal_detect           = signal_detect;
    status.work_tag                = work_tag;
    status.flip_count              = flip_count;
    status.offset                  = offset;
    status.seq_state               = seq_state;
    status.bringup_cycles          = bringup_cycles;

    // Monitor status
    status.prbs_errors             = prbs_errors;
    status.prbs_bits_hi            = prbs_bits_hi;
    status.prbs_sync               = prbs_sync;
    status.snr_signal              = snr_signal;
    status.snr_error               = snr_error;
  end

endmodule
