// Bit-true model of the sign-sign LMS adaptation engine, part of stg_ref_pkg.

// CONSTANTS
localparam int unsigned LEAK_BASE = 16;  // leakage shift is 16 - leak

// Update select of a visiting position
function automatic int adapt_select(variant_e variant, int position);
  int nt;
  nt = int'(ntaps(variant));
  if (position < nt) return position;
  return int'(UPD_FB) + position - nt;
endfunction

// sgn(0) is +1
function automatic int adapt_sign(int value);
  return (value < 0) ? -1 : 1;
endfunction

// EXTRACTION FROM A SET

function automatic int adapt_coefficient(set_t set, int select);
  if (select < int'(NT_MAX)) return int'($signed(set.coef.ffe[select]));
  if (select == int'(UPD_FB)) return int'($signed(set.coef.feedback));
  return int'($signed(set.coef.level[select-int'(UPD_LEVEL0)]));
endfunction

function automatic set_t adapt_apply(set_t set, int select, int value);
  set_t updated;
  updated = set;
  if (select < int'(NT_MAX)) updated.coef.ffe[select] = coef_t'(value);
  else if (select == int'(UPD_FB)) updated.coef.feedback = fb_t'(value);
  else updated.coef.level[select-int'(UPD_LEVEL0)] = level_t'(value);
  return updated;
endfunction

function automatic bit adapt_held(ctrl_grp_t ctrl, int select);
  if (select < int'(NT_MAX)) return ctrl.hold_tap[select];
  if (select == int'(UPD_FB)) return ctrl.hold_fb;
  return ctrl.hold_level;
endfunction

function automatic void adapt_bounds(input ctrl_grp_t ctrl, input int select, output int low,
                                     output int high);
  if (select < int'(NT_MAX)) begin
    low  = -int'(ctrl.bound_tap);
    high = int'(ctrl.bound_tap);
  end else if (select == int'(UPD_FB)) begin
    low  = -int'(ctrl.bound_fb);
    high = int'(ctrl.bound_fb);
  end else if (select < int'(UPD_LEVEL0) + 2) begin
    low  = -int'(ctrl.level_max);
    high = -int'(ctrl.level_min);
  end else begin
    low  = int'(ctrl.level_min);
    high = int'(ctrl.level_max);
  end
endfunction

function automatic int adapt_mu(ctrl_grp_t ctrl, int select);
  if (select < int'(NT_MAX)) return int'(ctrl.mu_ffe);
  if (select == int'(UPD_FB)) return int'(ctrl.mu_fb);
  return int'(ctrl.mu_level);
endfunction

// CORRELATION

// window holds the trimmed blocks b - span .. b + span, oldest first; carry is d_{-1}, which
// only the observation lanes from lane 0 read
function automatic int adapt_correlation(input int select, input int window[], input int span,
                                         input int lanes, input shape_grp_t shape,
                                         input int sym[], input int err[], input int carry);
  int sum;
  int first;
  sum = 0;
  first = ref_obs_first(lanes);
  for (int k = first; k < first + REF_OBS_LANES; k++) begin
    int error_sign;
    int previous;
    error_sign = adapt_sign(err[k]);
    previous = (k == 0) ? carry : sym[k-1];
    if (select < int'(NT_MAX)) begin
      int index;
      index = span * lanes + k + int'(shape.main) - select;
      sum += error_sign * adapt_sign(window[index]);
    end else if (select == int'(UPD_FB)) begin
      sum += error_sign * symbol_value(previous);
    end else if (sym[k] == select - int'(UPD_LEVEL0)) begin
      sum += error_sign;
    end
  end
  return sum;
endfunction

// ACCUMULATOR

// One write from the working-set coefficient and the kept fraction
function automatic void adapt_write(input int select, input int coefficient, input longint fraction,
                                    input int correlation, input ctrl_grp_t ctrl,
                                    input shape_grp_t shape, output int written,
                                    output longint kept, output bit clamped);
  longint total;
  longint step;
  longint low_total;
  longint high_total;
  int low;
  int high;
  clamped = 1'b0;
  if (select < int'(NT_MAX) && select >= int'(shape.ntaps)) begin
    written = 0;
    kept = 0;
    return;
  end
  total = (longint'(coefficient) <<< ADAPT_FRAC) + fraction;
  if (ctrl.leak != 0) total -= total >>> (LEAK_BASE - int'(ctrl.leak));
  step = longint'(correlation) <<< (ADAPT_FRAC - adapt_mu(ctrl, select));
  total = (select < int'(NT_MAX)) ? total - step : total + step;
  adapt_bounds(ctrl, select, low, high);
  low_total  = longint'(low) <<< ADAPT_FRAC;
  high_total = longint'(high) <<< ADAPT_FRAC;
  if (total < low_total) begin
    total   = low_total;
    clamped = 1'b1;
  end
  if (total > high_total) begin
    total   = high_total;
    clamped = 1'b1;
  end
  written = int'(total >>> ADAPT_FRAC);
  kept = total - (longint'(written) <<< ADAPT_FRAC);
endfunction

// ENGINE

typedef struct {
  bit valid;
  bit tag;
  int select;
  int value;
  longint kept;  // fraction the engine keeps if the write is made
  bit clamped;  // a bound acted
} adapt_update_t;

typedef enum {
  ADAPT_WRITTEN,
  ADAPT_DROPPED_FLIP,
  ADAPT_DROPPED_TAG
} adapt_outcome_e;

// One update on the port, for tests that steer updates against flips
typedef struct {
  longint at_edge;
  longint block;
  int select;
  int value;
  bit tag;
  adapt_outcome_e outcome;
} adapt_event_t;

class stg_ref_adapt #(
    variant_e VARIANT = VARIANT_LR
);
  localparam int COUNT = int'(adapt_coefs(VARIANT));
  localparam longint FRACTION_HALF = longint'(1) <<< (ADAPT_FRAC - 1);  // half an LSB

  int pointer;
  longint fraction[COUNT];
  longint visits;
  longint writes;
  longint dropped;

  function new();
    reset();
  endfunction

  function void reset();
    pointer = 0;
    for (int position = 0; position < COUNT; position++) fraction[position] = FRACTION_HALF;
    visits  = 0;
    writes  = 0;
    dropped = 0;
  endfunction

  // Every flip restarts the accumulators in the middle of the new working set's coefficients
  function void flip();
    for (int position = 0; position < COUNT; position++) fraction[position] = FRACTION_HALF;
  endfunction

  // One slicer block at the update point. block_set is the set named by the block's tag and
  // working the working set before this edge's write.
  function adapt_update_t visit(input bit valid, input bit tag, input bit run, input set_t block_set,
                                input set_t working, input int window[], input int span,
                                input int lanes, input int sym[], input int err[],
                                input int carry);
    adapt_update_t update;
    int position;
    int select;
    int correlation;
    update.valid = 1'b0;
    update.tag = tag;
    update.select = 0;
    update.value = 0;
    update.kept = 0;
    update.clamped = 1'b0;
    if (!valid) return update;
    position = pointer;
    pointer = (pointer + 1) % COUNT;
    visits++;
    select = adapt_select(VARIANT, position);
    update.select = select;
    if (!run || block_set.ctrl.adapt_freeze) return update;
    if (adapt_held(block_set.ctrl, select) &&
        !(select < int'(NT_MAX) && select >= int'(block_set.shape.ntaps))) begin
      return update;
    end
    correlation = adapt_correlation(select, window, span, lanes, block_set.shape, sym, err, carry);
    adapt_write(select, adapt_coefficient(working, select), fraction[position], correlation,
                block_set.ctrl, block_set.shape, update.value, update.kept, update.clamped);
    update.valid = 1'b1;
    return update;
  endfunction

  // The commit controller wrote the update, so the engine keeps the fraction
  function void written(adapt_update_t update);
    int position;
    position = (update.select < int'(NT_MAX)) ? update.select :
        int'(ntaps(VARIANT)) + update.select - int'(UPD_FB);
    fraction[position] = update.kept;
    writes++;
  endfunction
endclass
