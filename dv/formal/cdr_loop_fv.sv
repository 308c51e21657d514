// Phase-code step bound of the loop filter for any detector input, gear and ramp.
module cdr_loop_fv
  import stg_pkg::*;
(
    input logic                         clk_dsp,
    input logic                         rst_dsp_n,
    input gear_grp_t                    gear,
    input logic                         manual_mode,
    input logic        [      PI_W-1:0] manual_code,
    input logic signed [      PD_W-1:0] pd_in,
    input logic signed [PMAX_SHIFT+8:0] ramp,
    input logic                         late,
    input logic                         early
);
  logic [PI_W-1:0] pi_code;
  logic signed [FREQ_W-1:0] freq;

  stg_cdr_loop u_loop (
      .clk_dsp(clk_dsp),
      .rst_dsp_n(rst_dsp_n),
      .gear(gear),
      .manual_mode(manual_mode),
      .manual_code(manual_code),
      .pd_in(pd_in),
      .ramp(ramp),
      .late(late),
      .early(early),
      .pi_code(pi_code),
      .freq(freq)
  );

  // ENVIRONMENT
  // Every gear a commit can bring, the tracking gear's bound on pmax included
  logic init_q = 1'b1;

  always_ff @(posedge clk_dsp) init_q <= 1'b0;

  always_comb begin
    assume (gear.pmax <= 8'd16);
    if (init_q) assume (!rst_dsp_n);
  end
endmodule

module cdr_loop_fv_chk
  import stg_pkg::*;
(
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic manual,
    input logic [THETA_W-1:0] theta,
    input logic signed [FREQ_W-1:0] freq,
    input logic [PI_W-1:0] pi_code
);
  logic live_q = 1'b0;
  logic manual_q;
  logic [THETA_W-1:0] theta_q;
  logic [PI_W-1:0] freq_code_q;
  logic [PI_W-1:0] step_offset;
  logic [PI_W-1:0] code_step;

  always_ff @(posedge clk_dsp) begin
    live_q <= rst_dsp_n;
    manual_q <= manual;
    theta_q <= theta;
    freq_code_q <= PI_W'((theta + THETA_W'(freq)) >> PHASE_FRAC);
  end

  assign step_offset = theta[THETA_W-1-:PI_W] - freq_code_q;
  assign code_step   = theta[THETA_W-1-:PI_W] - theta_q[THETA_W-1-:PI_W];

  always_comb begin
    if (live_q && !manual_q) begin
      a_step_bound : assert (step_offset == 7'd0 || step_offset == 7'd1 || step_offset == 7'h7f);
    end
    if (live_q && manual_q) begin
      a_manual_step : assert (code_step == 7'd0 || code_step == 7'd1 || code_step == 7'h7f);
    end
    if (live_q) begin
      a_pi_code : assert (pi_code == theta_q[THETA_W-1-:PI_W]);
    end
  end
endmodule

bind stg_cdr_loop cdr_loop_fv_chk u_fv_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .manual(manual),
    .theta(theta),
    .freq(freq),
    .pi_code(pi_code)
);
