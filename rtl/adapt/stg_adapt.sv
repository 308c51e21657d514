// Sign-sign LMS engine: one coefficient of the working set per valid slicer block.
module stg_adapt
  import stg_pkg::*;
#(
    parameter int unsigned LANES = 160,
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic adapt_run,  // from the bring-up sequencer
    input logic flip,
    stg_blk_if.dst trim_blk,
    stg_dec_if.dst slc_dec,
    stg_set_if.stage sets,
    stg_upd_if.adapt upd
);

  localparam int unsigned NT = ntaps(VARIANT);
  localparam int unsigned NC = adapt_coefs(VARIANT);
  localparam int unsigned POS_W = $clog2(NC);
  localparam int unsigned OBS_FIRST = obs_first(LANES);
  localparam int unsigned WINDOW = OBS_LANES + NT - 1;
  localparam int unsigned SUM_W = ADAPT_ACC_W + 1;  // accumulator plus one step
  localparam int unsigned LEAK_BASE = 16;
  localparam int unsigned MU_W = 4;
  localparam int unsigned TAP_W = $clog2(NT);

  typedef logic signed [ADAPT_ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [ADAPT_FRAC-1:0] frac_t;

  // ALIGNED SAMPLE SIGNS
  logic [WINDOW-1:0] x_sign;

  stg_adapt_window #(
      .LANES  (LANES),
      .VARIANT(VARIANT)
  ) u_window (
      .clk_dsp (clk_dsp),
      .trim_blk(trim_blk),
      .sets    (sets),
      .x_sign  (x_sign)
  );

  // VISIT POINTER
  logic [POS_W-1:0] position_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      position_q <= '0;
    end else if (slc_dec.valid) begin
      position_q <= (position_q == POS_W'(NC - 1)) ? '0 : position_q + 1'b1;
    end
  end

  // PREVIOUS DECISION
  // The lane before the first observation lane, which at 16 lanes is the last of the block before
  sym_t sym_previous;

  if (OBS_FIRST == 0) begin : g_previous_block
    sym_t sym_last_q;

    always_ff @(posedge clk_dsp) begin
      sym_last_q <= slc_dec.sym[LANES-1];
    end

    assign sym_previous = sym_last_q;
  end else begin : g_same_block
    assign sym_previous = slc_dec.sym[OBS_FIRST-1];
  end

  // CORRELATION
  logic [OBS_LANES-1:0] e_sign;
  logic signed [ADAPT_CORR_W-1:0] corr;

  always_comb begin
    for (int k = 0; k < OBS_LANES; k++) begin
      e_sign[k] = slc_dec.err[OBS_FIRST+k][ERR_W-1];
    end
  end

  stg_adapt_corr #(
      .VARIANT(VARIANT)
  ) u_corr (
      .position    (position_q),
      .x_sign      (x_sign),
      .e_sign      (e_sign),
      .sym         (slc_dec.sym[OBS_FIRST+:OBS_LANES]),
      .sym_previous(sym_previous),
      .corr        (corr)
  );

  // SET OF THE BLOCK
  coef_t [NT-1:0] block_ffe;
  fb_t block_feedback;
  level_t [3:0] block_level;
  logic [4:0] block_ntaps;
  logic block_freeze;
  logic [MU_W-1:0] block_mu_ffe;
  logic [MU_W-1:0] block_mu_fb;
  logic [MU_W-1:0] block_mu_level;
  logic [MU_W-1:0] block_leak;
  logic [NT-1:0] block_hold_tap;
  logic block_hold_fb;
  logic block_hold_level;
  logic [COEF_W-2:0] block_bound_tap;
  logic [FB_W-2:0] block_bound_fb;
  logic [LEVEL_W-2:0] block_level_min;
  logic [LEVEL_W-2:0] block_level_max;
  // Only the coefficients, the tap count and the adaptation fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  set_t block_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign block_set = slc_dec.tag ? sets.set1 : sets.set0;

  always_comb begin
    block_ffe = block_set.coef.ffe[NT-1:0];
    block_feedback = block_set.coef.feedback;
    block_level = block_set.coef.level;
    block_ntaps = block_set.shape.ntaps;
    block_freeze = block_set.ctrl.adapt_freeze;
    block_mu_ffe = block_set.ctrl.mu_ffe;
    block_mu_fb = block_set.ctrl.mu_fb;
    block_mu_level = block_set.ctrl.mu_level;
    block_leak = block_set.ctrl.leak;
    block_hold_tap = block_set.ctrl.hold_tap[NT-1:0];
    block_hold_fb = block_set.ctrl.hold_fb;
    block_hold_level = block_set.ctrl.hold_level;
    block_bound_tap = block_set.ctrl.bound_tap;
    block_bound_fb = block_set.ctrl.bound_fb;
    block_level_min = block_set.ctrl.level_min;
    block_level_max = block_set.ctrl.level_max;
  end

  // COEFFICIENT OF THE VISIT
  logic is_tap;
  logic [TAP_W-1:0] tap_index;
  logic is_fb;
  logic [1:0] level_index;
  logic [UPD_SEL_W-1:0] select;
  logic tap_active;
  logic held;
  logic write;
  logic zero;
  coef_t coef;
  coef_t bound_low;
  coef_t bound_high;
  logic [MU_W-1:0] mu;

  assign is_tap = position_q < POS_W'(NT);
  assign tap_index = TAP_W'(position_q);
  assign is_fb = position_q == POS_W'(NT);
  assign level_index = 2'(position_q - POS_W'(NT + 1));
  assign tap_active = 5'(position_q) < block_ntaps;

  always_comb begin
    select = UPD_SEL_W'(position_q);
    coef = '0;
    held = 1'b0;
    mu = block_mu_ffe;
    bound_high = coef_t'({1'b0, block_bound_tap});
    bound_low = -bound_high;
    if (is_tap) begin
      coef = block_ffe[tap_index];
      held = block_hold_tap[tap_index] && tap_active;
    end else if (is_fb) begin
      select = UPD_SEL_W'(UPD_FB);
      coef = coef_t'(block_feedback);
      held = block_hold_fb;
      mu = block_mu_fb;
      bound_high = coef_t'({2'b0, block_bound_fb});
      bound_low = -bound_high;
    end else begin
      select = UPD_SEL_W'(UPD_LEVEL0) + UPD_SEL_W'(level_index);
      coef = coef_t'(block_level[level_index]);
      held = block_hold_level;
      mu = block_mu_level;
      if (level_index[1]) begin
        bound_low  = coef_t'({2'b0, block_level_min});
        bound_high = coef_t'({2'b0, block_level_max});
      end else begin
        bound_low  = -coef_t'({2'b0, block_level_max});
        bound_high = -coef_t'({2'b0, block_level_min});
      end
    end
  end

  assign zero = is_tap && !tap_active;
  assign write = slc_dec.valid && adapt_run && !block_freeze && !held;

  // LEAKAGE
  frac_t [NC-1:0] frac_ring_q;  // head is the visited coefficient
  frac_t frac;
  acc_t  acc;
  acc_t  acc_leaked;
  logic [MU_W-1:0] leak;
  logic [MU_W:0] leak_shift;

  assign frac = frac_ring_q[0];

  assign acc = {coef, frac};
  assign leak = block_leak;
  assign leak_shift = (MU_W + 1)'(LEAK_BASE) - {1'b0, leak};
  assign acc_leaked = (leak == '0) ? acc : acc - (acc >>> leak_shift);

  // STAGE A REGISTERS
  logic a_write_q;
  logic a_tag_q;
  logic [UPD_SEL_W-1:0] a_select_q;
  logic a_zero_q;
  logic a_negate_q;  // taps move against the correlation
  logic signed [ADAPT_CORR_W-1:0] a_corr_q;
  logic [MU_W-1:0] a_mu_q;
  coef_t a_bound_low_q;
  coef_t a_bound_high_q;
  acc_t a_acc_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      a_write_q <= 1'b0;
    end else begin
      a_write_q <= write;
    end
  end

  always_ff @(posedge clk_dsp) begin
    a_tag_q <= slc_dec.tag;
    a_select_q <= select;
    a_zero_q <= zero;
    a_negate_q <= is_tap;
    a_corr_q <= corr;
    a_mu_q <= mu;
    a_bound_low_q <= bound_low;
    a_bound_high_q <= bound_high;
    a_acc_q <= acc_leaked;
  end

  // STEP AND CLAMP
  sum_t step;
  sum_t sum;
  sum_t sum_low;
  sum_t sum_high;
  sum_t clamped;
  acc_t updated;

  assign step = (sum_t'(a_corr_q) <<< ADAPT_FRAC) >>> a_mu_q;
  assign sum = a_negate_q ? sum_t'(a_acc_q) - step : sum_t'(a_acc_q) + step;
  assign sum_low = sum_t'(a_bound_low_q) <<< ADAPT_FRAC;
  assign sum_high = sum_t'(a_bound_high_q) <<< ADAPT_FRAC;

  always_comb begin
    clamped = sum;
    if (clamped < sum_low) begin
      clamped = sum_low;
    end
    if (clamped > sum_high) begin
      clamped = sum_high;
    end
  end

  assign updated = a_zero_q ? '0 : acc_t'(clamped);

  // UPDATE PORT
  logic b_shift_q;  // the ring rotated once since the visit
  frac_t b_frac_q;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      upd.valid <= 1'b0;
    end else begin
      upd.valid <= a_write_q;
    end
  end

  always_ff @(posedge clk_dsp) begin
    upd.tag <= a_tag_q;
    upd.sel <= a_select_q;
    upd.value <= updated[ADAPT_ACC_W-1:ADAPT_FRAC];
    b_shift_q <= slc_dec.valid;
    b_frac_q <= updated[ADAPT_FRAC-1:0];
  end

  // FRACTIONS
  // The fractions sit in a ring that rotates with every valid slicer block, so the head is
  // always the visited coefficient. The fraction of a visit is written back two cycles later,
  // one to three places from the head depending on the blocks taken in since. It is kept on
  // exactly the edge the commit controller writes the coefficient, and a flip sets every
  // fraction to half an LSB so that each accumulator restarts from the new set.
  frac_t [NC-1:0] frac_ring_next;
  logic accepted;
  logic [1:0] write_back;

  assign accepted = upd.valid && (upd.tag == sets.work_tag) && !flip;
  assign write_back = 2'(b_shift_q) + 2'(slc_dec.valid);

  always_comb begin
    frac_ring_next = frac_ring_q;
    if (slc_dec.valid) begin
      for (int index = 0; index < NC - 1; index++) begin
        frac_ring_next[index] = frac_ring_q[index+1];
      end
      frac_ring_next[NC-1] = frac_ring_q[0];
    end
    for (int back = 0; back < 3; back++) begin
      if (accepted && write_back == 2'(back)) begin
        frac_ring_next[NC-1-back] = b_frac_q;
      end
    end
  end

  // A cleared fraction would sit at the bottom of the LSB, and the first small downward writes
  // after a flip would then lower about half the coefficients together.
  localparam frac_t FRAC_HALF = frac_t'(1 << (ADAPT_FRAC - 1));

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n || flip) begin
      frac_ring_q <= {NC{FRAC_HALF}};
    end else begin
      frac_ring_q <= frac_ring_next;
    end
  end

endmodule
