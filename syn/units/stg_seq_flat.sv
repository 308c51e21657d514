// Bring-up sequencer with its interfaces opened into flat ports for unit layout.
module stg_seq_flat
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                        clk_dsp,
    input  logic                        rst_dsp_n,
    input  set_t                        set0,
    input  set_t                        set1,
    input  logic                        work_tag,
    input  logic                        sw_pending,
    input  logic                        seq_done,
    input  logic                        flip,
    output logic                        sw_grant,
    output logic                        sw_abort,
    output logic                        seq_req,
    output group_mask_t                 seq_mask,
    output gear_grp_t                   seq_gear,
    output logic                        seq_mlse_en,
    input  logic                        start,
    input  logic                        signal_detect,
    input  logic                        lock,
    output logic                        agc_run,
    output logic                        agc_fast,
    output logic                        agc_track,
    output logic                        adapt_run,
    output logic                        cdr_hold,
    output logic                        cdr_scale,
    output logic                        cdr_service,
    output seq_state_e                  state,
    output logic                        bringup_done,
    output logic                        bringup_fail,
    output logic        [BRINGUP_W-1:0] bringup_cycles
);
  stg_set_if sets ();
  stg_seq_if seq ();

  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = work_tag;
  assign seq.sw_pending = sw_pending;
  assign seq.seq_done = seq_done;
  assign seq.flip = flip;
  assign sw_grant = seq.sw_grant;
  assign sw_abort = seq.sw_abort;
  assign seq_req = seq.seq_req;
  assign seq_mask = seq.seq_mask;
  assign seq_gear = seq.seq_gear;
  assign seq_mlse_en = seq.seq_mlse_en;

  stg_seq #(
      .VARIANT(VARIANT)
  ) u_seq (
      .clk_dsp       (clk_dsp),
      .rst_dsp_n     (rst_dsp_n),
      .sets          (sets.stage),
      .seq           (seq.seq),
      .start         (start),
      .signal_detect (signal_detect),
      .lock          (lock),
      .agc_run       (agc_run),
      .agc_fast      (agc_fast),
      .agc_track     (agc_track),
      .adapt_run     (adapt_run),
      .cdr_hold      (cdr_hold),
      .cdr_scale     (cdr_scale),
      .cdr_service   (cdr_service),
      .state         (state),
      .bringup_done  (bringup_done),
      .bringup_fail  (bringup_fail),
      .bringup_cycles(bringup_cycles)
  );

endmodule
