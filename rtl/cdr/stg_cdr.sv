// Decision-directed clock recovery driving the phase interpolator code.
module stg_cdr
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_dec_if.dst in_dec,
    stg_set_if.stage sets,
    input logic cdr_hold,  // every block counts as invalid for the loop
    input logic cdr_scale,  // SR detector takes the main-cursor correction
    input logic cdr_service,  // link in service: aid on slip trains only, holds on the escape
    input logic [VGA_W-1:0] vga_code,
    output logic [PI_W-1:0] pi_code,
    output logic lock,
    output logic signed [FREQ_W-1:0] freq,
    output logic slip_late,
    output logic slip_early,
    output logic eye_valid,  // stage-3 input, for the AGC gate
    output logic [EYE_COUNT_W-1:0] eye_closed,
    output logic level_hold,  // level hold count above 0
    output logic eye_state  // eye state E, 1 open
);

  logic [ERR_W-1:0] eye_thr;
  logic sum_valid;
  logic sum_tag;
  logic signed [PD_W-1:0] pd_sum;
  logic [EYE_COUNT_W-1:0] closed;
  logic take;
  logic signed [PD_W-1:0] pd_in;
  // Only the clock-recovery fields of the set are read here
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_grp_t ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  gear_grp_t gear;
  logic aid_late;
  logic aid_early;
  logic train_hold;
  logic lock_rise;
  logic gain_change;
  logic signed [PMAX_SHIFT+8:0] ramp;
  logic ramp_apply;
  logic signed [PD_W-1:0] pd_loop;
  logic escape;
  logic escape_tag;

  // DETECTOR
  assign eye_thr = in_dec.tag ? sets.set1.ctrl.eye_thr : sets.set0.ctrl.eye_thr;

  stg_cdr_pd #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_pd (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_dec(in_dec),
      .eye_thr(eye_thr),
      .scale(cdr_scale),
      .sum_valid(sum_valid),
      .sum_tag(sum_tag),
      .pd_sum(pd_sum),
      .closed(closed)
  );

  assign eye_valid = sum_valid;
  assign eye_closed = closed;

  // LOOP INPUT
  assign take = sum_valid && !cdr_hold;
  assign pd_in = take ? pd_sum : '0;
  assign ctrl = sum_tag ? sets.set1.ctrl : sets.set0.ctrl;
  assign gear = sum_tag ? sets.set1.gear : sets.set0.gear;

  // SLIPS AND ESCAPE
  stg_cdr_freq u_freq (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .take(take),
      .tag(sum_tag),
      .pd_in(pd_in),
      .closed(closed),
      .eye_open(ctrl.eye_open),
      .eye_closed(ctrl.eye_closed),
      .esc_step(ctrl.esc_step),
      .faid_en(gear.faid_en),
      .manual(ctrl.cdr_manual),
      .escape(escape),
      .escape_tag(escape_tag),
      .service(cdr_service),
      .lock(lock),
      .lock_rise(lock_rise),
      .gain_change(gain_change),
      .ramp(ramp),
      .ramp_apply(ramp_apply),
      .slip_late(slip_late),
      .slip_early(slip_early),
      .aid_late(aid_late),
      .aid_early(aid_early),
      .train_hold(train_hold),
      .eye(eye_state)
  );

  // LOCK
  stg_cdr_lock u_lock (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .sets(sets),
      .take(take),
      .sum_tag(sum_tag),
      .pd_in(pd_in),
      .closed(closed),
      .slip_late(slip_late),
      .slip_early(slip_early),
      .freq(freq),
      .service(cdr_service),
      .vga_code(vga_code),
      .train_hold(train_hold),
      .escape(escape),
      .escape_tag(escape_tag),
      .lock(lock),
      .lock_rise(lock_rise),
      .gain_change(gain_change),
      .level_hold(level_hold)
  );

  // LOOP FILTER
  // The ramp alone moves theta beyond f, so the detector at the false zero cannot hold it back
  assign pd_loop = ramp_apply ? '0 : pd_in;

  stg_cdr_loop u_loop (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .gear(gear),
      .manual_mode(ctrl.cdr_manual),
      .manual_code(ctrl.manual_code),
      .pd_in(pd_loop),
      .ramp(ramp),
      .late(aid_late),
      .early(aid_early),
      .pi_code(pi_code),
      .freq(freq)
  );

endmodule
