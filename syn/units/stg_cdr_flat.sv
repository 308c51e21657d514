// Clock recovery with its interfaces opened into flat ports for unit synthesis.
module stg_cdr_flat
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic                          clk_dsp,
    input  logic                          rst_dsp_n,
    input  logic                          dec_valid,
    input  logic                          dec_tag,
    input  sym_t        [      LANES-1:0] dec_sym,
    input  err_t        [      LANES-1:0] dec_err,
    input  logic        [      LANES-1:0] dec_flag,
    input  logic        [      LANES-1:0] dec_rail,
    input  fb_t                           dec_feedback,
    input  set_t                          set0,
    input  set_t                          set1,
    input  logic                          work_tag,
    input  logic                          cdr_hold,
    input  logic                          cdr_scale,
    input  logic                          cdr_service,
    input  logic        [      VGA_W-1:0] vga_code,
    output logic        [       PI_W-1:0] pi_code,
    output logic                          lock,
    output logic signed [     FREQ_W-1:0] freq,
    output logic                          slip_late,
    output logic                          slip_early,
    output logic                          eye_valid,
    output logic        [EYE_COUNT_W-1:0] eye_closed,
    output logic                          level_hold,
    output logic                          eye_state
);
  stg_dec_if #(.LANES(LANES)) in_dec ();
  stg_set_if sets ();

  assign in_dec.valid = dec_valid;
  assign in_dec.tag = dec_tag;
  assign in_dec.sym = dec_sym;
  assign in_dec.err = dec_err;
  assign in_dec.flag = dec_flag;
  assign in_dec.rail = dec_rail;
  assign in_dec.feedback = dec_feedback;
  assign sets.set0 = set0;
  assign sets.set1 = set1;
  assign sets.work_tag = work_tag;

  stg_cdr #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_cdr (
      .clk_dsp    (clk_dsp),
      .rst_dsp_n  (rst_dsp_n),
      .in_dec     (in_dec.dst),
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

endmodule
