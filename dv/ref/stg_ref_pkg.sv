// Bit-true transaction-level reference model of the receive DSP.
package stg_ref_pkg;
  import stg_pkg::*;
  import stg_reg_words_pkg::*;

  localparam int unsigned LEVELS = 4;
  localparam int unsigned THRESHOLDS = LEVELS - 1;
  localparam int unsigned TRIM_SHIFT = GAIN_FRAC + OFS_FRAC;
  localparam int unsigned OFS_SHIFT = OFS_ACC_FRAC - OFS_FRAC;
  localparam int unsigned MLSE_WINDOW = 3 * SUB_BLOCK;
  localparam int unsigned BM_MAX = (1 << BM_W) - 1;
  localparam int unsigned AGC_LANES = 16;
  localparam int unsigned AGC_MEAN_SHIFT = 4;
  localparam int unsigned AGC_MEAN_MAX = 255;
  localparam int unsigned VGA_RESET = 32;
  localparam int unsigned VGA_MAX = (1 << VGA_W) - 1;
  localparam int unsigned LOOP_GAIN_ONE = 16;  // sh(x, K) = x * 2^(16 - K)
  localparam int unsigned SLIPS_MAX = 255;
  localparam int unsigned EPOCH_MIN = 4;
  localparam int HISTORY = 64;  // blocks kept by the top model
  localparam int Y_LOW = -(1 << (Y_W - 1));
  localparam int Y_HIGH = (1 << (Y_W - 1)) - 1;
  localparam int PD_FIRST = 2;  // lanes 0 and 1 only start the detector sums
  localparam int REF_OBS_LANES = 16;  // lanes of the adaptation correlation

  // First observation lane, taken from the specification rather than the design's package so
  // that a wrong offset in the design shows as a mismatch
  function automatic int ref_obs_first(int lanes);
    return lanes / 2 - 8;
  endfunction

  // ARITHMETIC

  function automatic longint sat_signed(longint value, int unsigned bits);
    longint high;
    longint low;
    high = (longint'(1) <<< (bits - 1)) - 1;
    low  = -(longint'(1) <<< (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint abs_value(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Nominal symbol value a(d)
  function automatic int symbol_value(int level);
    return 2 * level - 3;
  endfunction

  // TRIM

  function automatic int trim_sample(int adc, int gain, int offset);
    longint diff;
    longint product;
    diff = (longint'(adc) <<< OFS_FRAC) - offset;
    product = diff * gain;
    return int'(sat_signed(
        (product + (longint'(1) <<< (TRIM_SHIFT - 1))) >>> TRIM_SHIFT, SAMPLE_W
    ));
  endfunction

  function automatic int block_slice(int first_slice, int lane);
    return (first_slice + lane) % SLICES;
  endfunction

  // offset[s] is the applied offset of slice s in 1/16 LSB
  function automatic void trim_block(input int adc[], input int first_slice, input ctrl_grp_t ctrl,
                                     input int offset[SLICES], output int trimmed[]);
    trimmed = new[adc.size()];
    for (int lane = 0; lane < adc.size(); lane++) begin
      int slice;
      slice = block_slice(first_slice, lane);
      trimmed[lane] = trim_sample(adc[lane], int'(ctrl.trim_gain[slice]), offset[slice]);
    end
  endfunction

  function automatic int applied_offset(longint accumulator);
    return int'(accumulator >>> OFS_SHIFT);
  endfunction

  // One tracking step of the offset accumulators from one trimmed block
  function automatic void offset_update(inout longint accumulator[SLICES], input int trimmed[],
                                        input int first_slice, input bit valid,
                                        input ctrl_grp_t ctrl);
    longint sum[SLICES];
    bit seen[SLICES];
    if (!valid || !ctrl.ofs_track_en) return;
    for (int slice = 0; slice < SLICES; slice++) begin
      sum[slice]  = 0;
      seen[slice] = 1'b0;
    end
    for (int lane = 0; lane < trimmed.size(); lane++) begin
      int slice;
      slice = block_slice(first_slice, lane);
      sum[slice] += trimmed[lane];
      seen[slice] = 1'b1;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      if (seen[slice]) begin
        accumulator[slice] = sat_signed(
            accumulator[slice] + (sum[slice] <<< (OFS_ACC_FRAC - int'(ctrl.ofs_mu))), OFS_ACC_W);
      end
    end
  endfunction

  // RESET VALUES

  // The COEF group of the specification's bank table is spelled out here, so that the model
  // does not take those values from the design's package
  localparam int REF_LEVEL_RESET_LR[LEVELS] = '{-72, -24, 24, 72};
  localparam int REF_LEVEL_RESET_SR[LEVELS] = '{-96, -32, 32, 96};
  localparam int REF_MLSE_REL_THR_RESET_LR = 20;
  localparam int REF_MLSE_REL_THR_RESET_SR = 8;
  localparam int REF_SLICER_MARGIN_RESET = 8;

  function automatic coef_grp_t ref_coef_default(variant_e variant);
    coef_grp_t coef;
    coef = '0;
    coef.ffe[(variant == VARIANT_LR) ? 3 : 1] = coef_t'(64);
    coef.feedback = (variant == VARIANT_LR) ? fb_t'(64) : fb_t'(0);
    for (int level = 0; level < LEVELS; level++)
      coef.level[level] = level_t'((variant == VARIANT_LR) ? REF_LEVEL_RESET_LR[level] :
                                                             REF_LEVEL_RESET_SR[level]);
    coef.mlse_rel_thr = 8'((variant == VARIANT_LR) ? REF_MLSE_REL_THR_RESET_LR :
                                                     REF_MLSE_REL_THR_RESET_SR);
    coef.slicer_margin = 8'(REF_SLICER_MARGIN_RESET);
    return coef;
  endfunction

  function automatic bank_t ref_bank_default(variant_e variant);
    bank_t bank;
    bank = bank_default(variant);
    bank.coef = ref_coef_default(variant);
    return bank;
  endfunction

  function automatic set_t ref_set_default(variant_e variant);
    set_t set;
    set = set_default(variant);
    set.coef = ref_coef_default(variant);
    return set;
  endfunction

  // AGC AND SIGNAL DETECT

  localparam int unsigned AGC_GATE_CLOSED = 4;  // closed count below which a block is at the eye
  localparam int unsigned AGC_SKIP_MARGIN = 4;  // skip after a step, beyond the gate delay
  localparam int unsigned AGC_IDLE_MAX = 3;

  typedef struct packed {
    logic [15:0] count;
    logic [31:0] total;
    logic [VGA_W-1:0] vga_code;
    logic signal_detect;
    logic [7:0] mean;  // of the last window
    logic [31:0] gated_total;
    logic [15:0] gated_count;
    logic [7:0] gated_mean;  // of the last gated window that ended at its length
    logic converging;
    logic rising;  // the last step was up
    logic [4:0] skip;
    logic [1:0] idle;  // cycle windows in a row in which no gated window ended
    logic gated_ended;  // a gated window ended during the present cycle window
    logic track;  // agc_track of the cycle before
  } agc_state_t;

  // The block at the gate: block n after the gate delay, and block n - 1 at the detector
  typedef struct {
    bit valid;
    int closed;
    int measure;
    ctrl_grp_t ctrl;
  } agc_gate_t;

  // Sequencer inputs of the AGC on one cycle
  typedef struct packed {
    logic run;
    logic track;
    logic fast;
  } agc_mode_t;

  function automatic agc_state_t agc_reset();
    agc_state_t state;
    state = '0;
    state.vga_code = VGA_W'(VGA_RESET);
    state.converging = 1'b1;
    return state;
  endfunction

  function automatic int agc_measure(int trimmed[], bit valid);
    int measure;
    measure = 0;
    if (!valid) return 0;
    for (int lane = 0; lane < AGC_LANES; lane++) measure += int'(abs_value(trimmed[lane]));
    return measure;
  endfunction

  // A decision down at code 0 or up at the top code is not a step
  function automatic int agc_moving(int step, logic [VGA_W-1:0] code);
    if (step < 0 && code == 0) return 0;
    if (step > 0 && code == VGA_W'(VGA_MAX)) return 0;
    return step;
  endfunction

  // One cycle of both windows. measure and ctrl are those of the block at the trim output, gate
  // the block that meets the closed count at the detector on this cycle.
  function automatic agc_state_t agc_cycle(agc_state_t state, int measure, ctrl_grp_t ctrl,
                                           agc_mode_t mode, agc_gate_t gate, int skip_cycles);
    agc_state_t next;
    longint total;
    longint mean;
    longint gated_total;
    longint gated_count;
    longint length;
    int gated_log2;
    int band;
    int step;
    bit converging;
    bit following;
    bit idle_step;
    bit enter;
    bit gated_end;
    bit restart;
    next = state;
    step = 0;
    restart = 1'b0;
    next.track = mode.track;

    // The first TRACK cycle is judged with the converging that the AGC state left, and clears it
    // for the cycles after unless it steps
    converging = state.converging && !(mode.track && !state.track);
    band = (mode.track && !state.converging) ? 2 * int'(gate.ctrl.agc_deadband) :
        int'(gate.ctrl.agc_deadband);

    // Gated window
    gated_log2 = !mode.fast ? int'(gate.ctrl.agc_window) :
        ((gate.ctrl.agc_window >= 2) ? int'(gate.ctrl.agc_window) - 2 : 0);
    length = longint'(1) <<< gated_log2;
    enter = gate.valid && gate.closed < int'(AGC_GATE_CLOSED) &&
        gate.measure > 16 * int'(gate.ctrl.sd_deassert) && !gate.ctrl.agc_ungated && state.skip == 0;
    gated_total = longint'(state.gated_total) + (enter ? longint'(gate.measure) : 0);
    gated_count = longint'(state.gated_count) + (enter ? 1 : 0);
    gated_end = enter && gated_count >= length;
    next.gated_total = 32'(gated_total);
    next.gated_count = 16'(gated_count);
    if (gated_end) begin
      restart = 1'b1;
      next.gated_ended = 1'b1;
      if (gated_count == length && gate.ctrl.agc_en && mode.run) begin
        mean = gated_total >>> (gated_log2 + int'(AGC_MEAN_SHIFT));
        if (mean > AGC_MEAN_MAX) mean = AGC_MEAN_MAX;
        next.gated_mean = 8'(mean);

        // A move started in TRACK runs on to the lowest gain that reads above the target
        following = state.converging && mode.track && state.track;
        if (following) begin
          if (mean <= int'(gate.ctrl.agc_target)) step = 1;
          else if (!state.rising ||
                   mean > int'(gate.ctrl.agc_target) + 2 * int'(gate.ctrl.agc_deadband))
            step = -1;
        end else if (mean > int'(gate.ctrl.agc_target) + band) begin
          step = -1;
        end else if (mean + band < int'(gate.ctrl.agc_target)) begin
          step = 1;
        end
        step = agc_moving(step, state.vga_code);
        if (step == 0) converging = 1'b0;
      end
    end

    // Cycle window, judged only when no gated window ends
    total = longint'(state.total) + measure;
    if (longint'(state.count) < (longint'(1) <<< ctrl.agc_window) - 1) begin
      next.count = state.count + 1;
      next.total = 32'(total);
    end else begin
      next.count = '0;
      next.total = '0;
      mean = total >>> (int'(ctrl.agc_window) + AGC_MEAN_SHIFT);
      if (mean > AGC_MEAN_MAX) mean = AGC_MEAN_MAX;
      next.mean = 8'(mean);
      band = (mode.track && !state.converging) ? 2 * int'(ctrl.agc_deadband) :
          int'(ctrl.agc_deadband);
      idle_step = 1'b0;
      if (ctrl.agc_en && mode.run && !gated_end && mean >= int'(ctrl.sd_deassert)) begin
        if (ctrl.agc_ungated) begin
          if (mean > int'(ctrl.agc_target) + int'(ctrl.agc_deadband)) step = -1;
          else if (mean + int'(ctrl.agc_deadband) < int'(ctrl.agc_target)) step = 1;
        end else if (mean > int'(ctrl.agc_target) + band) begin
          step = -1;
        end else if (mean + (mean >>> 3) + band < int'(ctrl.agc_target)) begin
          step = 1;
        end else if (state.idle == 2'(AGC_IDLE_MAX) && !state.gated_ended) begin
          idle_step = 1'b1;
          if (mean > int'(ctrl.agc_target) + int'(ctrl.agc_deadband)) step = -1;
          else if (mean + int'(ctrl.agc_deadband) < int'(ctrl.agc_target)) step = 1;
        end
        step = agc_moving(step, state.vga_code);
        restart = step != 0 && !idle_step;
      end
      next.idle = next.gated_ended ? 2'd0 :
          (state.idle == 2'(AGC_IDLE_MAX)) ? state.idle : state.idle + 2'd1;
      next.gated_ended = 1'b0;
      if (mean >= int'(ctrl.sd_assert)) next.signal_detect = 1'b1;
      else if (mean < int'(ctrl.sd_deassert)) next.signal_detect = 1'b0;
      if (state.signal_detect && !next.signal_detect) restart = 1'b1;
    end

    // Step, then the skip of the blocks captured before it
    next.converging = converging;
    if (step < 0 && state.vga_code != 0) next.vga_code = state.vga_code - 1;
    if (step > 0 && state.vga_code != VGA_W'(VGA_MAX)) next.vga_code = state.vga_code + 1;
    if (step != 0) begin
      next.converging = 1'b1;
      next.rising = step > 0;
      next.skip = 5'(skip_cycles);
    end else if (state.skip != 0) begin
      next.skip = state.skip - 1;
    end
    if (restart || gate.ctrl.agc_ungated) begin
      next.gated_total = '0;
      next.gated_count = '0;
    end
    return next;
  endfunction

  // The cycle window alone, without blocks at the gate
  function automatic agc_state_t agc_step(agc_state_t state, int measure, ctrl_grp_t ctrl,
                                          bit run = 1'b1);
    agc_gate_t gate;
    agc_mode_t mode;
    gate.valid = 1'b0;
    gate.closed = 0;
    gate.measure = 0;
    gate.ctrl = ctrl;
    mode = '{run: run, track: 1'b0, fast: 1'b0};
    return agc_cycle(state, measure, ctrl, mode, gate, 0);
  endfunction

  // FFE

  function automatic bit ffe_shape_valid(variant_e variant, shape_grp_t shape);
    return shape.ntaps >= 1 && int'(shape.ntaps) <= ntaps(variant) &&
        int'(shape.main) <= ntaps(variant) - 1;
  endfunction

  // window holds the trimmed blocks b - span .. b + span, oldest first
  function automatic void ffe_block(input int window[], input int lanes, input int span,
                                    input set_t set, output int y[]);
    int first;
    y = new[lanes];
    first = span * lanes;
    for (int k = 0; k < lanes; k++) begin
      longint acc;
      acc = 0;
      for (int j = 0; j < int'(set.shape.ntaps); j++) begin
        int index;
        index = first + k + int'(set.shape.main) - j;
        if (index >= 0 && index < window.size()) begin
          acc += longint'($signed(set.coef.ffe[j])) * window[index];
        end
      end
      y[k] = int'(sat_signed((acc + (1 << (FFE_SHIFT - 1))) >>> FFE_SHIFT, Y_W));
    end
  endfunction

  // REFERENCES

  function automatic int branch_ref(coef_grp_t coef, int previous, int current);
    int feedback;
    int level_previous;
    int level_current;
    feedback = int'($signed(coef.feedback));
    level_previous = int'($signed(coef.level[previous]));
    level_current = int'($signed(coef.level[current]));
    return level_current + ((feedback * level_previous + (1 << (FB_FRAC - 1))) >>> FB_FRAC);
  endfunction

  function automatic int threshold(coef_grp_t coef, int previous, int index);
    return (branch_ref(coef, previous, index) + branch_ref(coef, previous, index + 1)) >>> 1;
  endfunction

  // SLICER AND DFE

  // carry is the last decision of the previous block, 0 when that FFE block was invalid
  function automatic void slicer_block(input int y[], input coef_grp_t coef, input int carry,
                                       output int sym[], output int err[], output bit flag[],
                                       output bit rail[]);
    int previous;
    sym = new[y.size()];
    err = new[y.size()];
    flag = new[y.size()];
    rail = new[y.size()];
    previous = carry;
    for (int k = 0; k < y.size(); k++) begin
      int decision;
      longint distance;
      decision = 0;
      distance = -1;
      for (int t = 0; t < THRESHOLDS; t++) begin
        int th;
        th = threshold(coef, previous, t);
        if (y[k] > th) decision++;
        if (distance < 0 || abs_value(y[k] - th) < distance) distance = abs_value(y[k] - th);
      end
      sym[k]   = decision;
      err[k]   = int'(sat_signed(y[k] - branch_ref(coef, previous, decision), ERR_W));
      flag[k]  = distance < longint'(coef.slicer_margin);
      rail[k]  = y[k] == Y_LOW || y[k] == Y_HIGH;
      previous = decision;
    end
  endfunction

  // MLSE

  function automatic int branch_metric(int y, int reference);
    longint distance;
    distance = abs_value(y - reference);
    return (distance > BM_MAX) ? BM_MAX : int'(distance);
  endfunction

  // Forward-backward decisions of one 48-symbol window. Index 16 is the first core symbol.
  function automatic void mlse_window(input int y[MLSE_WINDOW], input coef_grp_t coef,
                                      output int sym[SUB_BLOCK], output bit flag[SUB_BLOCK],
                                      output int score[SUB_BLOCK][LEVELS]);
    int bm[MLSE_WINDOW][LEVELS][LEVELS];
    int forward[MLSE_WINDOW][LEVELS];
    int backward[MLSE_WINDOW][LEVELS];
    int reference[LEVELS][LEVELS];
    int core;
    core = SUB_BLOCK;

    // Branch metrics
    for (int s = 0; s < LEVELS; s++) begin
      for (int t = 0; t < LEVELS; t++) reference[s][t] = branch_ref(coef, s, t);
    end
    for (int n = 0; n < MLSE_WINDOW; n++) begin
      for (int s = 0; s < LEVELS; s++) begin
        for (int t = 0; t < LEVELS; t++) bm[n][s][t] = branch_metric(y[n], reference[s][t]);
      end
    end

    // Forward recursion from zero
    for (int n = 0; n < 2 * SUB_BLOCK; n++) begin
      for (int t = 0; t < LEVELS; t++) begin
        int best;
        best = -1;
        for (int s = 0; s < LEVELS; s++) begin
          int cost;
          cost = ((n == 0) ? 0 : forward[n-1][s]) + bm[n][s][t];
          if (best < 0 || cost < best) best = cost;
        end
        forward[n][t] = best;
      end
    end

    // Backward recursion from zero
    for (int t = 0; t < LEVELS; t++) backward[MLSE_WINDOW-1][t] = 0;
    for (int n = MLSE_WINDOW - 2; n >= core; n--) begin
      for (int s = 0; s < LEVELS; s++) begin
        int best;
        best = -1;
        for (int t = 0; t < LEVELS; t++) begin
          int cost;
          cost = bm[n+1][s][t] + backward[n+1][t];
          if (best < 0 || cost < best) best = cost;
        end
        backward[n][s] = best;
      end
    end

    // Scores and flags
    for (int i = 0; i < SUB_BLOCK; i++) begin
      int smallest;
      int second;
      smallest = -1;
      second   = -1;
      for (int t = 0; t < LEVELS; t++) begin
        int value;
        value = forward[core+i][t] + backward[core+i][t];
        score[i][t] = value;
        if (smallest < 0 || value < smallest) begin
          second   = smallest;
          smallest = value;
        end else if (second < 0 || value < second) begin
          second = value;
        end
      end
      flag[i] = (second - smallest) < int'(coef.mlse_rel_thr);
    end

    // Decisions along one minimum-cost path
    for (int i = 0; i < SUB_BLOCK; i++) begin
      int best;
      int best_level;
      best = -1;
      best_level = 0;
      for (int t = 0; t < LEVELS; t++) begin
        int value;
        value = (i == 0) ? score[0][t] : bm[core+i][sym[i-1]][t] + backward[core+i][t];
        if (best < 0 || value < best) begin
          best = value;
          best_level = t;
        end
      end
      sym[i] = best_level;
    end
  endfunction

  // Window of the sub-block starting at core symbol first of block b
  function automatic void mlse_gather(input int y_previous[], input int y_current[],
                                      input int y_next[], input int first,
                                      output int window[MLSE_WINDOW]);
    int lanes;
    lanes = y_current.size();
    for (int i = 0; i < MLSE_WINDOW; i++) begin
      int index;
      index = first - SUB_BLOCK + i;
      if (index < 0) window[i] = y_previous[lanes+index];
      else if (index >= lanes) window[i] = y_next[index-lanes];
      else window[i] = y_current[index];
    end
  endfunction

  function automatic void mlse_block(input int y_previous[], input int y_current[],
                                     input int y_next[], input coef_grp_t coef, output int sym[],
                                     output bit flag[]);
    int lanes;
    lanes = y_current.size();
    sym   = new[lanes];
    flag  = new[lanes];
    for (int first = 0; first < lanes; first += SUB_BLOCK) begin
      int window[MLSE_WINDOW];
      int core_sym[SUB_BLOCK];
      bit core_flag[SUB_BLOCK];
      int score[SUB_BLOCK][LEVELS];
      mlse_gather(y_previous, y_current, y_next, first, window);
      mlse_window(window, coef, core_sym, core_flag, score);
      for (int i = 0; i < SUB_BLOCK; i++) begin
        sym[first+i]  = core_sym[i];
        flag[first+i] = core_flag[i];
      end
    end
  endfunction

  // DECODE

  // bits[j] is the 2-bit symbol of output lane j
  function automatic void decode_block(input int sym[], input bit flag[], input ctrl_grp_t ctrl,
                                       input int sym_carry, input bit flag_carry,
                                       input bit with_flags, output int bits[], output bit rel[]);
    int lanes;
    int previous_sym;
    bit previous_flag;
    lanes = sym.size();
    bits = new[lanes];
    rel = new[lanes];
    previous_sym = sym_carry;
    previous_flag = flag_carry;
    for (int k = 0; k < lanes; k++) begin
      int level;
      logic [1:0] gray;
      bit unreliable;
      int lane;
      level = ctrl.precode_en ? (sym[k] + previous_sym) % LEVELS : sym[k];
      unreliable = with_flags && (ctrl.precode_en ? (flag[k] | previous_flag) : flag[k]);
      gray = gray_bits(sym_t'(level));
      if (ctrl.bit_swap) gray = {gray[0], gray[1]};
      lane = ctrl.lane_rev ? lanes - 1 - k : k;
      bits[lane] = int'(gray);
      rel[lane] = unreliable;
      previous_sym = sym[k];
      previous_flag = flag[k];
    end
  endfunction

  // CLOCK RECOVERY

  typedef enum logic [1:0] {
    SIDE_NONE  = 2'd0,
    SIDE_LATE  = 2'd1,
    SIDE_EARLY = 2'd2
  } side_e;

  // coef is the set the slicer read for the block, so h is the tap it used. scale is cdr_scale
  // on the cycle the block is at the loop filter input. SR leaves out the second sum while it
  // is 0, and LR uses it always.
  function automatic int pd_sum(variant_e variant, int sym[], int err[], bit rail[],
                                coef_grp_t coef, bit scale);
    longint sum;
    longint g_sum;
    longint feedback;
    sum = 0;
    g_sum = 0;
    feedback = longint'($signed(coef.feedback));
    for (int k = PD_FIRST; k < sym.size(); k++) begin
      if (rail[k] || rail[k-1]) continue;
      sum += longint'(err[k]) * symbol_value(sym[k-1]) - longint'(err[k-1]) * symbol_value(sym[k]);
      g_sum += longint'(err[k-1]) * symbol_value(sym[k-1]);
    end
    if (variant != VARIANT_LR && !scale) return int'(sum);
    return int'(sum - ((feedback * g_sum + (1 << (FB_FRAC - 1))) >>> FB_FRAC));
  endfunction

  // Closed count c: lanes 0 to 15 whose error magnitude exceeds eye_thr
  function automatic int closed_count(int err[], int threshold);
    int count;
    count = 0;
    for (int lane = 0; lane < EYE_LANES; lane++) begin
      if (abs_value(err[lane]) > threshold) count++;
    end
    return count;
  endfunction

  // sh(x, K) = floor(x * 2^(16 - K))
  function automatic longint loop_shift(longint value, int gain);
    if (gain <= LOOP_GAIN_ONE) return value <<< (LOOP_GAIN_ONE - gain);
    return value >>> (gain - LOOP_GAIN_ONE);
  endfunction

  // The detector is negative when sampling late
  function automatic side_e side_of(longint sum);
    if (sum < 0) return SIDE_LATE;
    if (sum > 0) return SIDE_EARLY;
    return SIDE_NONE;
  endfunction

  // SLIP TRAIN

  localparam int REF_SLIP_TRAIN = 1024;  // cycles within which a slip continues a train

  // K, A, S and G of the clock recovery. An updating slip is an unmasked slip of a block whose
  // set is not in manual mode. The DSP reset leaves no train (count 0, age saturated).
  typedef struct packed {
    logic [1:0] count;  // K, slips in the train, 2 for two or more
    logic aided;  // A, a slip of the train has stepped f
    side_e side;  // S, side of the last slip of the train
    logic [10:0] age;  // G, cycles since that slip, saturating at REF_SLIP_TRAIN
  } slip_train_t;

  function automatic slip_train_t slip_train_reset();
    slip_train_t train;
    train.count = '0;
    train.aided = 1'b0;
    train.side  = SIDE_EARLY;
    train.age   = 11'(REF_SLIP_TRAIN);
    return train;
  endfunction

  function automatic bit train_live(slip_train_t train);
    return train.count != 0 && int'(train.age) < REF_SLIP_TRAIN;
  endfunction

  function automatic bit train_continues(slip_train_t train, side_e side);
    return train_live(train) && (train.aided || train.side == side);
  endfunction

  // In service a slip steps f only with lock 0 on a train that it continues, from the train's
  // third slip on or once the train has stepped f. An isolated false slip of a level step and a
  // pair of them never move f.
  function automatic bit service_holds_aid(slip_train_t train, side_e side, bit service,
                                           bit locked);
    if (!service) return 1'b0;
    return locked || !train_continues(train, side) || !(train.aided || train.count == 2'd2);
  endfunction

  // A live train that has stepped f or holds two slips keeps a window in service from a ramp
  function automatic bit train_holds_escape(slip_train_t train);
    return train_live(train) && (train.aided || train.count == 2'd2);
  endfunction

  // One edge of the train state, with the updating slip of the cycle (if any) and whether it
  // stepped f. The clears of a gain change (the edge the level hold loads on), a rise of lock
  // and the start of a ramp read the state before the edge and give way to an updating slip.
  function automatic slip_train_t slip_train_step(slip_train_t train, bit updating, side_e side,
                                                  bit stepped, bit gain_change, bit lock_rise,
                                                  bit ramp_start);
    slip_train_t next;
    next = train;
    if (updating) begin
      next.side = side;
      next.age  = 11'd1;
      if (train_continues(train, side)) begin
        next.count = 2'd2;
        next.aided = train.aided || stepped;
      end else begin
        next.count = 2'd1;
        next.aided = stepped;
      end
      return next;
    end
    if (int'(train.age) < REF_SLIP_TRAIN) next.age = train.age + 1;
    if ((gain_change || ramp_start) && !train.aided) next.count = '0;
    if ((gain_change && train.aided) || lock_rise) next.aided = 1'b0;
    return next;
  endfunction

  localparam int unsigned FREQ_ACC_W = FREQ_W + FREQ_ACC_FRAC;
  localparam int unsigned INTEGRAL_ONE = FREQ_ACC_FRAC + LOOP_GAIN_ONE;  // i = pd_in << (31 - ki)

  typedef struct packed {
    logic [THETA_W-1:0] theta;
    logic signed [FREQ_ACC_W-1:0] integrator;  // F
    logic signed [FREQ_W-1:0] freq;  // f, F rounded, kept with F
  } loop_state_t;

  // f = (F + 2^14) >>> 15
  function automatic longint freq_of(longint integrator);
    return (integrator + (longint'(1) <<< (FREQ_ACC_FRAC - 1))) >>> FREQ_ACC_FRAC;
  endfunction

  localparam int unsigned EYE_HISTORY = CDR_EYE_BLOCKS - 1;  // closed counts kept besides block n

  // Eye sum, eye state and the open-run classifier
  typedef struct packed {
    logic [EYE_HISTORY-1:0][EYE_COUNT_W-1:0] counts;  // c of the last seven blocks, newest first
    logic [EYE_SUM_W-1:0] count_sum;  // their sum
    logic [2:0] fill;  // blocks taken in, saturating at seven
    logic [CDR_EYE_LAG-1:0][PD_W-1:0] delay;  // pd_in of the last four blocks, newest first
    logic eye;
    logic pending;
    side_e exit_side;  // of the last open run
    logic signed [PD_W+1:0] entry_sum;
    logic [1:0] entry_count;
    logic [CDR_SIDE_BLOCKS-1:0][PD_W-1:0] tail;  // pd_d of the run, newest first, 0 before it
    side_e snapshot;  // exit side noted in the current open run
  } run_state_t;

  function automatic longint tail_sum(run_state_t state);
    longint sum;
    sum = 0;
    for (int block = 0; block < CDR_SIDE_BLOCKS; block++) begin
      sum += longint'($signed(state.tail[block]));
    end
    return sum;
  endfunction

  // One block n taken in, with its pd_in and closed count c. The classified block is n - 4.
  // late and early are the slips judged on it, before masking. The seven stored counts keep the
  // eye_thr of their own blocks, so a commit of eye_thr reaches W over the next eight blocks.
  function automatic run_state_t run_step(input run_state_t state, input int pd_in,
                                          input int closed, input ctrl_grp_t ctrl,
                                          output bit late, output bit early);
    run_state_t next;
    bit eye;
    bit judge;
    int window;
    int delayed;
    side_e entry;
    next  = state;
    late  = 1'b0;
    early = 1'b0;
    judge = 1'b0;

    // Eye sum and delay
    window = int'(state.count_sum) + closed;
    delayed = int'($signed(state.delay[CDR_EYE_LAG-1]));
    next.count_sum = EYE_SUM_W'(window - int'(state.counts[EYE_HISTORY-1]));
    for (int block = EYE_HISTORY - 1; block > 0; block--) begin
      next.counts[block] = state.counts[block-1];
    end
    next.counts[0] = EYE_COUNT_W'(closed);
    for (int block = CDR_EYE_LAG - 1; block > 0; block--) next.delay[block] = state.delay[block-1];
    next.delay[0] = PD_W'(pd_in);
    if (int'(state.fill) < EYE_HISTORY) next.fill = state.fill + 1;

    // Eye state, once the sum holds eight blocks
    eye = state.eye;
    if (int'(state.fill) == EYE_HISTORY) begin
      if (window < int'(ctrl.eye_open)) eye = 1'b1;
      else if (window > int'(ctrl.eye_closed)) eye = 1'b0;
    end
    next.eye = eye;

    case ({
      state.eye, eye
    })
      2'b01: begin
        next.entry_sum = delayed;
        next.entry_count = 2'd1;
        next.pending = state.exit_side != SIDE_NONE;
        next.tail = '0;
        next.tail[0] = PD_W'(delayed);
        next.snapshot = side_of(delayed);
      end
      2'b11: begin
        if (int'(state.entry_count) < CDR_SIDE_BLOCKS) begin
          next.entry_sum   = state.entry_sum + delayed;
          next.entry_count = state.entry_count + 1;
          if (state.pending && int'(next.entry_count) == CDR_SIDE_BLOCKS) begin
            judge = 1'b1;
            next.pending = 1'b0;
          end
        end
        for (int block = CDR_SIDE_BLOCKS - 1; block > 0; block--) begin
          next.tail[block] = state.tail[block-1];
        end
        next.tail[0] = PD_W'(delayed);
        if (window < int'(ctrl.eye_open)) next.snapshot = side_of(tail_sum(next));
      end
      2'b10: begin
        if (state.pending) begin
          judge = 1'b1;
          next.pending = 1'b0;
        end
        next.exit_side = state.snapshot;
      end
      default: ;
    endcase

    if (judge) begin
      entry = side_of(longint'(next.entry_sum));
      late  = state.exit_side == SIDE_LATE && entry == SIDE_EARLY;
      early = state.exit_side == SIDE_EARLY && entry == SIDE_LATE;
    end
    return next;
  endfunction

  // One loop filter update; ramp is r, late and early the unmasked slips of the block, aid_held
  // the service gate of the aid on the cycle it was at the loop filter input
  function automatic loop_state_t loop_step(input loop_state_t state, input int pd_in,
                                            input longint ramp, input bit late, input bit early,
                                            input set_t set, input bit aid_held);
    loop_state_t next;
    longint theta;
    longint integrator;
    longint proportional;
    longint integral;
    longint aid;
    longint limit;
    longint freq_limit;
    next = state;
    theta = longint'(state.theta);
    integrator = longint'(state.integrator);

    // Manual phase
    if (set.ctrl.cdr_manual) begin
      logic signed [PI_W-1:0] distance;
      distance = $signed(set.ctrl.manual_code - state.theta[THETA_W-1:PHASE_FRAC]);
      if (distance > 0) theta += longint'(1) <<< PHASE_FRAC;
      else if (distance < 0) theta -= longint'(1) <<< PHASE_FRAC;
      next.theta = THETA_W'(theta);
      next.freq  = FREQ_W'(freq_of(integrator));
      return next;
    end

    limit = longint'(set.gear.pmax) <<< PMAX_SHIFT;
    proportional = clamp(loop_shift(pd_in, int'(set.gear.kp)) + ramp, -limit, limit);
    integral = longint'(pd_in) <<< (INTEGRAL_ONE - int'(set.gear.ki));
    aid = 0;
    if (set.gear.faid_en && !aid_held) begin
      if (late) aid = -(longint'(set.gear.faid_step) <<< (FAID_SHIFT + FREQ_ACC_FRAC));
      else if (early) aid = longint'(set.gear.faid_step) <<< (FAID_SHIFT + FREQ_ACC_FRAC);
    end
    freq_limit = longint'(FREQ_MAX) <<< FREQ_ACC_FRAC;
    next.theta = THETA_W'(theta + freq_of(integrator) + proportional);
    next.integrator = FREQ_ACC_W'(clamp(integrator + integral + aid, -freq_limit, freq_limit));
    next.freq = FREQ_W'(freq_of(longint'(next.integrator)));
    return next;
  endfunction

  // Totals of one finished lock window and the set of its last block
  typedef struct packed {
    logic signed [47:0] pd_total;
    logic [23:0] closed_total;
    logic [7:0] slips;
    logic tag;
  } lock_window_t;

  typedef struct packed {
    logic [15:0] count;
    logic signed [47:0] pd_total;
    logic [23:0] closed_total;
    logic [7:0] slips;
    logic signed [FREQ_W-1:0] freq_judged;  // f on the previous judging cycle
    logic [2:0] good_run;
    logic lock;
  } lock_state_t;

  // One block taken in; done is set on the last block of a window
  function automatic lock_state_t lock_accumulate(input lock_state_t state, input int pd_in,
                                                  input int closed, input bit slip,
                                                  input ctrl_grp_t ctrl,
                                                  output lock_window_t window, output bit done);
    lock_state_t next;
    int slips;
    next = state;
    window.pd_total = 48'(longint'(state.pd_total) + pd_in);
    window.closed_total = state.closed_total + 24'(closed);
    slips = int'(state.slips) + int'(slip);
    window.slips = 8'((slips > SLIPS_MAX) ? SLIPS_MAX : slips);
    window.tag = 1'b0;
    done = longint'(state.count) >= (longint'(1) <<< ctrl.lock_window) - 1;
    if (done) begin
      next.count = '0;
      next.pd_total = '0;
      next.closed_total = '0;
      next.slips = '0;
    end else begin
      next.count = state.count + 1;
      next.pd_total = window.pd_total;
      next.closed_total = window.closed_total;
      next.slips = window.slips;
    end
    return next;
  endfunction

  // Mean closed lanes of a window in 1/16 lane
  function automatic longint window_closed(lock_window_t window, ctrl_grp_t ctrl);
    return (longint'(window.closed_total) <<< 4) >>> ctrl.lock_window;
  endfunction

  // Judging cycle of a window; freq is f on that cycle
  function automatic lock_state_t lock_judge(input lock_state_t state, input lock_window_t window,
                                             input int freq, input ctrl_grp_t ctrl);
    lock_state_t next;
    longint mean;
    longint closed;
    longint drift;
    bit good;
    bit bad;
    next = state;
    mean = abs_value(longint'(window.pd_total)) >>> ctrl.lock_window;
    closed = window_closed(window, ctrl);
    drift = abs_value(longint'(freq) - longint'(state.freq_judged));
    good = window.slips == 0 && closed <= longint'(ctrl.lock_eye_thr) &&
        mean <= longint'(ctrl.lock_pd_thr) && drift <= longint'(ctrl.lock_f_thr);
    bad = int'(window.slips) >= int'(ctrl.lol_slips) || closed > longint'(ctrl.lock_eye_thr) ||
        mean > longint'(ctrl.lol_pd_thr) || drift > longint'(ctrl.lol_f_thr);
    next.freq_judged = FREQ_W'(freq);
    if (bad) begin
      next.lock = 1'b0;
      next.good_run = '0;
    end else if (good) begin
      if (state.good_run != '1) next.good_run = state.good_run + 1;
      if (int'(next.good_run) >= int'(ctrl.lock_good) + 1) next.lock = 1'b1;
    end else begin
      next.good_run = '0;
    end
    return next;
  endfunction

  // A window with the eye closed on average and no slip calls for an escape ramp
  function automatic bit escape_wanted(lock_window_t window, set_t set);
    return set.gear.faid_en && !set.ctrl.cdr_manual && set.ctrl.esc_step != 0 &&
        window.slips == 0 && window_closed(window, set.ctrl) > longint'(set.ctrl.lock_eye_thr);
  endfunction

  // Level hold of the escape and the adaptation, CDR_LEVEL_HOLD of 2^4 cycle windows
  localparam int unsigned LEVEL_HOLD_W = 20;
  localparam int unsigned REF_LEVEL_HOLD_SHIFT = 4;

  // Inside the level hold in service the taps and the feedback tap hold, and the levels step by
  // mu_level less ADAPT_LEVEL_CATCHUP, but never by a smaller mu than min(mu_level, 2)
  function automatic ctrl_grp_t level_catchup_ctrl(ctrl_grp_t ctrl);
    ctrl_grp_t result = ctrl;
    int catchup = int'(ADAPT_LEVEL_CATCHUP);
    result.hold_tap = '1;
    result.hold_fb = 1'b1;
    if (int'(ctrl.mu_level) >= 2 * catchup) result.mu_level = 4'(int'(ctrl.mu_level) - catchup);
    else if (int'(ctrl.mu_level) > catchup) result.mu_level = 4'(catchup);
    return result;
  endfunction

  // The count on the next edge. load is a change of vga_code or a fall of lock on the edge
  // before, and window the agc_window of the block at the loop filter input.
  function automatic logic [LEVEL_HOLD_W-1:0] level_hold_step(logic [LEVEL_HOLD_W-1:0] hold,
                                                               bit load, int window);
    if (load) return LEVEL_HOLD_W'(longint'(1) <<< (window + REF_LEVEL_HOLD_SHIFT));
    return (hold != 0) ? hold - 1 : hold;
  endfunction

  // In service a window judged in lock, inside the level hold or on a holding slip train starts
  // no ramp
  function automatic bit escape_held(bit service, bit locked, logic [LEVEL_HOLD_W-1:0] hold,
                                     bit train_hold);
    return service && (locked || hold != 0 || train_hold);
  endfunction

  typedef struct packed {
    logic on;
    logic tag;
    logic [7:0] applied;  // blocks the ramp has applied to, saturating
    logic [5:0] mask;  // cycles of slip masking left after a ramp
  } ramp_state_t;

  // One block at the loop filter input; eye is E after the block. Returns r.
  function automatic longint ramp_step(input ramp_state_t state, input bit tag, input set_t set,
                                       input bit taken, input bit eye,
                                       output ramp_state_t next);
    bit stop;
    next = state;
    if (!state.on) begin
      if (state.mask != 0) next.mask = state.mask - 1;
      return 0;
    end
    stop = tag != state.tag || set.ctrl.cdr_manual || !set.gear.faid_en ||
        (taken && eye && int'(state.applied) >= CDR_ESCAPE_DELAY);
    if (stop) begin
      next.on = 1'b0;
      next.mask = 6'(CDR_ESCAPE_DELAY);
      return 0;
    end
    if (!taken) return 0;
    if (state.applied != '1) next.applied = state.applied + 1;
    return longint'(set.ctrl.esc_step) <<< PMAX_SHIFT;
  endfunction

  // INDEPENDENT VITERBI CHECK

  // Plain forward Viterbi over one MLSE window, used to cross-check the forward-backward model
  class stg_ref_viterbi;
    int reference[LEVELS][LEVELS];

    function void load(coef_grp_t coef);
      for (int s = 0; s < LEVELS; s++) begin
        for (int t = 0; t < LEVELS; t++) reference[s][t] = branch_ref(coef, s, t);
      end
    endfunction

    // Least cost over the window among paths with symbol n in allowed[n]
    function int min_cost(int y[MLSE_WINDOW], bit [LEVELS-1:0] allowed[MLSE_WINDOW]);
      int cost [LEVELS];
      int next [LEVELS];
      int best;
      for (int t = 0; t < LEVELS; t++) cost[t] = 0;
      for (int n = 0; n < MLSE_WINDOW; n++) begin
        for (int t = 0; t < LEVELS; t++) begin
          next[t] = -1;
          if (!allowed[n][t]) continue;
          for (int s = 0; s < LEVELS; s++) begin
            int value;
            if (cost[s] < 0) continue;
            value = cost[s] + branch_metric(y[n], reference[s][t]);
            if (next[t] < 0 || value < next[t]) next[t] = value;
          end
        end
        cost = next;
      end
      best = -1;
      for (int t = 0; t < LEVELS; t++)
      if (cost[t] >= 0 && (best < 0 || cost[t] < best)) best = cost[t];
      return best;
    endfunction

    // Survivor traceback from the best final state, lowest index on ties
    function void decide(input int y[MLSE_WINDOW], output int path[MLSE_WINDOW], output int cost);
      int metric[LEVELS];
      int next[LEVELS];
      int survivor[MLSE_WINDOW][LEVELS];
      int state;
      for (int t = 0; t < LEVELS; t++) metric[t] = 0;
      for (int n = 0; n < MLSE_WINDOW; n++) begin
        for (int t = 0; t < LEVELS; t++) begin
          next[t] = -1;
          survivor[n][t] = 0;
          for (int s = 0; s < LEVELS; s++) begin
            int value;
            value = metric[s] + branch_metric(y[n], reference[s][t]);
            if (next[t] < 0 || value < next[t]) begin
              next[t] = value;
              survivor[n][t] = s;
            end
          end
        end
        metric = next;
      end
      state = 0;
      for (int t = 1; t < LEVELS; t++) if (metric[t] < metric[state]) state = t;
      cost = metric[state];
      for (int n = MLSE_WINDOW - 1; n >= 0; n--) begin
        path[n] = state;
        state   = survivor[n][state];
      end
    endfunction

    // Checks one window of forward-backward results; returns an empty string when consistent
    function string check_window(input int y[MLSE_WINDOW], input coef_grp_t coef,
                                 input int sym[SUB_BLOCK], input bit flag[SUB_BLOCK],
                                 output bit disagree);
      bit [LEVELS-1:0] allowed[MLSE_WINDOW];
      int path[MLSE_WINDOW];
      int best;
      int constrained;
      load(coef);
      decide(y, path, best);
      disagree = 1'b0;
      for (int i = 0; i < SUB_BLOCK; i++) begin
        if (path[SUB_BLOCK+i] != sym[i]) disagree = 1'b1;
      end

      // The decided core must lie on a minimum-cost path
      for (int n = 0; n < MLSE_WINDOW; n++) allowed[n] = '1;
      for (int i = 0; i < SUB_BLOCK; i++) allowed[SUB_BLOCK+i] = LEVELS'(1 << sym[i]);
      constrained = min_cost(y, allowed);
      if (constrained != best) begin
        return $sformatf("decided core costs %0d, Viterbi path costs %0d", constrained, best);
      end

      // Flags from per-symbol constrained minima
      for (int i = 0; i < SUB_BLOCK; i++) begin
        int score[LEVELS];
        int smallest;
        int second;
        for (int n = 0; n < MLSE_WINDOW; n++) allowed[n] = '1;
        for (int t = 0; t < LEVELS; t++) begin
          allowed[SUB_BLOCK+i] = LEVELS'(1 << t);
          score[t] = min_cost(y, allowed);
        end
        smallest = -1;
        second   = -1;
        for (int t = 0; t < LEVELS; t++) begin
          if (smallest < 0 || score[t] < smallest) begin
            second   = smallest;
            smallest = score[t];
          end else if (second < 0 || score[t] < second) begin
            second = score[t];
          end
        end
        if (smallest != best) begin
          return $sformatf("core symbol %0d: least constrained cost %0d, window minimum %0d", i,
                           smallest, best);
        end
        if (flag[i] != ((second - smallest) < int'(coef.mlse_rel_thr))) begin
          return $sformatf(
              "core symbol %0d: flag %0d, score gap %0d, threshold %0d",
              i,
              flag[i],
              second - smallest,
              coef.mlse_rel_thr
          );
        end
      end
      return "";
    endfunction
  endclass

  // ADAPTATION

`include "stg_ref_adapt.svh"

  // BRING-UP SEQUENCER

`include "stg_ref_seq.svh"

  // TOP-LEVEL MODEL

  localparam int STATUS_HISTORY = 1024;  // edges of status kept for snapshot checks
  localparam int JUDGED_HISTORY = 256;  // lock windows kept for the tests

  // One judged lock window
  typedef struct {
    longint judged_edge;
    int slips;
    longint closed;
    longint mean;
    bit lock;
  } lock_report_t;

  // Loop and AGC state after one edge, as a snapshot would capture it
  typedef struct packed {
    logic [PI_W-1:0] pi_code;
    logic signed [FREQ_W-1:0] freq;
    logic lock;
    logic [VGA_W-1:0] vga_code;
    logic signal_detect;
  } snap_state_t;

  // One block on its way through the model pipeline
  class stg_ref_block;
    bit tag;
    bit valid;
    int first_slice;
    int adc[];
    int trimmed[];
    bit ffe_valid;
    int y[];
    bit slicer_valid;
    int slicer_sym[];
    int slicer_err[];
    bit slicer_flag[];
    bit slicer_rail[];
    bit mlse_valid;
    int mlse_sym[];
    bit mlse_flag[];
    bit source_valid;  // the decode source selected by this block's set
    int source_sym[];
    bit source_flag[];
    bit out_valid;
    int out_bits[];
    bit out_rel[];
    int pd_sums[2];  // pd_sum with cdr_scale 0 and 1, 0 for an invalid slicer block
    int pd_in;  // the one selected at the loop filter input

    function new(int lanes);
      adc = new[lanes];
      trimmed = new[lanes];
      y = new[lanes];
      slicer_sym = new[lanes];
      slicer_err = new[lanes];
      slicer_flag = new[lanes];
      slicer_rail = new[lanes];
      mlse_sym = new[lanes];
      mlse_flag = new[lanes];
      source_sym = new[lanes];
      source_flag = new[lanes];
      out_bits = new[lanes];
      out_rel = new[lanes];
    endfunction
  endclass

`include "stg_ref_mon.svh"

  // The testbench calls step() once per clk_dsp edge with rst_dsp_n high, giving the values the
  // input register captures on that edge and the flip observation sampled on the same edge, and
  // dsp_reset() on every edge with rst_dsp_n low. The exp_ fields then hold the outputs the DUT
  // shows after that edge.
  class stg_ref_model #(
      int unsigned LANES = 160,
      variant_e VARIANT = VARIANT_LR
  );
    // Signed, so that block numbers before the reset come out negative
    localparam int SPAN = int'(ffe_span(VARIANT, LANES));
    localparam int LAT_DATA = int'(lat_data(VARIANT, LANES));
    localparam int LAT_CDR = int'(lat_loop(VARIANT, LANES));
    localparam int OFS_DELAY = 3;  // block b + 3 sees the update from block b
    localparam int AGC_DELAY = int'(LAT_IN + LAT_TRIM);
    localparam int AGC_GATE_DELAY = (VARIANT == VARIANT_SR) ? 7 : ((LANES == 16) ? 9 : 8);

    // Capture edges, after the input edge of block b, at which a stage reads the set of block b
    localparam int FFE_READ = SPAN - 1 + int'(LAT_IN + LAT_TRIM);
    localparam int SLICER_READ = int'(LAT_IN + LAT_TRIM + lat_ffe(VARIANT, LANES));
    localparam int MLSE_READ = SLICER_READ;
    localparam int ADAPT_RUN_AT = SLICER_READ + int'(LAT_SLICER);  // edge ending the run cycle
    localparam int ADAPT_AT = ADAPT_RUN_AT + int'(LAT_ADAPT);  // edge of the update write

    // DSP-side state
    set_t sets[2];
    bit work_tag;
    longint index;  // blocks captured since the DSP reset
    stg_ref_block blocks[longint];
    stg_ref_block idle;
    longint accumulator[SLICES];
    int offset_history[longint][SLICES];
    agc_state_t agc;
    loop_state_t loop;
    lock_state_t lock;
    run_state_t run;
    slip_train_t train;
    longint slips_aided;  // slips that stepped f
    ramp_state_t ramp;
    bit judge_due;  // a window ended on the edge before
    lock_window_t judge_window;
    set_t judge_set;
    logic [LEVEL_HOLD_W-1:0] level_hold;
    logic [VGA_W-1:0] vga_cycle;  // vga_code in the cycle the step ends
    logic [VGA_W-1:0] vga_last;  // and in the cycle before
    bit lock_fell;  // on the edge before

    // The block at the loop filter input in the cycle before, as the loop filter takes it
    bit front_taken;
    int front_pd_in;
    int front_closed;
    bit front_late;  // slips after masking
    bit front_early;
    bit front_aid_held;
    longint front_ramp;
    set_t front_set;
    bit front_tag;
    stg_ref_mon #(LANES, VARIANT) mon;
    longint last_tag_block[2];
    bit strict_epoch;

    // Adaptation
    stg_ref_adapt #(VARIANT) adapt;
    bit adapt_run;  // the engine's adapt_run input in the cycle ending with the next edge
    bit run_history[longint];
    bit catchup_history[longint];  // levels alone adapt, with the catch-up step
    bit converging_cycle;  // the AGC's converging in this cycle
    longint bound_checks;
    longint bound_hits;
    bit adapt_logging;
    adapt_event_t adapt_log[$];
    longint flip_edge;  // step of the last flip
    set_t flip_set;  // working set as the last flip installed it

    // Configuration side
    bank_words_t bank_words[2];
    ctrl_words_t ctrl_words;
    bit pending;
    group_mask_t pending_mask;
    set_t pending_set;

    // Expected outputs after the last edge
    logic [2*LANES-1:0] exp_rx_data;
    logic exp_rx_valid;
    logic [LANES-1:0] exp_rx_reliability;
    logic [PI_W-1:0] exp_pi_code;
    logic [VGA_W-1:0] exp_vga_code;
    logic [CTLE_W-1:0] exp_ctle_code;
    logic exp_in_tag;
    logic exp_lock;
    logic exp_signal_detect;
    int slip_count;
    string errors[$];

    // Sequencer and the inputs it drives, as seen on the cycle they are used
    stg_ref_seq seq;
    bit cdr_hold;
    bit cdr_scale;
    bit cdr_service;
    bit agc_run;
    bit agc_track;
    bit agc_fast;

    // Clock-recovery events since the DSP reset
    longint slips_late;
    longint slips_early;
    longint slips_masked;
    longint ramps;
    longint ramps_held;  // windows that wanted a ramp inside the level hold
    longint lock_rises;
    longint lock_falls;
    longint last_slip_index;
    longint last_lock_change;
    snap_state_t status[longint];  // state after each edge, for the snapshot
    lock_report_t judged[$];

    function new();
      mon  = new();
      seq  = new(VARIANT);
      idle = new(LANES);
      strict_epoch = 1'b1;
      cdr_hold = 1'b0;
      cdr_scale = 1'b0;
      cdr_service = 1'b0;
      agc_run = 1'b1;
      agc_track = 1'b0;
      agc_fast = 1'b0;
      adapt = new();
      adapt_run = 1'b1;
      adapt_logging = 1'b0;
      flip_edge = -1;
      bound_checks = 0;
      bound_hits = 0;
      apb_reset();
      dsp_reset();
    endfunction

    // RESETS

    function void dsp_reset();
      sets[0] = ref_set_default(VARIANT);
      sets[1] = ref_set_default(VARIANT);
      work_tag = 1'b0;
      index = 0;
      blocks.delete();
      offset_history.delete();
      adapt.reset();
      run_history.delete();
      catchup_history.delete();
      for (int slice = 0; slice < SLICES; slice++) accumulator[slice] = 0;
      agc = agc_reset();
      loop = '0;
      lock = '0;
      run = '0;
      train = slip_train_reset();
      slips_aided = 0;
      ramp = '0;
      judge_due = 1'b0;
      level_hold = '0;
      vga_cycle = agc.vga_code;
      vga_last = agc.vga_code;
      lock_fell = 1'b0;
      front_taken = 1'b0;
      front_pd_in = 0;
      front_closed = 0;
      front_late = 1'b0;
      front_early = 1'b0;
      front_aid_held = 1'b0;
      front_ramp = 0;
      front_set = sets[0];
      front_tag = 1'b0;
      slip_count = 0;
      slips_late = 0;
      slips_early = 0;
      slips_masked = 0;
      ramps = 0;
      ramps_held = 0;
      lock_rises = 0;
      lock_falls = 0;
      last_slip_index = -1;
      last_lock_change = -1;
      status.delete();
      judged.delete();
      last_tag_block[0] = -longint'(HISTORY);
      last_tag_block[1] = -longint'(HISTORY);
      pending = 1'b0;
      exp_rx_data = '0;
      exp_rx_valid = 1'b0;
      exp_rx_reliability = '0;
      exp_pi_code = '0;
      exp_vga_code = agc.vga_code;
      exp_ctle_code = sets[0].ctrl.ctle_code;
      exp_in_tag = 1'b0;
      exp_lock = 1'b0;
      exp_signal_detect = 1'b0;
      mon.dsp_reset();
      seq.reset();
    endfunction

    function void apb_reset();
      bank_t bank;
      bank = ref_bank_default(VARIANT);
      bank_words[0] = bank_to_words(bank, VARIANT);
      bank_words[1] = bank_to_words(bank, VARIANT);
      ctrl_words = ctrl_to_words(ctrl_default(VARIANT));
    endfunction

    // CONFIGURATION TRANSACTIONS

    // An accepted APB write; addresses outside the banks and the shadow are ignored
    function void apb_write(logic [ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strobe);
      int word;
      logic [31:0] keep;
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        keep[8*byte_index+:8] = {8{strobe[byte_index]}};
      end
      word = int'(addr[ADDR_W-1:2]);
      if (addr >= REG_BANK0 && addr < REG_BANK1) begin
        word -= int'(REG_BANK0 >> 2);
        bank_words[0][word] =
            merge_word(bank_words[0][word], data, keep & bank_field_mask(VARIANT) [word]);
      end else if (addr >= REG_BANK1 && addr < REG_CTRL) begin
        word -= int'(REG_BANK1 >> 2);
        bank_words[1][word] =
            merge_word(bank_words[1][word], data, keep & bank_field_mask(VARIANT) [word]);
      end else if (addr >= REG_CTRL && word - int'(REG_CTRL >> 2) < CTRL_WORDS) begin
        word -= int'(REG_CTRL >> 2);
        ctrl_words[word] = merge_word(ctrl_words[word], data, keep & ctrl_field_mask() [word]);
      end
    endfunction

    function logic [31:0] merge_word(logic [31:0] target, logic [31:0] data, logic [31:0] enable);
      return (target & ~enable) | (data & enable);
    endfunction

    // An accepted COMMIT write; the copy is taken now because the bank and shadow are locked
    function void commit_accepted(group_mask_t mask, bit bank_select);
      bank_t bank;
      bank = bank_from_words(bank_words[bank_select], VARIANT);
      pending_set.coef = bank.coef;
      pending_set.shape = bank.shape;
      pending_set.mlse = bank.mlse;
      pending_set.gear = bank.gear;
      pending_set.ctrl = ctrl_from_words(ctrl_words);
      pending_mask = mask;
      if (VARIANT == VARIANT_SR) pending_mask[GRP_MLSE] = 1'b0;
      pending = 1'b1;
    endfunction

    function void sequencer_commit(group_mask_t mask, gear_grp_t gear, bit mlse_enable);
      pending_set = sets[work_tag];
      pending_set.gear = gear;
      pending_set.mlse.enable = mlse_enable;
      pending_mask = mask & ((1 << GRP_GEAR) | (1 << GRP_MLSE));
      if (VARIANT == VARIANT_SR) pending_mask[GRP_MLSE] = 1'b0;
      pending = 1'b1;
    endfunction

    // A commit that ends without a flip (aborted or cancelled)
    function void commit_dropped();
      pending = 1'b0;
    endfunction

    function void apply_flip();
      bit tag;
      bit sequencer;
      int epoch_bits;
      set_t fresh;
      group_mask_t mask;
      tag = !work_tag;
      epoch_bits = (int'(sets[work_tag].ctrl.epoch_log2) > EPOCH_MIN) ?
          int'(sets[work_tag].ctrl.epoch_log2) : EPOCH_MIN;

      // A sequencer request and a granted software commit are never outstanding together
      sequencer = seq.owns_flip(index);
      fresh = pending_set;
      mask = pending_mask;
      if (sequencer) begin
        seq.flip_at = index;
        seq.commit_set(sets[work_tag], fresh, mask);
      end else if (!pending) begin
        errors.push_back($sformatf("block %0d: flip without a pending commit", index));
      end else if (!seq.sw_granted || !seq_abort_state(seq.cycle_state) || seq.abort_edge == index) begin
        errors.push_back($sformatf("block %0d: software flip without a grant, sequencer in %s", index,
                                   seq.cycle_state.name()));
      end
      if (index - last_tag_block[tag] < LAT_DATA) begin
        errors.push_back($sformatf(
                         "block %0d: flip while block %0d of tag %0d is in flight",
                         index,
                         last_tag_block[tag],
                         tag
                         ));
      end
      if (strict_epoch && ((index + 1) % (longint'(1) <<< epoch_bits)) != 0) begin
        errors.push_back(
            $sformatf("block %0d: flip off an epoch boundary of 2^%0d cycles", index, epoch_bits));
      end
      sets[tag] = (sequencer || pending) ? set_merge(sets[work_tag], fresh, mask) : sets[work_tag];
      work_tag  = tag;
      if (!sequencer) pending = 1'b0;
      adapt.flip();
      flip_edge = index;
      flip_set  = sets[tag];
    endfunction

    // BLOCK ACCESS

    function stg_ref_block get(longint number);
      if (number < 0 || !blocks.exists(number)) return idle;
      return blocks[number];
    endfunction

    function set_t set_of(stg_ref_block block);
      return sets[block.tag];
    endfunction

    // The slicer block the last step computed
    function stg_ref_block latest_slicer();
      return get(index - 1 - SLICER_READ);
    endfunction

    // Trimmed blocks b - SPAN .. b + SPAN, zero for an invalid block
    function void ffe_input(input longint number, output int window[]);
      window = new[(2 * SPAN + 1) * LANES];
      for (int offset = 0; offset < 2 * SPAN + 1; offset++) begin
        stg_ref_block block;
        block = get(number - SPAN + offset);
        for (int lane = 0; lane < LANES; lane++) begin
          window[offset*LANES+lane] = block.valid ? block.trimmed[lane] : 0;
        end
      end
    endfunction

    // STAGES

    function void stage_trim(longint number);
      stg_ref_block block;
      int offset[SLICES];
      block = get(number);
      for (int slice = 0; slice < SLICES; slice++) begin
        offset[slice] = offset_history.exists(number - OFS_DELAY) ?
            offset_history[number-OFS_DELAY][slice] : 0;
      end
      trim_block(block.adc, block.first_slice, set_of(block).ctrl, offset, block.trimmed);
      offset_update(accumulator, block.trimmed, block.first_slice, block.valid, set_of(block).ctrl);
      for (int slice = 0; slice < SLICES; slice++) begin
        offset_history[number][slice] = applied_offset(accumulator[slice]);
      end
    endfunction

    // Block n reaches the gate AGC_GATE_DELAY cycles after the trim output, with the closed count
    // of block n - 2 at the detector
    function void stage_agc(longint number);
      stg_ref_block block;
      stg_ref_block gated;
      stg_ref_block previous;
      agc_gate_t gate;
      block = get(number);
      gated = get(number - AGC_GATE_DELAY);
      previous = get(number - AGC_GATE_DELAY - 2);
      gate.valid = gated.valid && previous.slicer_valid;
      gate.closed = previous.slicer_valid ?
          closed_count(previous.slicer_err, int'(set_of(previous).ctrl.eye_thr)) : 0;
      gate.measure = agc_measure(gated.trimmed, gated.valid);
      gate.ctrl = set_of(gated).ctrl;
      agc = agc_cycle(agc, agc_measure(block.trimmed, block.valid), set_of(block).ctrl,
                      '{run: agc_run, track: agc_track, fast: agc_fast}, gate,
                      AGC_GATE_DELAY + int'(AGC_SKIP_MARGIN));
    endfunction

    function void stage_ffe(longint number);
      stg_ref_block block;
      int window[];
      if (number < 0) return;
      block = get(number);
      block.ffe_valid = 1'b1;
      for (longint other = number - SPAN; other <= number + SPAN; other++) begin
        if (!get(other).valid) block.ffe_valid = 1'b0;
      end
      ffe_input(number, window);
      ffe_block(window, LANES, SPAN, set_of(block), block.y);
      if (block.ffe_valid && !ffe_shape_valid(VARIANT, set_of(block).shape)) begin
        errors.push_back($sformatf(
                         "block %0d: tap count %0d or main %0d out of range",
                         number,
                         set_of(
                             block
                         ).shape.ntaps,
                         set_of(
                             block
                         ).shape.main
                         ));
      end
    endfunction

    function void stage_slicer(longint number);
      stg_ref_block block;
      stg_ref_block previous;
      int carry;
      if (number < 0) return;
      block = get(number);
      previous = get(number - 1);
      block.slicer_valid = block.ffe_valid && previous.ffe_valid;
      carry = previous.ffe_valid ? previous.slicer_sym[LANES-1] : 0;
      slicer_block(block.y, set_of(block).coef, carry, block.slicer_sym, block.slicer_err,
                   block.slicer_flag, block.slicer_rail);
      for (int track = 0; track < 2; track++) begin
        block.pd_sums[track] = block.slicer_valid ? pd_sum(
            VARIANT, block.slicer_sym, block.slicer_err, block.slicer_rail, set_of(block).coef,
            track == 1) : 0;
      end
    endfunction

    function void stage_mlse(longint number);
      stg_ref_block block;
      stg_ref_block previous;
      stg_ref_block next;
      if (number < 0) return;
      block = get(number);
      previous = get(number - 1);
      next = get(number + 1);
      block.mlse_valid = previous.ffe_valid && block.ffe_valid && next.ffe_valid;
      mlse_block(previous.y, block.y, next.y, set_of(block).coef, block.mlse_sym, block.mlse_flag);
    endfunction

    function void stage_decode(longint number);
      stg_ref_block block;
      stg_ref_block previous;
      bit use_mlse;
      int sym_carry;
      bit flag_carry;
      if (number < 0) return;
      block = get(number);
      previous = get(number - 1);
      use_mlse = VARIANT == VARIANT_LR && set_of(block).mlse.enable;
      block.source_valid = use_mlse ? block.mlse_valid : block.slicer_valid;
      block.source_sym = use_mlse ? block.mlse_sym : block.slicer_sym;
      block.source_flag = use_mlse ? block.mlse_flag : block.slicer_flag;
      block.out_valid = block.source_valid &&
          (!set_of(block).ctrl.precode_en || previous.source_valid);
      sym_carry = previous.source_valid ? previous.source_sym[LANES-1] : 0;
      flag_carry = previous.source_valid ? previous.source_flag[LANES-1] : 1'b0;
      decode_block(block.source_sym, block.source_flag, set_of(block).ctrl, sym_carry, flag_carry,
                   VARIANT == VARIANT_LR, block.out_bits, block.out_rel);
    endfunction

    // Clock recovery on one edge. The block at the loop filter input in the cycle before updates
    // theta, F and the lock window on this edge, a window that ended on the edge before is judged
    // in this cycle, and the block at the loop filter input in this cycle steps the eye runs and
    // the escape ramp. number is the block at the loop filter input now.
    function void stage_loop(longint number);
      stg_ref_block block;
      set_t set;
      ramp_state_t ramp_next;
      lock_window_t window;
      bit taken;
      bit masked;
      bit late;
      bit early;
      bit done;
      bit was_locked;
      bit start_ramp;
      bit start_tag;
      bit gain_change;
      bit updating;
      bit stepped;
      side_e side;
      int pd_in;
      int closed;
      int freq;
      longint ramp_value;

      // Loop filter update
      freq = int'(loop.freq);
      exp_pi_code = loop.theta[THETA_W-1:PHASE_FRAC];
      loop = loop_step(loop, (front_ramp != 0) ? 0 : front_pd_in, front_ramp, front_late,
                       front_early, front_set, front_aid_held);

      // Judging cycle, with f after the edge before
      was_locked = lock.lock;
      start_ramp = 1'b0;
      if (judge_due) begin
        lock_report_t report;
        lock = lock_judge(lock, judge_window, freq, judge_set.ctrl);
        report.judged_edge = index;
        report.slips = int'(judge_window.slips);
        report.closed = window_closed(judge_window, judge_set.ctrl);
        report.mean = abs_value(longint'(judge_window.pd_total)) >>> judge_set.ctrl.lock_window;
        report.lock = lock.lock;
        judged.push_back(report);
        if (judged.size() > JUDGED_HISTORY) void'(judged.pop_front());
        if (!ramp.on && escape_wanted(judge_window, judge_set)) begin
          if (escape_held(cdr_service, was_locked, level_hold, train_holds_escape(train)))
            ramps_held++;
          else start_ramp = 1'b1;
        end
        start_tag = judge_window.tag;
      end
      if (lock.lock && !was_locked) lock_rises++;
      if (!lock.lock && was_locked) lock_falls++;
      if (lock.lock != was_locked) last_lock_change = index;

      // Lock window accumulation
      judge_due = 1'b0;
      if (front_taken) begin
        lock = lock_accumulate(lock, front_pd_in, front_closed, front_late || front_early,
                               front_set.ctrl, window, done);
        window.tag = front_tag;
        judge_due = done;
        judge_window = window;
        judge_set = front_set;
      end

      // Loop filter input
      block = get(number);
      set = set_of(block);
      block.pd_in = block.pd_sums[cdr_scale];

      // Level hold, on the edge after a change of vga_code or a fall of lock
      gain_change = vga_cycle != vga_last;
      level_hold = level_hold_step(level_hold, gain_change || lock_fell, int'(set.ctrl.agc_window));
      vga_last = vga_cycle;
      lock_fell = was_locked && !lock.lock;

      taken = block.slicer_valid && !cdr_hold;
      pd_in = taken ? block.pd_in : 0;
      closed = closed_count(block.slicer_err, int'(set.ctrl.eye_thr));
      late = 1'b0;
      early = 1'b0;
      if (taken) run = run_step(run, pd_in, closed, set.ctrl, late, early);

      // Slips are masked during a ramp and for CDR_ESCAPE_DELAY cycles after it
      masked = ramp.on || ramp.mask != 0;
      ramp_value = ramp_step(ramp, block.tag, set, taken, run.eye, ramp_next);
      if (masked && (late || early)) begin
        slips_masked++;
        late  = 1'b0;
        early = 1'b0;
      end
      if (late) slips_late++;
      if (early) slips_early++;
      if (late || early) begin
        slip_count++;
        last_slip_index = number;
      end

      // Slip train, from the state before this edge
      side = late ? SIDE_LATE : SIDE_EARLY;
      updating = (late || early) && !set.ctrl.cdr_manual;
      front_aid_held = service_holds_aid(train, side, cdr_service, was_locked);
      stepped = updating && set.gear.faid_en && !front_aid_held;
      if (stepped) slips_aided++;
      train = slip_train_step(train, updating, side, stepped, gain_change, lock.lock && !was_locked,
                              start_ramp);
      if (start_ramp) begin
        ramp_next.on = 1'b1;
        ramp_next.tag = start_tag;
        ramp_next.applied = '0;
        ramps++;
      end
      ramp = ramp_next;

      front_taken = taken;
      front_pd_in = pd_in;
      front_closed = closed;
      front_late = late;
      front_early = early;
      front_ramp = ramp_value;
      front_set = set;
      front_tag = block.tag;
    endfunction

    // The update from slicer block number; the commit controller drops it on a flip edge and
    // when its tag is not the working tag
    function void stage_adapt(longint number, bit flip);
      stg_ref_block block;
      stg_ref_block previous;
      adapt_update_t update;
      set_t visit_set;
      int window[];
      int carry;
      int low;
      int high;
      bit run;
      if (number < 0) return;
      block = get(number);
      previous = get(number - 1);
      carry = previous.ffe_valid ? previous.slicer_sym[LANES-1] : 0;
      run = run_history.exists(number + ADAPT_RUN_AT) ? run_history[number+ADAPT_RUN_AT] : 1'b1;
      visit_set = set_of(block);
      if (catchup_history.exists(number + ADAPT_RUN_AT) && catchup_history[number+ADAPT_RUN_AT])
        visit_set.ctrl = level_catchup_ctrl(visit_set.ctrl);
      ffe_input(number, window);
      update = adapt.visit(block.slicer_valid, block.tag, run, visit_set, sets[work_tag], window,
                           SPAN, LANES, block.slicer_sym, block.slicer_err, carry);
      if (!update.valid) return;
      if (adapt_logging) begin
        adapt_event_t event_entry;
        event_entry.at_edge = index - 1;
        event_entry.block = number;
        event_entry.select = update.select;
        event_entry.value = update.value;
        event_entry.tag = update.tag;
        event_entry.outcome = flip ? ADAPT_DROPPED_FLIP :
            (update.tag != work_tag) ? ADAPT_DROPPED_TAG : ADAPT_WRITTEN;
        adapt_log.push_back(event_entry);
      end
      if (flip || update.tag != work_tag) begin
        adapt.dropped++;
        return;
      end

      // Written coefficients stay inside their bounds
      adapt_bounds(sets[work_tag].ctrl, update.select, low, high);
      bound_checks++;
      if (low <= high ? (update.value < low || update.value > high) : update.value != high) begin
        errors.push_back($sformatf(
                         "block %0d: select %0d written as %0d outside [%0d, %0d]",
                         number,
                         update.select,
                         update.value,
                         low,
                         high
                         ));
      end
      if (update.clamped) bound_hits++;
      sets[work_tag] = adapt_apply(sets[work_tag], update.select, update.value);
      adapt.written(update);
    endfunction

    function void stage_output(longint number);
      stg_ref_block block;
      block = get(number);
      exp_rx_valid = block.out_valid;
      exp_rx_data = '0;
      exp_rx_reliability = '0;
      if (!block.out_valid) return;
      for (int lane = 0; lane < LANES; lane++) begin
        exp_rx_data[2*lane+:SYM_W] = SYM_W'(block.out_bits[lane]);
        exp_rx_reliability[lane]   = block.out_rel[lane];
      end
    endfunction

    // ONE DSP EDGE

    function void step(logic [ADC_W*LANES-1:0] adc_data, logic [4:0] adc_slice, logic adc_valid,
                       logic flip);
      stg_ref_block block;
      longint number;

      // Sequencer outputs of this cycle, then its state after the edge
      agc_run = seq.agc_run();
      agc_track = seq.agc_track();
      agc_fast = seq.agc_fast();
      adapt_run = seq.adapt_run();
      cdr_hold = seq.cdr_hold();
      cdr_scale = seq.cdr_scale();
      cdr_service = seq.cdr_service();
      vga_cycle = agc.vga_code;
      converging_cycle = agc.converging;
      seq.step(index, agc.signal_detect, lock.lock, sets[work_tag].ctrl, pending);
      if (flip) apply_flip();
      number = index;
      index++;

      // Input register
      block = new(LANES);
      block.tag = work_tag;
      block.valid = adc_valid;
      block.first_slice = int'(adc_slice);
      for (int lane = 0; lane < LANES; lane++) begin
        block.adc[lane] = adc_valid ? int'($signed(adc_data[ADC_W*lane+:ADC_W])) : 0;
      end
      blocks[number] = block;
      last_tag_block[work_tag] = number;
      exp_in_tag = work_tag;
      exp_ctle_code = sets[work_tag].ctrl.ctle_code;

      // Datapath, each stage on the edge at which it reads the set, because adaptation
      // changes the working set between those edges
      stage_trim(number);
      stage_agc(number - AGC_DELAY);
      stage_ffe(number - FFE_READ);
      stage_slicer(number - SLICER_READ);
      if (VARIANT == VARIANT_LR) begin
        stage_mlse(number - MLSE_READ);
        stage_decode(number - MLSE_READ);
      end else begin
        stage_decode(number - SLICER_READ);
      end

      // Adaptation writes after every read of this edge. In service, inside the level hold, the
      // levels alone adapt on an open eye once the AGC's follow has ended, with the catch-up step.
      catchup_history[number] = cdr_service && level_hold != 0;
      run_history[number] = adapt_run &&
          !(catchup_history[number] && !(!converging_cycle && run.eye));
      stage_adapt(number - ADAPT_AT, flip);

      // Loops and outputs
      stage_loop(number - LAT_CDR + 3);
      stage_output(number - LAT_DATA + 1);
      exp_vga_code = agc.vga_code;
      exp_signal_detect = agc.signal_detect;
      exp_lock = lock.lock;
      status[index] = '{exp_pi_code, loop.freq, lock.lock, agc.vga_code, agc.signal_detect};
      if (status.exists(index - STATUS_HISTORY)) status.delete(index - STATUS_HISTORY);
      mon.step(this, number);

      // Drop history nothing reads any more
      if (blocks.exists(number - HISTORY)) blocks.delete(number - HISTORY);
      if (offset_history.exists(number - HISTORY)) offset_history.delete(number - HISTORY);
      if (run_history.exists(number - HISTORY)) run_history.delete(number - HISTORY);
      if (catchup_history.exists(number - HISTORY)) catchup_history.delete(number - HISTORY);
    endfunction

    // COMPARISON

    // Latest edge among the last span whose state a snapshot shows, or -1. The phase code may
    // be the output register's or the one it loads next, so either is taken with f of the edge.
    function longint snapshot_edge(logic [31:0] snap_cdr, logic [31:0] snap_freq,
                                   logic [31:0] snap_agc, longint span);
      snap_state_t seen;
      seen.pi_code = snap_cdr[PI_W-1:0];
      seen.lock = snap_cdr[8];
      seen.freq = snap_freq[FREQ_W-1:0];
      seen.vga_code = snap_agc[VGA_W-1:0];
      seen.signal_detect = snap_agc[8];
      for (longint at = index; at > index - span; at--) begin
        snap_state_t expected;
        if (!status.exists(at)) continue;
        expected = status[at];
        if (expected == seen) return at;
        expected.pi_code = loop.theta[THETA_W-1:PHASE_FRAC];
        if (status.exists(at + 1)) expected.pi_code = status[at+1].pi_code;
        if (expected == seen) return at;
      end
      return -1;
    endfunction

    // Returns 1 when the DUT outputs after an edge match; report names the first mismatch
    function bit compare(input longint cycle, input logic [2*LANES-1:0] rx_data,
                         input logic rx_valid, input logic [LANES-1:0] rx_reliability,
                         input logic [PI_W-1:0] pi_code, input logic [VGA_W-1:0] vga_code,
                         output string report);
      report = "";
      if (rx_valid !== exp_rx_valid) begin
        report =
            $sformatf("cycle %0d rx_valid: expected %0d seen %0d", cycle, exp_rx_valid, rx_valid);
        return 1'b0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (rx_data[2*lane+:SYM_W] !== exp_rx_data[2*lane+:SYM_W]) begin
          report = $sformatf(
              "cycle %0d rx_data lane %0d: expected %0d seen %0d",
              cycle,
              lane,
              exp_rx_data[2*lane+:SYM_W],
              rx_data[2*lane+:SYM_W]
          );
          return 1'b0;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (rx_reliability[lane] !== exp_rx_reliability[lane]) begin
          report = $sformatf(
              "cycle %0d rx_reliability lane %0d: expected %0d seen %0d",
              cycle,
              lane,
              exp_rx_reliability[lane],
              rx_reliability[lane]
          );
          return 1'b0;
        end
      end
      if (pi_code !== exp_pi_code) begin
        report = $sformatf("cycle %0d pi_code: expected %0d seen %0d", cycle, exp_pi_code, pi_code);
        return 1'b0;
      end
      if (vga_code !== exp_vga_code) begin
        report =
            $sformatf("cycle %0d vga_code: expected %0d seen %0d", cycle, exp_vga_code, vga_code);
        return 1'b0;
      end
      if (errors.size() != 0) begin
        report = $sformatf("cycle %0d model: %s", cycle, errors[0]);
        return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

endpackage
