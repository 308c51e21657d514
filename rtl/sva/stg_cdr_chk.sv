// Assertions of the clock recovery: detector, loop, code step bounds, slips, ramp and level hold.
module stg_cdr_chk
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR,
    parameter int unsigned HOLD_W = 20  // level hold count
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic in_valid,
    input logic in_tag,
    input sym_t [LANES-1:0] in_sym,
    input err_t [LANES-1:0] in_err,
    input logic [LANES-1:0] in_rail,
    input fb_t in_feedback,
    input set_t set0,
    input set_t set1,
    input logic sum_valid,
    input logic sum_tag,
    input logic signed [PD_W-1:0] pd_sum,
    input logic [EYE_COUNT_W-1:0] closed,
    input logic take,
    input logic signed [PD_W-1:0] pd_in,
    input logic signed [PMAX_SHIFT+8:0] ramp,
    input logic ramp_apply,
    input logic signed [PD_W-1:0] pd_loop,
    input logic ramp_on,
    input logic ramp_tag,
    input logic masked,
    input logic eye,
    input logic [EYE_SUM_W-1:0] window,
    input logic [THETA_W-1:0] theta,
    input logic manual,
    input logic signed [FREQ_W-1:0] freq,
    input logic signed [FREQ_W+FREQ_ACC_FRAC-1:0] integrator,
    input logic late,
    input logic early,
    input logic [PI_W-1:0] pi_code,
    input logic slip_late,
    input logic slip_early,
    input logic cdr_scale,
    input logic cdr_service,
    input logic [VGA_W-1:0] vga_code,
    input logic lock,
    input logic [HOLD_W-1:0] hold_count,
    input logic escape_window,
    input logic level_hold
);

  localparam int unsigned SUM_DELAY = LAT_PD - 1;  // in_dec to the stage 3 input
  localparam int unsigned STEP_PMAX = 16;  // largest pmax covered by the step bound
  localparam longint THETA_MOD = longint'(1) << THETA_W;
  localparam int unsigned ACC_FRAC = PHASE_FRAC + FREQ_ACC_FRAC;
  localparam longint ACC_LIMIT = longint'(FREQ_MAX) <<< FREQ_ACC_FRAC;
  localparam logic [VGA_W-1:0] VGA_RESET = VGA_W'(32);

  // First sum alone, or with the main-cursor correction
  function automatic longint detector(sym_t [LANES-1:0] sym, err_t [LANES-1:0] err,
                                      logic [LANES-1:0] rail, fb_t feedback, bit corrected);
    longint pd;
    longint g;
    longint now;
    longint last;
    pd = 0;
    g  = 0;
    for (int k = 2; k < LANES; k++) begin
      now  = longint'(err[k]);
      last = longint'(err[k-1]);
      if (!rail[k] && !rail[k-1]) begin
        pd += now * sym_value(sym[k-1]) - last * sym_value(sym[k]);
        g += last * sym_value(sym[k-1]);
      end
    end
    if (!corrected) return pd;
    return pd - ((longint'(feedback) * g + 64) >>> 7);
  endfunction

  function automatic int closed_count(err_t [LANES-1:0] err, set_t set);
    int count;
    count = 0;
    for (int k = obs_first(LANES); k < obs_first(LANES) + OBS_LANES; k++) begin
      if ((err[k] < 0 ? -int'(err[k]) : int'(err[k])) > int'(set.ctrl.eye_thr)) count++;
    end
    return count;
  endfunction

  function automatic longint proportional(longint pd, longint push, gear_grp_t gear);
    longint scaled;
    longint limit;
    scaled = ((pd * 65536) >>> gear.kp) + push;
    limit  = longint'(gear.pmax) <<< PMAX_SHIFT;
    return (scaled > limit) ? limit : ((scaled < -limit) ? -limit : scaled);
  endfunction

  // Exact integral step plus the aid, in integrator units
  function automatic longint integral_step(longint pd, logic late_slip, logic early_slip,
                                           gear_grp_t gear);
    longint step;
    step = (pd <<< ACC_FRAC) >>> gear.ki;
    if (gear.faid_en && late_slip)
      step -= longint'(gear.faid_step) <<< (FAID_SHIFT + FREQ_ACC_FRAC);
    else if (gear.faid_en && early_slip)
      step += longint'(gear.faid_step) <<< (FAID_SHIFT + FREQ_ACC_FRAC);
    return step;
  endfunction

  function automatic longint clamp_integrator(longint value);
    return (value > ACC_LIMIT) ? ACC_LIMIT : ((value < -ACC_LIMIT) ? -ACC_LIMIT : value);
  endfunction

  // Signed difference of two phase codes, modulo 128
  function automatic int code_offset(logic [PI_W-1:0] to_code, logic [PI_W-1:0] from_code);
    logic [PI_W-1:0] difference;
    difference = to_code - from_code;
    return int'(signed'(difference));
  endfunction

  // HISTORY
  logic [SUM_DELAY:1] valid_history;
  logic [SUM_DELAY:1] tag_history;
  longint pd_history[SUM_DELAY];  // first sum alone
  longint corrected_history[SUM_DELAY];
  longint pd_expected;  // of the stage 3 block, with the scale of its cycle
  int closed_history[SUM_DELAY];
  ctrl_grp_t ctrl;
  gear_grp_t gear;
  longint proportional_q;  // p of the block in the loop stage
  logic step_bounded_q;
  logic [THETA_W-1:0] theta_expected_q;  // theta + f + p of the last update
  longint integral_q;  // i + aid of the block in the loop stage
  longint integrator_expected_q;
  longint plain_q;  // i alone of the block in the loop stage
  longint plain_expected_q;
  logic service_slip_q;  // a slip of the block in the loop stage was classified in service
  logic [PI_W-1:0] freq_code_q;  // floor(theta + f) of the last update
  logic [PI_W-1:0] code_q;
  int settled;
  int step_offset;  // code step beyond the frequency path's own step
  int manual_offset;
  int eye_history[CDR_EYE_BLOCKS-1];  // closed counts of the blocks taken in, newest first
  int eye_taken;  // blocks taken in since reset, saturating
  int eye_sum;  // W of the stage 3 block

  // Run classifier state, kept apart from the design's
  typedef enum int {
    RUN_LATE  = -1,
    RUN_NONE  = 0,
    RUN_EARLY = 1
  } run_side_e;

  longint run_lag[CDR_EYE_LAG];  // pd_in of the last blocks taken in, newest first
  logic run_eye;
  logic run_pending;
  run_side_e run_exit;
  run_side_e run_snapshot;
  longint run_entry;
  int run_count;
  longint run_tail[CDR_SIDE_BLOCKS];  // newest first
  logic run_eye_next;
  logic run_pending_next;
  run_side_e run_exit_next;
  run_side_e run_snapshot_next;
  longint run_entry_next;
  int run_count_next;
  longint run_tail_next[CDR_SIDE_BLOCKS];
  logic run_judge;
  logic late_expected;
  logic early_expected;

  assign gear = sum_tag ? set1.gear : set0.gear;
  assign ctrl = sum_tag ? set1.ctrl : set0.ctrl;

  always_ff @(posedge clk_dsp) begin
    valid_history <= {valid_history[SUM_DELAY-1:1], in_valid};
    tag_history <= {tag_history[SUM_DELAY-1:1], in_tag};
    pd_history[0] <= in_valid ? detector(in_sym, in_err, in_rail, in_feedback, 1'b0) : 0;
    corrected_history[0] <= in_valid ? detector(in_sym, in_err, in_rail, in_feedback, 1'b1) : 0;
    closed_history[0] <= closed_count(in_err, in_tag ? set1 : set0);
    for (int i = 1; i < SUM_DELAY; i++) begin
      pd_history[i] <= pd_history[i-1];
      corrected_history[i] <= corrected_history[i-1];
      closed_history[i] <= closed_history[i-1];
    end
    proportional_q <= proportional(longint'(pd_loop), longint'(ramp), gear);
    step_bounded_q <= gear.pmax <= 8'(STEP_PMAX);
    theta_expected_q <= THETA_W'(longint'(theta) + longint'(freq) + proportional_q + THETA_MOD);
    integral_q <= integral_step(
        longint'(pd_loop), late && !cdr_service, early && !cdr_service, gear
    );
    integrator_expected_q <= clamp_integrator(longint'(integrator) + integral_q);
    plain_q <= integral_step(longint'(pd_loop), 1'b0, 1'b0, gear);
    plain_expected_q <= clamp_integrator(longint'(integrator) + plain_q);
    service_slip_q <= cdr_service && (late || early);
    freq_code_q <= PI_W'((longint'(theta) + longint'(freq) + THETA_MOD) >> PHASE_FRAC);
    code_q <= theta[THETA_W-1-:PI_W];
    if (!rst_dsp_n) begin
      settled <= 0;
    end else if (settled < LAT_PD + LAT_LOOP + 1) begin
      settled <= settled + 1;
    end
  end

  // EYE SUM
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      eye_history <= '{default: 0};
      eye_taken   <= 0;
    end else if (take) begin
      eye_history[0] <= int'(closed);
      for (int i = 1; i < CDR_EYE_BLOCKS - 1; i++) begin
        eye_history[i] <= eye_history[i-1];
      end
      if (eye_taken < CDR_EYE_BLOCKS) begin
        eye_taken <= eye_taken + 1;
      end
    end
  end

  always_comb begin
    eye_sum = int'(closed);
    for (int i = 0; i < CDR_EYE_BLOCKS - 1; i++) begin
      eye_sum += eye_history[i];
    end
  end

  assign pd_expected = ((VARIANT == VARIANT_LR) || cdr_scale) ?
      corrected_history[SUM_DELAY-1] : pd_history[SUM_DELAY-1];

  assign step_offset = code_offset(theta[THETA_W-1-:PI_W], freq_code_q);
  assign manual_offset = code_offset(theta[THETA_W-1-:PI_W], code_q);

  // RUN CLASSIFIER
  function automatic run_side_e side_of(longint sum);
    if (sum < 0) return RUN_LATE;
    if (sum > 0) return RUN_EARLY;
    return RUN_NONE;
  endfunction

  always_comb begin
    longint delayed;
    longint tail_sum;
    delayed = run_lag[CDR_EYE_LAG-1];
    tail_sum = 0;
    late_expected = 1'b0;
    early_expected = 1'b0;
    run_eye_next = run_eye;
    if (take && (eye_taken >= CDR_EYE_BLOCKS - 1)) begin
      if (eye_sum < int'(ctrl.eye_open)) run_eye_next = 1'b1;
      else if (eye_sum > int'(ctrl.eye_closed)) run_eye_next = 1'b0;
    end
    run_pending_next = run_pending;
    run_exit_next = run_exit;
    run_snapshot_next = run_snapshot;
    run_entry_next = run_entry;
    run_count_next = run_count;
    run_tail_next = run_tail;
    run_judge = 1'b0;
    if (take && !run_eye && run_eye_next) begin
      run_entry_next = delayed;
      run_count_next = 1;
      run_pending_next = run_exit != RUN_NONE;
      run_tail_next = '{default: 0};
      run_tail_next[0] = delayed;
      run_snapshot_next = side_of(delayed);
      if (run_pending_next && (CDR_SIDE_BLOCKS == 1)) begin
        run_judge = 1'b1;
        run_pending_next = 1'b0;
      end
    end else if (take && run_eye && run_eye_next) begin
      if (run_count < CDR_SIDE_BLOCKS) begin
        run_entry_next = run_entry + delayed;
        run_count_next = run_count + 1;
        if (run_pending && (run_count_next == CDR_SIDE_BLOCKS)) begin
          run_judge = 1'b1;
          run_pending_next = 1'b0;
        end
      end
      for (int i = CDR_SIDE_BLOCKS - 1; i > 0; i--) run_tail_next[i] = run_tail[i-1];
      run_tail_next[0] = delayed;
      for (int i = 0; i < CDR_SIDE_BLOCKS; i++) tail_sum += run_tail_next[i];
      if (eye_sum < int'(ctrl.eye_open)) run_snapshot_next = side_of(tail_sum);
    end else if (take && run_eye && !run_eye_next) begin
      run_judge = run_pending;
      run_pending_next = 1'b0;
      run_exit_next = run_snapshot;
    end
    if (run_judge) begin
      late_expected  = (run_exit == RUN_LATE) && (side_of(run_entry_next) == RUN_EARLY);
      early_expected = (run_exit == RUN_EARLY) && (side_of(run_entry_next) == RUN_LATE);
    end
  end

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      run_lag <= '{default: 0};
      run_eye <= 1'b0;
      run_pending <= 1'b0;
      run_exit <= RUN_NONE;
      run_snapshot <= RUN_NONE;
      run_entry <= 0;
      run_count <= 0;
      run_tail <= '{default: 0};
    end else if (take) begin
      run_lag[0] <= longint'(pd_in);
      for (int i = 1; i < CDR_EYE_LAG; i++) run_lag[i] <= run_lag[i-1];
      run_eye <= run_eye_next;
      run_pending <= run_pending_next;
      run_exit <= run_exit_next;
      run_snapshot <= run_snapshot_next;
      run_entry <= run_entry_next;
      run_count <= run_count_next;
      run_tail <= run_tail_next;
    end
  end

  // LEVEL HOLD
  logic [VGA_W-1:0] vga_q;
  logic lock_q;
  logic hold_load;
  longint hold_value;  // 2^(agc_window + 4) of the stage 3 block's set
  longint hold_value_q;
  longint hold_count_q;
  logic late_q;
  logic early_q;

  assign hold_load  = (vga_code != vga_q) || (lock_q && !lock);
  assign hold_value = longint'(1) << (int'(ctrl.agc_window) + CDR_LEVEL_HOLD_SHIFT);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      vga_q  <= VGA_RESET;
      lock_q <= 1'b0;
    end else begin
      vga_q  <= vga_code;
      lock_q <= lock;
    end
    hold_value_q <= hold_value;
    hold_count_q <= longint'(hold_count);
    late_q <= late;
    early_q <= early;
  end

  // DETECTOR LATENCY
  a_sum_valid :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > SUM_DELAY) |-> sum_valid == valid_history[SUM_DELAY]);

  a_sum_tag :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > SUM_DELAY) |-> sum_tag == tag_history[SUM_DELAY]);

  a_detector :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > SUM_DELAY) |-> longint'(pd_sum) == pd_expected);

  a_closed_count :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > SUM_DELAY) && sum_valid |-> int'(closed) == closed_history[SUM_DELAY-1]);

  a_hold_input :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) !take |-> pd_in == '0);

  // LOOP FILTER
  a_freq_range :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (freq <= FREQ_W'(FREQ_MAX)) && (freq >= -FREQ_W'(FREQ_MAX)));

  a_phase_recurrence :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > LAT_PD) && !manual |=> theta == theta_expected_q);

  a_integrator_recurrence :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > LAT_PD) && !manual |=> longint'(integrator) == integrator_expected_q);

  a_freq_rounded :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    longint'(freq) == ((longint'(integrator) + (longint'(1) <<< (FREQ_ACC_FRAC - 1))) >>> FREQ_ACC_FRAC));

  a_step_bound :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > LAT_PD) && !manual && step_bounded_q |=>
    (step_offset >= -1) && (step_offset <= 1));

  a_manual_step :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    manual |=> (manual_offset >= -1) && (manual_offset <= 1));

  a_manual_freq_hold :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) manual |=> freq == $past(freq));

  a_code_register :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) (settled > 0) |-> pi_code == code_q);

  a_hold_freq :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > LAT_PD) && !take |-> ##2 freq == $past(
      freq
  ));

  // EYE AND SLIPS
  a_eye_hold :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) !take |=> eye == $past(eye));

  a_eye_sum :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) take |-> int'(window) == eye_sum);

  a_eye_filling :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    take && (eye_taken < CDR_EYE_BLOCKS - 1) |=> eye == $past(
      eye
  ));

  a_eye_open :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    take && (eye_taken >= CDR_EYE_BLOCKS - 1) && (eye_sum < int'(ctrl.eye_open)) |=> eye);

  a_eye_closed :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    take && (eye_taken >= CDR_EYE_BLOCKS - 1) && (eye_sum >= int'(ctrl.eye_open))
      && (eye_sum > int'(ctrl.eye_closed)) |=> !eye);

  a_eye_band :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    take && (eye_taken >= CDR_EYE_BLOCKS - 1) && (eye_sum >= int'(ctrl.eye_open))
      && (eye_sum <= int'(ctrl.eye_closed)) |=> eye == $past(
      eye
  ));

  a_slip_exclusive :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) !(slip_late && slip_early));

  a_slip_taken :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) (slip_late || slip_early) |-> $past(
      take
  ) && !$past(
      masked
  ));

  // ESCAPE RAMP
  a_ramp_on :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (ramp != '0) |-> ramp_on && take && (sum_tag == ramp_tag) && !ctrl.cdr_manual && gear.faid_en);

  a_ramp_value :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (ramp != '0) |-> longint'(ramp) == (longint'(ctrl.esc_step) <<< PMAX_SHIFT));

  a_ramp_flip_ends :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    ramp_on && (sum_tag != ramp_tag) |=> !ramp_on);

  a_ramp_detector_off :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    ramp_apply |-> (pd_loop == '0) && ramp_on);

  // SLIP CLASSIFICATION
  a_run_eye :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) take |=> eye == run_eye);

  a_slip_classified :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (late == (late_expected && !masked)) && (early == (early_expected && !masked)));

  a_ramp_masks :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n) ramp_on |-> masked);

  // SERVICE
  a_service_aid_off :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    (settled > LAT_PD) && service_slip_q && !manual |=> longint'(integrator) == plain_expected_q);

  a_service_slip_reported :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    cdr_service |=> (slip_late == late_q) && (slip_early == early_q));

  a_hold_reset :
  assert property (@(posedge clk_dsp) !rst_dsp_n |=> hold_count == '0);

  a_hold_load :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    hold_load |=> longint'(hold_count) == hold_value_q);

  a_hold_count_down :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    !hold_load && (hold_count != '0) |=> longint'(hold_count) == hold_count_q - 1);

  a_hold_rest :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    !hold_load && (hold_count == '0) |=> hold_count == '0);

  a_level_hold :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    level_hold == (hold_count != '0));

  a_escape_held :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    !ramp_on && cdr_service && (lock || (hold_count != '0)) |=> !ramp_on);

  a_escape_free :
  assert property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
    !ramp_on && escape_window && !(cdr_service && (lock || (hold_count != '0))) |=> ramp_on);

endmodule

bind stg_cdr stg_cdr_chk #(
    .LANES  (LANES),
    .VARIANT(VARIANT)
) u_stg_cdr_chk (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .in_valid(in_dec.valid),
    .in_tag(in_dec.tag),
    .in_sym(in_dec.sym),
    .in_err(in_dec.err),
    .in_rail(in_dec.rail),
    .in_feedback(in_dec.feedback),
    .set0(sets.set0),
    .set1(sets.set1),
    .sum_valid(sum_valid),
    .sum_tag(sum_tag),
    .pd_sum(pd_sum),
    .closed(closed),
    .take(take),
    .pd_in(pd_in),
    .ramp(ramp),
    .ramp_apply(ramp_apply),
    .pd_loop(pd_loop),
    .ramp_on(u_freq.ramp_on),
    .ramp_tag(u_freq.ramp_tag),
    .masked(u_freq.masked),
    .eye(u_freq.eye),
    .window(u_freq.window),
    .theta(u_loop.theta),
    .manual(u_loop.manual),
    .freq(freq),
    .integrator(u_loop.integrator),
    .late(late),
    .early(early),
    .pi_code(pi_code),
    .slip_late(slip_late),
    .slip_early(slip_early),
    .cdr_scale(cdr_scale),
    .cdr_service(cdr_service),
    .vga_code(vga_code),
    .lock(lock),
    .hold_count(u_lock.hold_count),
    .escape_window(u_lock.escape_window),
    .level_hold(level_hold)
);
