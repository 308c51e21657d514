// Cover points of the clock recovery: gear shifts near wraps and ramps, and the service rules.
module stg_cdr_cov
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic                 clk_dsp,
    input logic                 rst_dsp_n,
    input gear_grp_t            gear,
    input logic      [PI_W-1:0] pi_code,
    input logic                 ramp_apply,
    input logic                 lock,
    input logic                 sum_valid,
    input logic                 corrected,
    input logic                 correction_nonzero,
    input logic                 cdr_service,
    input logic                 manual,
    input logic                 late,
    input logic                 early,
    input logic                 train_live,
    input logic                 train_continues,
    input logic                 train_due,
    input logic                 train_aided,
    input logic                 gain_change,
    input logic                 level_hold,
    input logic                 ramp_on,
    input logic                 escape_window,
    input logic                 escape
);
  // A shift counts as during a wrap when the two are at most two loop latencies apart
  localparam int unsigned NEAR = 32;
  localparam int unsigned SINCE_W = 6;
  localparam logic [PI_W-1:0] CODE_MAX = '1;

  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  logic                    live_q;
  gear_grp_t               gear_q;
  logic      [   PI_W-1:0] pi_code_q;
  logic                    shift;
  logic                    wrap_up;
  logic                    wrap_down;
  logic      [SINCE_W-1:0] since_shift_q;
  logic      [SINCE_W-1:0] since_up_q;
  logic      [SINCE_W-1:0] since_down_q;
  logic                    near_shift;
  logic                    near_up;
  logic                    near_down;

  assign shift = live_q && (gear != gear_q);
  assign wrap_up = live_q && (pi_code_q == CODE_MAX) && (pi_code == '0);
  assign wrap_down = live_q && (pi_code_q == '0) && (pi_code == CODE_MAX);
  assign near_shift = since_shift_q <= SINCE_W'(NEAR);
  assign near_up = since_up_q <= SINCE_W'(NEAR);
  assign near_down = since_down_q <= SINCE_W'(NEAR);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      live_q        <= 1'b0;
      since_shift_q <= '1;
      since_up_q    <= '1;
      since_down_q  <= '1;
    end else begin
      live_q        <= 1'b1;
      since_shift_q <= shift ? '0 : (since_shift_q == '1) ? since_shift_q : since_shift_q + 1'b1;
      since_up_q    <= wrap_up ? '0 : (since_up_q == '1) ? since_up_q : since_up_q + 1'b1;
      since_down_q  <= wrap_down ? '0 : (since_down_q == '1) ? since_down_q : since_down_q + 1'b1;
    end
    gear_q    <= gear;
    pi_code_q <= pi_code;
  end

  // WRAPS
  c_cdr_wrap_up :
  cover property (wrap_up);
  c_cdr_wrap_down :
  cover property (wrap_down);

  // GEAR SHIFTS
  c_cdr_gear_shift_locked :
  cover property (shift && lock);
  c_cdr_gear_shift_wrap_up :
  cover property ((shift && near_up) || (wrap_up && near_shift));
  c_cdr_gear_shift_wrap_down :
  cover property ((shift && near_down) || (wrap_down && near_shift));
  c_cdr_gear_shift_ramp :
  cover property (shift && ramp_apply);

  // SERVICE
  if (VARIANT == VARIANT_SR) begin : g_sr
    c_cdr_sr_corrected :
    cover property (sum_valid && corrected && correction_nonzero);
  end

  c_cdr_service_slip_kept :
  cover property (cdr_service && (late || early) && lock && gear.faid_en && !manual);
  c_cdr_service_train_first :
  cover property (cdr_service && (late || early) && !lock && !train_continues && gear.faid_en
                  && !manual);
  c_cdr_service_train_second :
  cover property (cdr_service && (late || early) && !lock && train_continues && !train_due
                  && gear.faid_en && !manual);
  c_cdr_service_slip_aided :
  cover property (cdr_service && (late || early) && !lock && train_continues && train_due
                  && gear.faid_en && !manual);
  c_cdr_train_gain_clear :
  cover property (gain_change && train_live && !train_aided && !((late || early) && !manual));
  c_cdr_service_escape_held :
  cover property (escape_window && !ramp_on && !escape);
  c_cdr_service_escape_train :
  cover property (escape_window && !ramp_on && cdr_service && !lock && !level_hold
                  && train_live && train_due);

endmodule

bind stg_cdr stg_cdr_cov #(
    .VARIANT(VARIANT)
) u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .gear(gear),
    .pi_code(pi_code),
    .ramp_apply(ramp_apply),
    .lock(lock),
    .sum_valid(sum_valid),
    .corrected(u_pd.corrected),
    .correction_nonzero(u_pd.correction_2 != '0),
    .cdr_service(cdr_service),
    .manual(ctrl.cdr_manual),
    .late(u_freq.late),
    .early(u_freq.early),
    .train_live(u_freq.train_live),
    .train_continues(u_freq.train_continues),
    .train_due(u_freq.train_due),
    .train_aided(u_freq.train_aided),
    .gain_change(gain_change),
    .level_hold(level_hold),
    .ramp_on(u_freq.ramp_on),
    .escape_window(u_lock.escape_window),
    .escape(escape)
);
