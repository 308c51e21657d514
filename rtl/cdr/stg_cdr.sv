// Decision-directed clock recovery driving the phase interpolator code.
module stg_cdr
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_dec_if.dst in_dec,
    stg_set_if.stage sets,
    output logic [PI_W-1:0] pi_code,
    output logic lock,
    output logic signed [FREQ_W-1:0] freq,
    output logic slip_late,
    output logic slip_early
);

  logic sum_valid;
  logic sum_tag;
  logic signed [PD_W-1:0] pd_sum;
  logic late;
  logic early;
  gear_grp_t gear;
  logic manual_mode;
  logic [PI_W-1:0] manual_code;

  // DETECTOR
  stg_cdr_pd #(
      .LANES(LANES)
  ) u_pd (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .in_dec(in_dec),
      .sum_valid(sum_valid),
      .sum_tag(sum_tag),
      .pd_sum(pd_sum)
  );

  // SLIPS AND LOCK
  stg_cdr_lock u_lock (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .sets(sets),
      .sum_valid(sum_valid),
      .sum_tag(sum_tag),
      .pd_sum(pd_sum),
      .freq(freq),
      .late(late),
      .early(early),
      .slip_late(slip_late),
      .slip_early(slip_early),
      .lock(lock)
  );

  // LOOP FILTER
  assign gear = sum_tag ? sets.set1.gear : sets.set0.gear;
  assign manual_mode = sum_tag ? sets.set1.ctrl.cdr_manual : sets.set0.ctrl.cdr_manual;
  assign manual_code = sum_tag ? sets.set1.ctrl.manual_code : sets.set0.ctrl.manual_code;

  stg_cdr_loop u_loop (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .gear(gear),
      .manual_mode(manual_mode),
      .manual_code(manual_code),
      .pd_sum(pd_sum),
      .late(late),
      .early(early),
      .pi_code(pi_code),
      .freq(freq)
  );

endmodule
