// Self-check of the reference model against hand-worked cases and against itself.
module stg_ref_selftest;
  import stg_pkg::*;
  import stg_ref_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0001;
  localparam int unsigned RANDOM_WINDOWS = 3000;
  localparam int unsigned CONV_BLOCKS = 12;
  localparam int PD_SCALE_LANES = 160;
  localparam int PD_SCALE_BLOCKS = 200;

  // DETECTOR TOLERANCES

  // With both sums the errors an exact scale of linear references leave -(g-1)*lambda*beta*
  // a_{k-2}*(a_k + beta*a_{k-1}) a lane, uncorrelated between lanes with a variance of
  // 25*((g-1)*lambda*beta)^2 * (1 + beta^2). The first sum alone (SR with cdr_scale 0) leaves
  // (g-1)*lambda*beta*(a_{k-1}^2 - a_{k-2}*a_k) a lane, with a mean of 5*(g-1)*lambda*beta and a
  // variance of 41*((g-1)*lambda*beta)^2. The bounds are five standard deviations of the mean
  // of 200 blocks of 158 terms: LR (g-1)*lambda*beta = 3 and beta = 1/2 give 14.9, SR tap 20
  // at |g-1| = 1 gives 28.5 about a mean of 3,950 with the first sum and 22.5 about 0 with both.
  localparam longint PD_TOL_LR = 75;
  localparam longint PD_TOL_SR = 143;
  localparam longint PD_TOL_SR_SCALE = 113;

  // At +1.9 dB the mask leaves a mean of 158 * 27/64 = 66.7 and a standard deviation of 10.4 for
  // the mean, both by enumeration of the kept patterns. Without the mask every railed lane, an
  // eighth of them, adds about -11.25, or -222 a block.
  localparam longint PD_MEAN_RAIL = 67;
  localparam longint PD_TOL_RAIL = 52;
  localparam longint PD_MEAN_UNMASKED = -222;

  // Scenarios that drive the top-level model as the testbench would
  class stg_ref_scenario #(
      int unsigned LANES = 16,
      variant_e VARIANT = VARIANT_LR
  );
    localparam int DATA_LATENCY = int'(lat_data(VARIANT, LANES));
    localparam int LOOP_LATENCY = int'(lat_loop(VARIANT, LANES));
    localparam int FLIP_BLOCK = 255;  // first epoch boundary at the default 2^8 cycles
    localparam int LOOP_SEARCH_BLOCKS = 200;

    stg_ref_model #(LANES, VARIANT) model;
    int tx_data[longint][];

    function new();
      model = new();
    endfunction

    function logic [ADC_W*LANES-1:0] pack(int samples[]);
      logic [ADC_W*LANES-1:0] packed_samples;
      for (int lane = 0; lane < LANES; lane++)
      packed_samples[ADC_W*lane+:ADC_W] = ADC_W'(samples[lane]);
      return packed_samples;
    endfunction

    function void write_bank(int bank, int word, logic [31:0] data);
      logic [ADDR_W-1:0] base;
      base = (bank == 0) ? REG_BANK0 : REG_BANK1;
      model.apb_write(base + ADDR_W'(4 * word), data, 4'hF);
    endfunction

    function void write_ctrl(int word, logic [31:0] data);
      model.apb_write(REG_CTRL + ADDR_W'(4 * word), data, 4'hF);
    endfunction

    function void write_levels(int bank, int l0, int l1, int l2, int l3, int feedback);
      write_bank(bank, BANK_LEVELS, {8'(l3), 8'(l2), 8'(l1), 8'(l0)});
      write_bank(bank, BANK_FEEDBACK, {24'b0, 8'(feedback)});
    endfunction

    // Clean 1 + hD channel through the committed references, data from the block's precoder
    function string run_clean(bit precode, int feedback, int levels[4]);
      coef_grp_t coef;
      int previous;
      longint last;
      write_levels(1, levels[0], levels[1], levels[2], levels[3], feedback);
      write_bank(1, BANK_MLSE, 32'h1);
      write_ctrl(CTRL_DECODE, {31'b0, precode});
      model.commit_accepted(GROUPS'((1 << GRP_COEF) | (1 << GRP_MLSE) | (1 << GRP_CTRL)), 1'b1);
      coef = bank_default(VARIANT).coef;
      for (int level = 0; level < 4; level++) coef.level[level] = LEVEL_W'(levels[level]);
      coef.feedback = FB_W'(feedback);
      previous = 0;
      last = FLIP_BLOCK + 60;
      for (longint number = 0; number <= last; number++) begin
        int adc[];
        adc = new[LANES];
        tx_data[number] = new[LANES];
        for (int lane = 0; lane < LANES; lane++) begin
          int data;
          int sym;
          data = $urandom_range(0, 3);
          sym = precode ? (data - previous + 4) % 4 : data;
          adc[lane] = branch_ref(coef, previous, sym);
          tx_data[number][lane] = data;
          previous = sym;
        end
        model.step(pack(adc), 5'(number), 1'b1, number == FLIP_BLOCK);
        if (model.errors.size() != 0) return model.errors[0];

        // Output block, from two blocks after the flip on
        if (number - DATA_LATENCY + 1 >= FLIP_BLOCK + 2) begin
          longint source;
          source = number - DATA_LATENCY + 1;
          if (!model.exp_rx_valid) return $sformatf("block %0d not valid at the output", source);
          for (int lane = 0; lane < LANES; lane++) begin
            logic [1:0] bits;
            bits = model.exp_rx_data[2*lane+:2];
            if (bits != gray_bits(sym_t'(tx_data[source][lane]))) begin
              return $sformatf(
                  "block %0d lane %0d: output %0d, sent data %0d",
                  source,
                  lane,
                  bits,
                  tx_data[source][lane]
              );
            end
          end
        end
      end
      return "";
    endfunction

    // A pattern block against the same run without it: theta first differs after edge n + L - 2
    // and pi_code after edge n + L - 1. The background moves the loop too, so only the
    // difference of the two runs carries the latency. The sequencer stays in IDLE untrained, so
    // cdr_scale is 0.
    function string run_loop_timing();
      stg_ref_model #(LANES, VARIANT) quiet;
      int pattern[];
      int zero[];
      int sym[];
      int err[];
      bit flag[];
      bit rail[];
      int carry;
      longint background_step;
      longint expected;
      longint fraction;
      longint pattern_block;
      longint theta_edge;
      logic [THETA_W-1:0] quiet_theta[$];
      logic [PI_W-1:0] quiet_code[$];
      logic [THETA_W-1:0] seen;
      coef_grp_t coef;
      quiet = new();
      pattern = new[LANES];
      zero = new[LANES];
      coef = set_default(VARIANT).coef;
      for (int lane = 0; lane < LANES; lane++) zero[lane] = 0;

      // Background step of a zero block after a zero block
      slicer_block(zero, coef, 0, sym, err, flag, rail);
      carry = sym[LANES-1];
      slicer_block(zero, coef, carry, sym, err, flag, rail);
      background_step = phase_step(pd_sum(VARIANT, sym, err, rail, coef, 1'b0));

      // One step up from -64 to 63 after lane 1, or its mirror image if that one leaves theta
      expected = 0;
      for (int mirror = 0; mirror < 2 && expected == 0; mirror++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          pattern[lane] = ((lane < PD_FIRST) == (mirror == 0)) ? -64 : 63;
        end
        slicer_block(pattern, coef, carry, sym, err, flag, rail);
        expected = phase_step(pd_sum(VARIANT, sym, err, rail, coef, 1'b0)) - background_step;
      end
      if (expected == 0) return "pattern moves theta as the background does";
      if (abs_value(expected) >= (longint'(1) <<< PHASE_FRAC)) return "pattern step above a code";

      // Background run alone
      for (longint number = 0; number < LOOP_SEARCH_BLOCKS + LOOP_LATENCY; number++) begin
        quiet.step(pack(zero), 5'(number), 1'b1, 1'b0);
        if (quiet.errors.size() != 0) return quiet.errors[0];
        quiet_theta.push_back(quiet.loop.theta);
        quiet_code.push_back(quiet.exp_pi_code);
      end

      // Place the pattern where the difference carries theta over a code boundary, so pi_code
      // must differ too
      pattern_block = -1;
      for (longint number = 10; number < LOOP_SEARCH_BLOCKS && pattern_block < 0; number++) begin
        fraction = longint'(quiet_theta[number+LOOP_LATENCY-2][PHASE_FRAC-1:0]);
        if (fraction + expected < 0 || fraction + expected >= (longint'(1) <<< PHASE_FRAC))
          pattern_block = number;
      end
      if (pattern_block < 0) return "background never brings theta near a code boundary";
      theta_edge = pattern_block + LOOP_LATENCY - 2;
      expected &= (longint'(1) <<< THETA_W) - 1;

      // Pattern run against the background run
      for (longint number = 0; number <= theta_edge + 1; number++) begin
        if (number == pattern_block) model.step(pack(pattern), 5'(number), 1'b1, 1'b0);
        else model.step(pack(zero), 5'(number), 1'b1, 1'b0);
        if (model.errors.size() != 0) return model.errors[0];
        seen = model.loop.theta - quiet_theta[number];
        if (number < theta_edge && seen != 0) begin
          return $sformatf("theta differs by %0d after edge %0d, before the loop latency", seen,
                           number);
        end
        if (number == theta_edge && longint'(seen) != expected) begin
          return $sformatf("theta differs by %0d after edge %0d, expected %0d", seen, number,
                           expected);
        end
        if (number <= theta_edge && model.exp_pi_code != quiet_code[number]) begin
          return $sformatf(
              "pi_code %0d against %0d after edge %0d, before the loop latency",
              model.exp_pi_code,
              quiet_code[number],
              number
          );
        end
        if (number == theta_edge + 1 && model.exp_pi_code == quiet_code[number]) begin
          return $sformatf("pi_code %0d in both runs after edge %0d", model.exp_pi_code, number);
        end
      end
      return "";
    endfunction

    // Proportional step p of a detector sum in the acquisition gear
    function longint phase_step(int pd);
      return clamp(
          longint'(pd) <<< (16 - int'(gear_acq_default().kp)),
          -(longint'(gear_acq_default().pmax) <<< PMAX_SHIFT),
          longint'(gear_acq_default().pmax) <<< PMAX_SHIFT
      );
    endfunction

    // Windows of one block on a constant signal with h = 0, so pd_in is 0 (the second detector sum
    // of an LR channel would not vanish on it). With the eye open, lock rises
    // on edge n + L - 1 for the second good window ending on edge n; with it closed, a ramp starts
    // on edge n + L - 1 and first moves theta with block n + 3.
    function string run_lock_timing(bit closed_eye);
      int level[];
      longint first;
      level = new[LANES];
      for (int lane = 0; lane < LANES; lane++) level[lane] = 40;
      for (int tag = 0; tag < 2; tag++) begin
        model.sets[tag].ctrl.lock_window = 4'd0;
        model.sets[tag].ctrl.lock_good = 2'd1;
        model.sets[tag].ctrl.eye_thr = closed_eye ? 8'd0 : 8'd127;
        model.sets[tag].gear.faid_en = 1'b1;
        model.sets[tag].coef.feedback = '0;
      end
      first = longint'(ffe_span(VARIANT, LANES)) + 1;
      for (longint number = 0; number <= first + LOOP_LATENCY + 1; number++) begin
        model.step(pack(level), 5'(0), 1'b1, 1'b0);
        if (number == first + LOOP_LATENCY - 3 && (model.get(first).pd_in != 0 || !model.get(first).slicer_valid))
          return $sformatf("block %0d: pd_in %0d, valid %0d", first, model.get(first).pd_in,
                           model.get(first).slicer_valid);
        if (!closed_eye && model.exp_lock != (number >= first + LOOP_LATENCY))
          return $sformatf("lock %0d after edge %0d, first block %0d", model.exp_lock, number, first);
        if (closed_eye && model.ramps != int'(number >= first + LOOP_LATENCY - 1))
          return $sformatf("%0d ramps after edge %0d, first block %0d", model.ramps, number, first);
        if (closed_eye && number == first + LOOP_LATENCY && model.loop.theta != 0)
          return $sformatf("theta %0d after edge %0d", model.loop.theta, number);
        if (closed_eye && number == first + LOOP_LATENCY + 1 &&
            model.loop.theta != THETA_W'(model.sets[0].ctrl.esc_step) << PMAX_SHIFT)
          return $sformatf("theta %0d after edge %0d", model.loop.theta, number);
      end
      return "";
    endfunction

    // The sequencer as a finished bring-up leaves it, so that cdr_scale and cdr_service are 1
    function void enter_track();
      model.seq.state = SEQ_TRACK;
      model.seq.done = 1'b1;
      model.seq.trained = 1'b1;
    endfunction

    // Symbols at 9/8 of references with a tap of 20, so that the two detector sums differ.
    // cdr_scale is 1 from the cycle that ends with edge scale_edge, and every edge changes F by
    // pd_in << (31 - ki) of the block at the loop filter input on the cycle before, which is
    // the second sum in LR and, from block scale_edge - L + 3 on, in SR.
    function string run_detector_scale(longint scale_edge);
      int levels[4] = '{-48, -16, 16, 48};
      coef_grp_t coef;
      int previous;
      int differ_before;
      int differ_after;
      for (int tag = 0; tag < 2; tag++) begin
        for (int level = 0; level < 4; level++)
        model.sets[tag].coef.level[level] = LEVEL_W'(levels[level]);
        model.sets[tag].coef.feedback = FB_W'(20);
      end
      coef = model.sets[0].coef;
      previous = 0;
      differ_before = 0;
      differ_after = 0;
      for (longint number = 0; number <= scale_edge + 40; number++) begin
        int adc[];
        longint integrator;
        longint loop_block;
        longint expected;
        adc = new[LANES];
        for (int lane = 0; lane < LANES; lane++) begin
          int sym;
          sym = $urandom_range(0, 3);
          adc[lane] = 9 * branch_ref(coef, previous, sym) / 8;
          previous = sym;
        end

        // A trained flag set by hand in IDLE raises cdr_scale and no other sequencer output
        if (number == scale_edge) model.seq.trained = 1'b1;
        integrator = longint'(model.loop.integrator);
        model.step(pack(adc), 5'(number), 1'b1, 1'b0);
        if (model.errors.size() != 0) return model.errors[0];
        if (model.cdr_scale != (number >= scale_edge) || model.cdr_service) begin
          return $sformatf("cdr_scale %0d and cdr_service %0d on the cycle ending with edge %0d",
                           model.cdr_scale, model.cdr_service, number);
        end

        // The block whose pd_in F takes on this edge
        loop_block = number - LOOP_LATENCY + 2;
        expected = 0;
        if (model.get(loop_block).slicer_valid) begin
          stg_ref_block block;
          int first;
          int both;
          bit second;
          block = model.get(loop_block);
          first = pd_sum(VARIANT_SR, block.slicer_sym, block.slicer_err, block.slicer_rail,
                         model.set_of(block).coef, 1'b0);
          both = pd_sum(VARIANT_LR, block.slicer_sym, block.slicer_err, block.slicer_rail,
                        model.set_of(block).coef, 1'b0);
          second = VARIANT == VARIANT_LR || loop_block + LOOP_LATENCY - 3 >= scale_edge;
          if (first != both && loop_block + LOOP_LATENCY - 3 >= scale_edge) differ_after++;
          if (first != both && loop_block + LOOP_LATENCY - 3 < scale_edge) differ_before++;
          expected = longint'(second ? both : first) <<< (31 - int'(model.set_of(block).gear.ki));
        end
        if (longint'(model.loop.integrator) - integrator != expected) begin
          return $sformatf("F moved by %0d on edge %0d, expected %0d for block %0d",
                           longint'(model.loop.integrator) - integrator, number, expected,
                           loop_block);
        end
      end
      if (differ_before == 0 || differ_after == 0) return "the two sums never differ";
      if (model.slip_count != 0 || model.ramps != 0) return "a slip or a ramp moved F";
      return "";
    endfunction

    // Blocks with every error at 4, whose first sum is 4 * (a(d_1) - a(d_{LANES-1})) with h = 0:
    // late blocks (-24) up to block 19, four closed blocks at y = 32 (e = 16 > eye_thr 8), then
    // early blocks (+24). The eye closes on block 23 and opens on block 30, and block 31 gives
    // the open run its entry side, so a late slip is classified on it. The sequencer is in
    // TRACK, and cdr_service 1, from the cycle that ends with edge service_edge (-1 for never).
    // One-cycle AGC windows raise signal detect after edge 3. aid is the change of F on edge
    // slip_block + L - 2 beyond pd_in << 10.
    function string run_slip(longint service_edge, output longint slip_block, output longint aid);
      localparam longint CLOSED_FIRST = 20;
      int levels[4] = '{-48, -16, 16, 48};
      for (int tag = 0; tag < 2; tag++) begin
        for (int level = 0; level < 4; level++)
        model.sets[tag].coef.level[level] = LEVEL_W'(levels[level]);
        model.sets[tag].coef.feedback = '0;
        model.sets[tag].ctrl.eye_thr = 8'd8;
        model.sets[tag].ctrl.agc_window = 4'd0;
      end
      slip_block = -1;
      aid = 0;
      for (longint number = 0; number <= CLOSED_FIRST + 11 + LOOP_LATENCY; number++) begin
        int adc[];
        longint integrator;
        adc = new[LANES];
        for (int lane = 0; lane < LANES; lane++) begin
          int sym;
          bit late;
          late = number < CLOSED_FIRST;
          sym  = $urandom_range(0, 3);
          if (lane == 1) sym = late ? 0 : 3;
          if (lane == LANES - 1) sym = late ? 3 : 0;
          adc[lane] = levels[sym] + 4;
          if (number >= CLOSED_FIRST && number < CLOSED_FIRST + 4) adc[lane] = 32;
        end
        if (number == service_edge) enter_track();
        integrator = longint'(model.loop.integrator);
        model.step(pack(adc), 5'(number), 1'b1, 1'b0);
        if (model.errors.size() != 0) return model.errors[0];
        if (model.cdr_service != (service_edge >= 0 && number >= service_edge)) begin
          return $sformatf("cdr_service %0d on the cycle that ends with edge %0d",
                           model.cdr_service, number);
        end
        if (slip_block < 0 && model.slip_count != 0) slip_block = model.last_slip_index;
        if (slip_block >= 0 && number == slip_block + LOOP_LATENCY - 2) begin
          aid = longint'(model.loop.integrator) - integrator -
              (longint'(model.get(slip_block).pd_in) <<< 10);
          if (model.lock.slips != 1) return "the slip is not in the lock window";
        end
      end
      if (model.slips_late != 1 || model.slips_early != 0) begin
        return $sformatf("%0d late and %0d early slips", model.slips_late, model.slips_early);
      end
      if (model.get(slip_block).pd_in != 24) begin
        return $sformatf("pd_in %0d on block %0d", model.get(slip_block).pd_in, slip_block);
      end
      return "";
    endfunction

    // Lock settings of run_train: windows of 2^15 blocks never judged, with lock held at 0 or
    // at 1, or windows of 16 blocks judged with lock_good 3, or with lock_pd_thr 0, so that lock
    // never rises
    localparam int LOCK_LOW = 0;
    localparam int LOCK_HIGH = 1;
    localparam int LOCK_JUDGED = 2;
    localparam int LOCK_NEVER = 3;
    localparam longint EXCURSION_BLOCKS = 40;

    typedef struct {
      longint service_edge;  // TRACK from the cycle that ends with this edge, -1 for never
      int lock_mode;
      longint gain_edge;  // vga_code moves after the edge before it, -1 for never
      longint manual_block;  // at the loop filter input in manual mode, -1 for none
      longint excursion_first;  // first of EXCURSION_BLOCKS closed blocks, -1 for none
    } train_options_t;

    function train_options_t train_options(longint service_edge, int lock_mode);
      train_options_t options;
      options.service_edge = service_edge;
      options.lock_mode = lock_mode;
      options.gain_edge = -1;
      options.manual_block = -1;
      options.excursion_first = -1;
      return options;
    endfunction

    // Four closed blocks from each start in closed_first, as in run_slip, with late blocks
    // before each run and early blocks for eight blocks after it, or the reverse where
    // early_slip is set, so that run i is judged as one slip on block closed_first[i] + 11. An
    // excursion closes the eye without a change of side, so it is judged as no slip. The AGC is
    // off, and a gain change moves vga_code by hand. aid[i] is the change of F beyond
    // pd_in << 10 on the edge on which slip i reaches F, and locked[i] the lock output on the
    // cycle of slip i.
    function string run_train(input longint closed_first[$], input bit early_slip[$],
                              input train_options_t options, output longint slip_blocks[$],
                              output longint aid[$], output bit locked[$]);
      int levels[4] = '{-48, -16, 16, 48};
      longint last;
      int seen;
      bit held_lock;
      held_lock = options.lock_mode == LOCK_HIGH;
      for (int tag = 0; tag < 2; tag++) begin
        for (int level = 0; level < 4; level++)
        model.sets[tag].coef.level[level] = LEVEL_W'(levels[level]);
        model.sets[tag].coef.feedback = '0;
        model.sets[tag].ctrl.eye_thr = 8'd8;
        model.sets[tag].ctrl.agc_window = 4'd0;
        model.sets[tag].ctrl.agc_en = 1'b0;
        model.sets[tag].ctrl.lock_window = (options.lock_mode >= LOCK_JUDGED) ? 4'd4 : 4'd15;
        model.sets[tag].ctrl.lock_good = 2'd3;
        if (options.lock_mode == LOCK_NEVER) model.sets[tag].ctrl.lock_pd_thr = '0;
      end
      model.lock.lock = held_lock;
      slip_blocks = {};
      aid = {};
      locked = {};
      seen = 0;
      last = closed_first[$] + 11;
      if (options.excursion_first + EXCURSION_BLOCKS + 40 > last)
        last = options.excursion_first + EXCURSION_BLOCKS + 40;
      last += LOOP_LATENCY;
      for (longint number = 0; number <= last; number++) begin
        int adc[];
        bit closed;
        bit late;
        bit lock_before;
        longint integrator;
        closed = options.excursion_first >= 0 && number >= options.excursion_first &&
            number < options.excursion_first + EXCURSION_BLOCKS;
        late = early_slip[$];
        foreach (closed_first[run]) begin
          if (number >= closed_first[run] && number < closed_first[run] + 4) closed = 1'b1;
        end
        for (int run = closed_first.size() - 1; run >= 0; run--) begin
          if (number < closed_first[run]) late = !early_slip[run];
          else if (number < closed_first[run] + 12) begin
            late = early_slip[run];
            break;
          end
        end
        adc = new[LANES];
        for (int lane = 0; lane < LANES; lane++) begin
          int sym;
          sym = $urandom_range(0, 3);
          if (lane == 1) sym = late ? 0 : 3;
          if (lane == LANES - 1) sym = late ? 3 : 0;
          adc[lane] = closed ? 32 : levels[sym] + 4;
        end
        if (number == options.service_edge) enter_track();
        if (number == options.gain_edge) model.agc.vga_code++;
        for (int tag = 0; tag < 2; tag++)
        model.sets[tag].ctrl.cdr_manual = number == options.manual_block + LOOP_LATENCY - 3;
        integrator = longint'(model.loop.integrator);
        lock_before = model.lock.lock;
        model.step(pack(adc), 5'(number), 1'b1, 1'b0);
        if (model.errors.size() != 0) return model.errors[0];
        if (options.lock_mode != LOCK_JUDGED && model.lock.lock != held_lock)
          return $sformatf("lock %0d after edge %0d", model.lock.lock, number);
        if (model.slip_count > slip_blocks.size()) begin
          slip_blocks.push_back(model.last_slip_index);
          locked.push_back(lock_before);
        end
        if (seen < slip_blocks.size() && number == slip_blocks[seen] + LOOP_LATENCY - 2) begin
          aid.push_back(longint'(model.loop.integrator) - integrator -
                        (longint'(model.get(slip_blocks[seen]).pd_in) <<< 10));
          seen++;
        end
      end
      return "";
    endfunction

    // One-block lock windows on a closed eye (eye_thr 0, every error above it) at a constant 40,
    // so that every window judged wants a ramp. The ungated AGC at target 40 with one-cycle
    // windows steps down once on block 0 at 44, so vga_code moves after edge 3, and a hold of
    // 2^(0 + 4) = 16 cycles follows. With service the sequencer is in TRACK from the cycle that
    // ends with edge 10, and otherwise in IDLE trained (cdr_scale 1, cdr_service 0). With adapt
    // adaptation runs, and written counts the writes from blocks whose adapt_run cycle ends with
    // an edge in the range held of 10 to 20 and in the 20 edges after it. load_edge is the
    // first edge after which the hold count is above 0, load its value then, and ramp_edge the
    // edge on which the first ramp starts.
    function string run_hold_gain(bit service, bit adapt, output longint load_edge,
                                  output longint load, output longint ramp_edge,
                                  output longint held, output int written[2]);
      localparam int RUN_EDGE = int'(LAT_IN + LAT_TRIM + lat_ffe(VARIANT, LANES) + LAT_SLICER);
      int level[];
      level = new[LANES];
      for (int tag = 0; tag < 2; tag++) begin
        model.sets[tag].ctrl.lock_window = 4'd0;
        model.sets[tag].ctrl.eye_thr = 8'd0;
        model.sets[tag].coef.feedback = '0;
        model.sets[tag].ctrl.agc_en = 1'b1;
        model.sets[tag].ctrl.agc_ungated = 1'b1;
        model.sets[tag].ctrl.agc_window = 4'd0;
        model.sets[tag].ctrl.agc_target = 8'd40;
        model.sets[tag].ctrl.agc_deadband = 8'd0;
        model.sets[tag].ctrl.adapt_freeze = !adapt;
      end
      model.adapt_logging = 1'b1;
      model.seq.trained = !service;
      load_edge = -1;
      load = 0;
      ramp_edge = -1;
      for (longint number = 0; number <= 100; number++) begin
        for (int lane = 0; lane < LANES; lane++) level[lane] = (number == 0) ? 44 : 40;
        if (service && number == 10) enter_track();
        model.step(pack(level), 5'(0), 1'b1, 1'b0);
        if (model.errors.size() != 0) return model.errors[0];
        if (model.exp_vga_code != ((number >= 3) ? VGA_RESET - 1 : VGA_RESET)) begin
          return $sformatf("vga_code %0d after edge %0d", model.exp_vga_code, number);
        end
        if (load_edge < 0 && model.level_hold != 0) begin
          load_edge = number;
          load = longint'(model.level_hold);
        end
        if (ramp_edge < 0 && model.ramps != 0) ramp_edge = number;
      end
      held = model.ramps_held;
      written = '{0, 0};
      foreach (model.adapt_log[i]) begin
        longint run_edge;
        run_edge = model.adapt_log[i].block + RUN_EDGE;
        if (model.adapt_log[i].outcome != ADAPT_WRITTEN) continue;
        if (run_edge >= 10 && run_edge <= 20) written[0]++;
        if (run_edge > 20 && run_edge <= 40) written[1]++;
      end
      return "";
    endfunction

    // Two-block lock windows at the third reference, so the eye is open and lock rises, then
    // from block 40 on at one below the midpoint of the two upper references, which closes it
    // and ends lock. Every window from the one that ends lock wants a ramp. The AGC is off, so
    // only the fall of lock loads the level hold, with agc_window 2 to 2^(2 + 4) = 64 cycles.
    // With service the sequencer is in TRACK from the cycle that ends with edge 10, and goes to
    // REACQUIRE on the fall of lock.
    function string run_hold_lock(bit service, output longint fall_edge,
                                  output longint load_edge, output longint load,
                                  output longint ramp_edge, output longint held);
      localparam longint CLOSED_FIRST = 40;
      int level[];
      int open_level;
      int closed_level;
      level = new[LANES];
      for (int tag = 0; tag < 2; tag++) begin
        model.sets[tag].ctrl.lock_window = 4'd1;
        model.sets[tag].ctrl.agc_window = 4'd2;
        model.sets[tag].coef.feedback = '0;
      end
      open_level = int'($signed(model.sets[0].coef.level[2]));
      closed_level = (open_level + int'($signed(model.sets[0].coef.level[3]))) / 2 - 1;
      model.seq.trained = !service;
      fall_edge = -1;
      load_edge = -1;
      load = 0;
      ramp_edge = -1;
      for (longint number = 0; number <= 200; number++) begin
        for (int lane = 0; lane < LANES; lane++)
        level[lane] = (number < CLOSED_FIRST) ? open_level : closed_level;
        if (service && number == 10) enter_track();
        model.step(pack(level), 5'(0), 1'b1, 1'b0);
        if (model.errors.size() != 0) return model.errors[0];
        if (fall_edge < 0 && model.lock_falls != 0) fall_edge = number;
        if (load_edge < 0 && model.level_hold != 0) begin
          load_edge = number;
          load = longint'(model.level_hold);
        end
        if (ramp_edge < 0 && model.ramps != 0) ramp_edge = number;
      end
      if (model.lock_rises != 1 || model.lock_falls != 1) begin
        return $sformatf("lock rose %0d and fell %0d times", model.lock_rises, model.lock_falls);
      end
      if (fall_edge < CLOSED_FIRST + LOOP_LATENCY - 1 || fall_edge > CLOSED_FIRST + LOOP_LATENCY)
      begin
        return $sformatf("lock fell on edge %0d", fall_edge);
      end
      if (service && (model.seq.state != SEQ_REACQUIRE || !model.cdr_service)) begin
        return $sformatf("%s with cdr_service %0d after the fall of lock", model.seq.state.name(),
                         model.cdr_service);
      end
      held = model.ramps_held;
      return "";
    endfunction

    // The slip on block 31 steps F by -(faid_step << 21) unless cdr_service is 1 on the cycle
    // the block is at the loop filter input, which ends with edge 31 + L - 3
    function string check_slip_aid();
      localparam longint SLIP_BLOCK = 31;
      longint service_edges[3];
      service_edges = '{-1, SLIP_BLOCK + LOOP_LATENCY - 3, SLIP_BLOCK + LOOP_LATENCY - 2};
      foreach (service_edges[run]) begin
        stg_ref_scenario #(LANES, VARIANT) scenario;
        longint slip_block;
        longint aid;
        longint expected;
        string reason;
        scenario = new();
        reason = scenario.run_slip(service_edges[run], slip_block, aid);
        if (reason != "") begin
          return $sformatf("cdr_service from edge %0d: %s", service_edges[run], reason);
        end
        if (slip_block != SLIP_BLOCK) begin
          return $sformatf("cdr_service from edge %0d: slip on block %0d", service_edges[run],
                           slip_block);
        end
        expected = (run == 1) ? 0 : -(longint'(gear_acq_default().faid_step) <<< 21);
        if (aid != expected) begin
          return $sformatf("cdr_service from edge %0d: aid %0d, expected %0d", service_edges[run],
                           aid, expected);
        end
      end
      return "";
    endfunction

    // One case of check_slip_train; steps gives the expected aid of each slip in aid steps,
    // late negative, or DONT_CARE for a slip in manual mode, which moves F by other rules, and
    // lock_steps the lock output expected on the cycle of each slip
    localparam int DONT_CARE = 9;

    function string check_train(input string name, input longint closed_first[$],
                                input bit early_slip[$], input train_options_t options,
                                input int steps[$], input bit lock_steps[$] = {});
      stg_ref_scenario #(LANES, VARIANT) scenario;
      longint slip_blocks[$];
      longint aid[$];
      bit locked[$];
      longint step;
      string reason;
      step = longint'(gear_acq_default().faid_step) <<< 21;
      scenario = new();
      reason = scenario.run_train(closed_first, early_slip, options, slip_blocks, aid, locked);
      if (reason != "") return {name, ": ", reason};
      if (slip_blocks.size() != steps.size() || aid.size() != slip_blocks.size())
        return $sformatf("%s: %0d slips, %0d aids", name, slip_blocks.size(), aid.size());
      foreach (slip_blocks[slip]) begin
        if (slip_blocks[slip] != closed_first[slip] + 11)
          return $sformatf("%s: slip %0d on block %0d", name, slip, slip_blocks[slip]);
        if (lock_steps.size() > slip && locked[slip] != lock_steps[slip])
          return $sformatf("%s: lock %0d on the cycle of slip %0d", name, locked[slip], slip);
        if (steps[slip] != DONT_CARE && aid[slip] != steps[slip] * step)
          return $sformatf("%s: slip %0d on block %0d steps F by %0d, expected %0d", name, slip,
                           slip_blocks[slip], aid[slip], steps[slip] * step);
      end
      return "";
    endfunction

    // In service a slip steps F only with lock 0 on a train of slips each at most 1,023 cycles
    // after the one before, from the third on one side or once the train has stepped F, on
    // either side then. Every unmasked slip outside manual mode updates the train, in and out of
    // service, and a gain change ends a train that has not stepped F. Slips lie on consecutive
    // blocks, one cycle apart at the loop filter input.
    function string check_slip_train();
      train_options_t low;
      train_options_t high;
      train_options_t late_service;
      train_options_t options;
      string reasons[$];
      string report;
      report = "";
      low = train_options(10, LOCK_LOW);
      high = train_options(10, LOCK_HIGH);
      late_service = train_options(50, LOCK_LOW);
      reasons.push_back(check_train("two late slips out of service", '{20, 80}, '{0, 0},
                                    train_options(-1, LOCK_LOW), '{-1, -1}));
      reasons.push_back(check_train("two late slips in service", '{20, 80}, '{0, 0}, low,
                                    '{0, 0}));
      reasons.push_back(check_train("three late slips in service", '{20, 80, 140}, '{0, 0, 0}, low,
                                    '{0, 0, -1}));
      reasons.push_back(check_train("four late slips in service", '{20, 80, 140, 200},
                                    '{0, 0, 0, 0}, low, '{0, 0, -1, -1}));
      reasons.push_back(check_train("late, then three early in service", '{20, 80, 140, 200},
                                    '{0, 1, 1, 1}, low, '{0, 0, 0, 1}));
      reasons.push_back(check_train("three late slips in service with lock", '{20, 80, 140},
                                    '{0, 0, 0}, high, '{0, 0, 0}));
      reasons.push_back(check_train("a train begun out of service", '{20, 80}, '{0, 0},
                                    late_service, '{-1, -1}));
      reasons.push_back(check_train("an aided train turns", '{20, 80}, '{0, 1}, late_service,
                                    '{-1, 1}));
      reasons.push_back(check_train("third slip 1,023 cycles after the second", '{20, 80, 1103},
                                    '{0, 0, 0}, low, '{0, 0, -1}));
      reasons.push_back(check_train("third slip 1,024 cycles after the second", '{20, 80, 1104},
                                    '{0, 0, 0}, low, '{0, 0, 0}));
      options = low;
      options.gain_edge = 110;
      reasons.push_back(check_train("a gain change between the second and the third",
                                    '{20, 80, 140, 200, 260}, '{0, 0, 0, 0, 0}, options,
                                    '{0, 0, 0, 0, -1}));
      options = late_service;
      options.gain_edge = 110;
      reasons.push_back(check_train("a gain change in an aided train", '{20, 80, 140, 200},
                                    '{0, 0, 1, 1}, options, '{-1, -1, 0, 0}));
      options = low;
      options.manual_block = 91;
      reasons.push_back(check_train("the second slip in manual mode", '{20, 80, 140, 200},
                                    '{0, 0, 0, 0}, options, '{0, DONT_CARE, 0, -1}));

      // Lock rises after the first slip, which steps F out of service, and falls with the
      // window of the second, so the rise has taken the aid from the train before the turn
      reasons.push_back(check_train("a rise of lock in an aided train", '{20, 200, 260},
                                    '{0, 1, 1}, train_options(50, LOCK_JUDGED), '{-1, 0, 0},
                                    '{0, 1, 0}));
      foreach (reasons[index]) begin
        if (reasons[index] == "") continue;
        if (report != "") report = {report, "; "};
        report = {report, reasons[index]};
      end
      return report;
    endfunction

    // A window on a closed eye without a slip wants a ramp. In service a live train of two
    // slips holds it, one slip does not, and the ramp then ends the train. Out of service no
    // train holds a ramp.
    function string check_escape_train();
      string names[3] = '{"two slips in service", "one slip in service",
                          "two slips out of service"};
      int slips[3] = '{2, 1, 2};
      longint service_edges[3] = '{10, 10, -1};
      bit held[3] = '{1'b1, 1'b0, 1'b0};
      foreach (names[index]) begin
        stg_ref_scenario #(LANES, VARIANT) scenario;
        train_options_t options;
        longint closed_first[$];
        bit early_slip[$];
        longint slip_blocks[$];
        longint aid[$];
        bit locked[$];
        string reason;
        closed_first = (slips[index] == 2) ? '{20, 80} : '{20};
        early_slip = (slips[index] == 2) ? '{0, 0} : '{0};
        options = train_options(service_edges[index], LOCK_NEVER);
        options.excursion_first = 140;
        scenario = new();
        reason = scenario.run_train(closed_first, early_slip, options, slip_blocks, aid, locked);
        if (reason != "") return {names[index], ": ", reason};
        if (slip_blocks.size() != slips[index])
          return $sformatf("%s: %0d slips", names[index], slip_blocks.size());
        if (held[index] ? (scenario.model.ramps != 0 || scenario.model.ramps_held == 0) :
            scenario.model.ramps == 0)
          return $sformatf("%s: %0d ramps, %0d held", names[index], scenario.model.ramps,
                           scenario.model.ramps_held);
        if (slips[index] == 1 && scenario.model.train.count != 0)
          return $sformatf("%s: K %0d after the ramp", names[index],
                           scenario.model.train.count);
      end
      return "";
    endfunction

    // The gain step moves vga_code after edge 3, so the hold loads 16 on edge 4 and reads 0
    // again on the cycle that ends with edge 21. Lock falls on edge F, the hold loads 64 on
    // edge F + 1, and the two-block windows judged on the cycles that end with edges F + 2 to
    // F + 64 see it above 0, so the first ramp starts on edge F + 66. Without cdr_service the
    // first window judged starts the ramp. Adaptation writes nothing from a block whose
    // adapt_run cycle has cdr_service 1 and the count above 0.
    function string check_level_hold();
      longint first_judged;
      first_judged = longint'(ffe_span(VARIANT, LANES)) + LOOP_LATENCY;
      for (int service = 0; service < 2; service++) begin
        stg_ref_scenario #(LANES, VARIANT) gain;
        stg_ref_scenario #(LANES, VARIANT) adapt;
        stg_ref_scenario #(LANES, VARIANT) lock;
        longint fall_edge;
        longint load_edge;
        longint load;
        longint ramp_edge;
        longint held;
        int written[2];
        string reason;
        gain = new();
        reason = gain.run_hold_gain(service == 1, 1'b0, load_edge, load, ramp_edge, held, written);
        if (reason != "") return $sformatf("gain step, cdr_service %0d: %s", service, reason);
        if (load_edge != 4 || load != 16 || ramp_edge != (service ? 21 : first_judged) ||
            held != (service ? 21 - first_judged : 0)) begin
          return $sformatf("gain step, cdr_service %0d: hold of %0d loaded on edge %0d, %s",
                           service, load, load_edge,
                           $sformatf("ramp on edge %0d, %0d held", ramp_edge, held));
        end
        adapt = new();
        reason = adapt.run_hold_gain(service == 1, 1'b1, load_edge, load, ramp_edge, held, written);
        if (reason != "") return $sformatf("adaptation, cdr_service %0d: %s", service, reason);
        if ((service ? written[0] != 0 : written[0] == 0) || written[1] == 0) begin
          return $sformatf("adaptation, cdr_service %0d: %0d writes inside the hold, %0d after",
                           service, written[0], written[1]);
        end
        lock = new();
        reason = lock.run_hold_lock(service == 1, fall_edge, load_edge, load, ramp_edge, held);
        if (reason != "") return $sformatf("fall of lock, cdr_service %0d: %s", service, reason);
        if (load_edge != fall_edge + 1 || load != 64 ||
            ramp_edge != fall_edge + (service ? 66 : 0) || held != (service ? 33 : 0)) begin
          return $sformatf("lock fell on edge %0d, cdr_service %0d: hold of %0d on edge %0d, %s",
                           fall_edge, service, load, load_edge,
                           $sformatf("ramp on edge %0d, %0d held", ramp_edge, held));
        end
      end
      return "";
    endfunction

    // vga_code moves after edge n + 3 for a window-ending block captured on edge n
    function string run_agc_timing();
      int burst[];
      int zero[];
      longint burst_block;
      burst = new[LANES];
      zero = new[LANES];
      burst_block = FLIP_BLOCK + 20;
      for (int lane = 0; lane < LANES; lane++) begin
        zero[lane]  = 0;
        burst[lane] = 40;
      end
      write_ctrl(CTRL_AGC, 32'h0000_0001);  // one-cycle window, target 0, deadband 0
      model.commit_accepted(GROUPS'(1 << GRP_CTRL), 1'b1);
      for (longint number = 0; number <= burst_block + 6; number++) begin
        if (number == burst_block) model.step(pack(burst), 5'(number), 1'b1, 1'b0);
        else model.step(pack(zero), 5'(number), 1'b1, number == FLIP_BLOCK);
        if (model.errors.size() != 0) return model.errors[0];
        if (number < burst_block + 3 && model.exp_vga_code != VGA_RESET) begin
          return $sformatf("vga_code %0d after edge %0d", model.exp_vga_code, number);
        end
        if (number >= burst_block + 3 && model.exp_vga_code != VGA_RESET - 1) begin
          return $sformatf("vga_code %0d after edge %0d, expected %0d", model.exp_vga_code, number,
                           VGA_RESET - 1);
        end
        if (number == burst_block + 3 && !model.exp_signal_detect) return "no signal detect";
      end
      return "";
    endfunction

    // The offset update from block b is first used by block b + 3
    function string run_offset_timing();
      int level[];
      int zero[];
      int expected[5];
      longint first;
      level = new[LANES];
      zero  = new[LANES];
      first = FLIP_BLOCK + 10;
      for (int lane = 0; lane < LANES; lane++) begin
        level[lane] = 5;
        zero[lane]  = 0;
      end
      write_ctrl(CTRL_TRIM, 32'h0000_0001);  // tracking on, ofs_mu 0
      model.commit_accepted(GROUPS'(1 << GRP_CTRL), 1'b1);

      // Every slice appears once per block and moves 5 LSB per block at ofs_mu 0
      expected = '{5, 5, 5, 0, -5};
      for (longint number = 0; number <= first + 4; number++) begin
        if (number >= first) model.step(pack(level), 5'(0), 1'b1, 1'b0);
        else model.step(pack(zero), 5'(0), 1'b0, number == FLIP_BLOCK);
        if (model.errors.size() != 0) return model.errors[0];
      end
      for (int i = 0; i < 5; i++) begin
        stg_ref_block block;
        int seen;
        block = model.get(first + i);
        seen  = block.trimmed[0];
        if (seen != expected[i]) begin
          return $sformatf("block b + %0d trims lane 0 to %0d, expected %0d", i, seen, expected[i]);
        end
      end
      return "";
    endfunction
  endclass

  string failures[$];
  int checks;

  function automatic void expect_equal(string what, longint seen, longint expected);
    checks++;
    if (seen != expected)
      failures.push_back($sformatf("%s: seen %0d expected %0d", what, seen, expected));
  endfunction

  // HAND-WORKED UNIT CASES

  task automatic test_trim_hand();
    expect_equal("trim 10, unity", trim_sample(10, 128, 0), 10);
    expect_equal("trim -64, gain 255", trim_sample(-64, 255, 0), -127);
    expect_equal("trim 63, gain 255", trim_sample(63, 255, 0), 126);
    expect_equal("trim 63, offset -2048", trim_sample(63, 255, -2048), 127);
    expect_equal("trim -64, offset 2047", trim_sample(-64, 255, 2047), -128);
    expect_equal("trim 1, offset 8 rounds up", trim_sample(1, 128, 8), 1);
    expect_equal("trim 0, offset 8 rounds to -0", trim_sample(0, 128, 8), 0);
    expect_equal("trim 0, offset 9", trim_sample(0, 128, 9), -1);
    expect_equal("applied offset of -1", applied_offset(-1), -1);
    expect_equal("applied offset of 4096", applied_offset(4096), 1);
  endtask

  task automatic test_refs_hand();
    coef_grp_t coef;
    int shift_lr[4] = '{-36, -12, 12, 36};
    coef = set_default(VARIANT_LR).coef;
    for (int s = 0; s < 4; s++) begin
      for (int t = 0; t < 4; t++) begin
        expect_equal($sformatf("LR r(%0d,%0d)", s, t), branch_ref(coef, s, t), $signed(coef.level[t]
                     ) + shift_lr[s]);
      end
    end
    coef = set_default(VARIANT_SR).coef;
    expect_equal("SR th(2,0)", threshold(coef, 2, 0), -64);
    expect_equal("SR th(0,1)", threshold(coef, 0, 1), 0);
    expect_equal("SR th(3,2)", threshold(coef, 3, 2), 64);
    coef.feedback = -8'sd128;
    coef.level[0] = -8'sd128;
    expect_equal("r(0,0) at the rails", branch_ref(coef, 0, 0), 0);
    coef.level[3] = 8'sd127;
    expect_equal("r(0,3) at the rails", branch_ref(coef, 0, 3), 255);
    expect_equal("r(3,0) at the rails", branch_ref(coef, 3, 0), -255);
  endtask

  task automatic test_slicer_hand();
    coef_grp_t coef;
    int y[];
    int sym[];
    int err[];
    bit flag[];
    bit rail[];
    int expected_sym[] = '{1, 2, 0, 1, 2, 3, 1};
    int expected_err[] = '{32, -31, 32, -31, 32, -31, -2};
    bit expected_flag[] = '{1, 1, 1, 1, 1, 1, 0};
    coef = set_default(VARIANT_SR).coef;
    y = '{0, 1, -64, -63, 64, 65, -34};
    slicer_block(y, coef, 0, sym, err, flag, rail);
    for (int k = 0; k < y.size(); k++) begin
      expect_equal($sformatf("slicer y %0d decision", y[k]), sym[k], expected_sym[k]);
      expect_equal($sformatf("slicer y %0d error", y[k]), err[k], expected_err[k]);
      expect_equal($sformatf("slicer y %0d flag", y[k]), flag[k], expected_flag[k]);
      expect_equal($sformatf("slicer y %0d rail", y[k]), rail[k], 0);
    end

    // Rail flags
    y = '{127, -128, 126, -127};
    slicer_block(y, coef, 0, sym, err, flag, rail);
    expect_equal("rail at 127", rail[0], 1);
    expect_equal("rail at -128", rail[1], 1);
    expect_equal("no rail at 126", rail[2], 0);
    expect_equal("no rail at -127", rail[3], 0);

    // The carry selects the threshold set of lane 0
    coef = set_default(VARIANT_LR).coef;
    y = '{20};
    slicer_block(y, coef, 0, sym, err, flag, rail);
    expect_equal("carry 0, y 20", sym[0], 3);
    slicer_block(y, coef, 3, sym, err, flag, rail);
    expect_equal("carry 3, y 20", sym[0], 1);
  endtask

  // Errors of numerator / denominator times the branch references of random blocks
  task automatic pd_scale_case(string name, variant_e variant, bit scale, coef_grp_t coef,
                               int numerator, int denominator, int tolerance);
    int sym[];
    int err[];
    bit rail[];
    int previous;
    int reference;
    bit exact;
    longint total;
    longint first_total;
    longint first_expected;
    longint centre;
    coef_grp_t no_feedback;
    sym = new[PD_SCALE_LANES];
    err = new[PD_SCALE_LANES];
    rail = new[PD_SCALE_LANES];
    no_feedback = coef;
    no_feedback.feedback = '0;
    total = 0;
    first_total = 0;
    for (int block = 0; block < PD_SCALE_BLOCKS; block++) begin
      exact = 1'b1;
      previous = $urandom_range(0, 3);
      for (int k = 0; k < PD_SCALE_LANES; k++) begin
        sym[k] = $urandom_range(0, 3);
        rail[k] = 1'b0;
        reference = branch_ref(coef, previous, sym[k]);
        if ((numerator * reference) % denominator != 0) exact = 1'b0;
        err[k]   = numerator * reference / denominator;
        previous = sym[k];
      end
      expect_equal($sformatf("%s block %0d errors an exact scale", name, block), exact, 1);
      total += pd_sum(variant, sym, err, rail, coef, scale);
      first_total += pd_sum(VARIANT_LR, sym, err, rail, no_feedback, 1'b0);
    end

    // Mean of the first sum, 5 * (g - 1) * lambda * beta a lane
    first_expected = 5 * longint'(numerator) * $signed(coef.level[2]) * $signed(coef.feedback) *
        (PD_SCALE_LANES - PD_FIRST) / (longint'(denominator) << FB_FRAC);
    centre = (variant == VARIANT_LR || scale) ? 0 : first_expected;
    expect_equal($sformatf("%s mean pd_sum within %0d of %0d", name, tolerance, centre),
                 abs_value(total - centre * PD_SCALE_BLOCKS) <= longint'(tolerance) *
                 PD_SCALE_BLOCKS, 1);
    if (variant == VARIANT_LR || scale) begin
      expect_equal($sformatf("%s mean of the first sum within 1/8 of %0d", name, first_expected),
                   8 * abs_value(first_total - first_expected * PD_SCALE_BLOCKS) <=
                   abs_value(first_expected) * PD_SCALE_BLOCKS, 1);
    end
  endtask

  // LR reset references at g = 5/4 (+1.9 dB) through the slicer, so the outer ones rail. With
  // every reference a multiple of 4 the errors of the other lanes are exact.
  task automatic pd_rail_case();
    coef_grp_t coef;
    int y[];
    int data[];
    int sym[];
    int err[];
    bit flag[];
    bit rail[];
    bit no_rail[];
    int carry;
    int previous;
    int reference;
    int rails;
    longint masked_total;
    longint unmasked_total;
    coef = set_default(VARIANT_LR).coef;
    y = new[PD_SCALE_LANES];
    data = new[PD_SCALE_LANES];
    no_rail = new[PD_SCALE_LANES];
    masked_total = 0;
    unmasked_total = 0;
    for (int block = 0; block < PD_SCALE_BLOCKS; block++) begin
      carry = $urandom_range(0, 3);
      previous = carry;
      for (int k = 0; k < PD_SCALE_LANES; k++) begin
        data[k]   = $urandom_range(0, 3);
        reference = branch_ref(coef, previous, data[k]);
        expect_equal($sformatf("+1.9 dB block %0d lane %0d reference exact", block, k),
                     reference % 4, 0);
        y[k] = int'(sat_signed(5 * reference / 4, Y_W));
        no_rail[k] = 1'b0;
        previous = data[k];
      end
      slicer_block(y, coef, carry, sym, err, flag, rail);
      rails = 0;
      for (int k = 0; k < PD_SCALE_LANES; k++) begin
        expect_equal($sformatf("+1.9 dB block %0d lane %0d decision", block, k), sym[k], data[k]);
        if (rail[k]) rails++;
      end
      expect_equal($sformatf("+1.9 dB block %0d has railed lanes", block), rails > 0, 1);
      masked_total += pd_sum(VARIANT_LR, sym, err, rail, coef, 1'b0);
      unmasked_total += pd_sum(VARIANT_LR, sym, err, no_rail, coef, 1'b0);
    end

    // The mask keeps 50 of the 64 patterns of d_{k-2} .. d_k, and over those the scale part
    // has a mean of 0.42 a lane, so the masked sum is not centred on zero.
    expect_equal($sformatf("+1.9 dB mean pd_sum within %0d of %0d", PD_TOL_RAIL, PD_MEAN_RAIL),
                 abs_value(masked_total - PD_MEAN_RAIL * PD_SCALE_BLOCKS) <=
                 PD_TOL_RAIL * PD_SCALE_BLOCKS, 1);
    expect_equal($sformatf("+1.9 dB mean pd_sum without the mask within %0d of %0d", PD_TOL_LR,
                           PD_MEAN_UNMASKED), abs_value(
                 unmasked_total - PD_MEAN_UNMASKED * PD_SCALE_BLOCKS) <=
                 PD_TOL_LR * PD_SCALE_BLOCKS, 1);
  endtask

  task automatic test_pd_hand();
    coef_grp_t coef;
    int sym[] = '{3, 0, 1, 2};
    int err[] = '{5, -7, 2, 9};
    bit rail[] = '{0, 0, 0, 0};
    int y[] = '{-50, 10, 127, 70, -20, 40};
    int expected_sym[] = '{1, 2, 3, 2, 1, 3};
    int expected_err[] = '{10, -2, 43, 10, -8, -20};
    bit no_rail[] = '{0, 0, 0, 0, 0, 0};
    int railed_sym[];
    int railed_err[];
    bit railed_flag[];
    bit railed[];

    // Scale of the references
    coef = set_default(VARIANT_LR).coef;
    pd_scale_case("LR reset, g - 1 = -1/4", VARIANT_LR, 1'b0, coef, -1, 4, PD_TOL_LR);
    pd_scale_case("LR reset, g - 1 = 1/4", VARIANT_LR, 1'b0, coef, 1, 4, PD_TOL_LR);
    coef = set_default(VARIANT_SR).coef;
    coef.feedback = FB_W'(20);
    pd_scale_case("SR tap 20, g - 1 = -1", VARIANT_SR, 1'b0, coef, -1, 1, PD_TOL_SR);
    pd_scale_case("SR tap 20, g - 1 = 1", VARIANT_SR, 1'b0, coef, 1, 1, PD_TOL_SR);
    pd_scale_case("SR tap 20, g - 1 = -1, scaled", VARIANT_SR, 1'b1, coef, -1, 1,
                  PD_TOL_SR_SCALE);
    pd_scale_case("SR tap 20, g - 1 = 1, scaled", VARIANT_SR, 1'b1, coef, 1, 1,
                  PD_TOL_SR_SCALE);
    pd_rail_case();

    // Four lanes. pd_2 = -13, pd_3 = -11, g_2 = 21, g_3 = -2, and (45 * 19 + 64) >>> 7 = 7.
    // A tap of -45 gives (-855 + 64) >>> 7 = -7. SR keeps the first sum at every tap while
    // cdr_scale is 0 and takes the second as LR does once it is 1.
    coef.feedback = FB_W'(45);
    expect_equal("four lanes, LR h 45", pd_sum(VARIANT_LR, sym, err, rail, coef, 1'b0), -31);
    expect_equal("four lanes, LR h 45, scaled", pd_sum(VARIANT_LR, sym, err, rail, coef, 1'b1),
                 -31);
    expect_equal("four lanes, SR h 45", pd_sum(VARIANT_SR, sym, err, rail, coef, 1'b0), -24);
    expect_equal("four lanes, SR h 45, scaled", pd_sum(VARIANT_SR, sym, err, rail, coef, 1'b1),
                 -31);
    coef.feedback = FB_W'(-45);
    expect_equal("four lanes, LR h -45", pd_sum(VARIANT_LR, sym, err, rail, coef, 1'b0), -17);
    expect_equal("four lanes, SR h -45", pd_sum(VARIANT_SR, sym, err, rail, coef, 1'b0), -24);
    expect_equal("four lanes, SR h -45, scaled",
                 pd_sum(VARIANT_SR, sym, err, rail, coef, 1'b1), -17);
    coef.feedback = '0;
    expect_equal("four lanes, LR h 0", pd_sum(VARIANT_LR, sym, err, rail, coef, 1'b0), -24);
    expect_equal("four lanes, SR h 0, scaled", pd_sum(VARIANT_SR, sym, err, rail, coef, 1'b1),
                 -24);

    // Six lanes with lane 2 at the rail, so k = 2 and 3 drop. pd_4 = 2, pd_5 = 44, g_4 = 10,
    // g_5 = 8, and (64 * 18 + 64) >>> 7 = 9. Without the mask pd_2 = 49, pd_3 = -13, g_2 = -2,
    // g_3 = 129, and the sum is 82 - ((64 * 145 + 64) >>> 7) = 9. SR gives the first sums, 46
    // and 82, while cdr_scale is 0.
    coef = set_default(VARIANT_LR).coef;
    slicer_block(y, coef, 0, railed_sym, railed_err, railed_flag, railed);
    for (int k = 0; k < y.size(); k++) begin
      expect_equal($sformatf("railed block lane %0d decision", k), railed_sym[k], expected_sym[k]);
      expect_equal($sformatf("railed block lane %0d error", k), railed_err[k], expected_err[k]);
      expect_equal($sformatf("railed block lane %0d rail", k), railed[k], k == 2);
    end
    expect_equal("six lanes, lane 2 railed, LR h 64",
                 pd_sum(VARIANT_LR, railed_sym, railed_err, railed, coef, 1'b0), 37);
    expect_equal("six lanes, no mask, LR h 64",
                 pd_sum(VARIANT_LR, railed_sym, railed_err, no_rail, coef, 1'b0), 9);
    expect_equal("six lanes, lane 2 railed, SR h 64",
                 pd_sum(VARIANT_SR, railed_sym, railed_err, railed, coef, 1'b0), 46);
    expect_equal("six lanes, no mask, SR h 64",
                 pd_sum(VARIANT_SR, railed_sym, railed_err, no_rail, coef, 1'b0), 82);
    expect_equal("six lanes, lane 2 railed, SR h 64, scaled",
                 pd_sum(VARIANT_SR, railed_sym, railed_err, railed, coef, 1'b1), 37);
    expect_equal("six lanes, no mask, SR h 64, scaled",
                 pd_sum(VARIANT_SR, railed_sym, railed_err, no_rail, coef, 1'b1), 9);
  endtask

  task automatic test_decode_hand();
    ctrl_grp_t ctrl;
    int sym[] = '{0, 1, 2, 3};
    bit flag[] = '{0, 1, 0, 0};
    int bits[];
    bit rel[];
    ctrl = ctrl_default(VARIANT_LR);
    decode_block(sym, flag, ctrl, 0, 1'b0, 1'b1, bits, rel);
    expect_equal("gray 0", bits[0], 0);
    expect_equal("gray 1", bits[1], 1);
    expect_equal("gray 2", bits[2], 3);
    expect_equal("gray 3", bits[3], 2);
    expect_equal("reliability lane 1", rel[1], 1);
    expect_equal("reliability lane 2", rel[2], 0);
    ctrl.precode_en = 1'b1;
    decode_block(sym, flag, ctrl, 3, 1'b1, 1'b1, bits, rel);
    expect_equal("precoded lane 0", bits[0], gray_bits(2'd3));
    expect_equal("precoded lane 1", bits[1], gray_bits(2'd1));
    expect_equal("precoded lane 3", bits[3], gray_bits(2'd1));
    expect_equal("precoded reliability lane 0", rel[0], 1);
    expect_equal("precoded reliability lane 2", rel[2], 1);
    expect_equal("precoded reliability lane 3", rel[3], 0);
    ctrl.precode_en = 1'b0;
    ctrl.lane_rev   = 1'b1;
    ctrl.bit_swap   = 1'b1;
    decode_block(sym, flag, ctrl, 0, 1'b0, 1'b0, bits, rel);
    expect_equal("reversed and swapped lane 3", bits[3], 0);
    expect_equal("reversed and swapped lane 2", bits[2], 2);
    expect_equal("reversed and swapped lane 0", bits[0], 1);
    expect_equal("no flags in SR", rel[2], 0);
  endtask

  task automatic test_loop_hand();
    loop_state_t state;
    loop_state_t next;
    set_t set;
    set = set_default(VARIANT_LR);
    expect_equal("sh(3, 12)", loop_shift(3, 12), 48);
    expect_equal("sh(-3, 18)", loop_shift(-3, 18), -1);
    expect_equal("sh(5, 16)", loop_shift(5, 16), 5);

    // Proportional clamp at pmax 64, integrator from ki 21
    state = '0;
    next  = loop_step(state, 100000, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("theta after a large pd", next.theta, 64 << 12);
    expect_equal("F after a large pd", next.integrator, 64'sd102400000);
    expect_equal("f after a large pd", next.freq, 3125);
    next = loop_step(next, -100000, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("theta uses the f of the old F", next.theta, 3125);
    expect_equal("F back to 0", next.integrator, 0);

    // The ramp adds inside the clamp
    next = loop_step(state, 0, 4 << 12, 1'b0, 1'b0, set, 1'b0);
    expect_equal("ramp alone", next.theta, 4 << 12);
    next = loop_step(state, 100000, 4 << 12, 1'b0, 1'b0, set, 1'b0);
    expect_equal("ramp inside the clamp", next.theta, 64 << 12);

    // Small sums accumulate, and f rounds halves upwards
    next = state;
    for (int block = 0; block < 15; block++) next = loop_step(next, 1, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("fifteen sums of 1 in F", next.integrator, 15360);
    expect_equal("F of 15360 rounds to f 0", next.freq, 0);
    next = loop_step(next, 1, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("F of one half rounds up to f 1", next.freq, 1);
    next = state;
    next = loop_step(next, -16, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("F of minus one half rounds up to f 0", next.freq, 0);
    next = loop_step(next, -1, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("F below minus one half gives f -1", next.freq, -1);

    // Frequency aid of the slips judged on the block
    next = loop_step(state, 3000, 0, 1'b1, 1'b0, set, 1'b0);
    expect_equal("late slip aid", next.freq, -16226);
    expect_equal("late slip aid, F", next.integrator, 3072000 - (255 << 21));
    next = loop_step(state, -3000, 0, 1'b0, 1'b1, set, 1'b0);
    expect_equal("early slip aid", next.freq, 16226);
    set.gear.faid_en = 1'b0;
    next = loop_step(state, 3000, 0, 1'b1, 1'b0, set, 1'b0);
    expect_equal("no aid in the tracking gear", next.freq, 94);
    set.gear.faid_en = 1'b1;

    // With the aid held the acquisition gear keeps its slips from F: 3000 << 10 alone
    next = loop_step(state, 3000, 0, 1'b1, 1'b0, set, 1'b1);
    expect_equal("late slip in service, F", next.integrator, 3072000);
    expect_equal("late slip in service, f", next.freq, 94);
    next = loop_step(state, -3000, 0, 1'b0, 1'b1, set, 1'b1);
    expect_equal("early slip in service, F", next.integrator, -3072000);
    expect_equal("early slip in service, f", next.freq, -94);
    next = loop_step(state, 3000, 0, 1'b0, 1'b0, set, 1'b1);
    expect_equal("no slip in service, F", next.integrator, 3072000);

    // A slow integrator (ki 25) keeps a sum that a floored step would drop
    set.gear.ki = 5'd25;
    next = loop_step(state, 3, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("sum of 3 at ki 25", next.integrator, 192);
    set.gear.ki = 5'd21;

    // Frequency limit
    state.integrator = 35'(64'sd13194133504);
    state.freq = 20'(FREQ_MAX);
    next = loop_step(state, 1000, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("F limit", next.integrator, 64'sd13194133504);
    expect_equal("f limit", next.freq, FREQ_MAX);
    state.integrator = 35'(-64'sd13194133504);
    state.freq = 20'(-FREQ_MAX);
    next = loop_step(state, -1000, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("f lower limit", next.freq, -FREQ_MAX);

    // Manual mode moves one code the short way round
    set.ctrl.cdr_manual = 1'b1;
    set.ctrl.manual_code = 7'd5;
    state = '0;
    state.theta = {7'd120, 16'h1234};
    state.integrator = 35'sd777 <<< 15;
    state.freq = 20'sd777;
    next = loop_step(state, 5000, 0, 1'b1, 1'b0, set, 1'b0);
    expect_equal("manual step up across the wrap", next.theta, {7'd121, 16'h1234});
    expect_equal("manual holds F", next.integrator, 777 <<< 15);
    expect_equal("manual holds f", next.freq, 777);
    state.theta = {7'd5, 16'h0};
    next = loop_step(state, 0, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("manual hold", next.theta, {7'd5, 16'h0});
    state.theta = {7'd9, 16'h0};
    next = loop_step(state, 0, 0, 1'b0, 1'b0, set, 1'b0);
    expect_equal("manual step down", next.theta, {7'd8, 16'h0});
  endtask

  // Blocks taken in from reset with closed counts c[n]. pd_d[n] is the pd_in of the block that
  // block n classifies, so it is fed four blocks earlier. slips[n] is {late, early} of block n.
  task automatic run_blocks(input ctrl_grp_t ctrl, input int closed[$], input int classified[$],
                            output run_state_t state, output bit [1:0] slips[$]);
    bit late;
    bit early;
    state = '0;
    slips.delete();
    foreach (closed[n]) begin
      int pd_in;
      pd_in = (n + CDR_EYE_LAG < classified.size()) ? classified[n+CDR_EYE_LAG] : 0;
      state = run_step(state, pd_in, closed[n], ctrl, late, early);
      slips.push_back({late, early});
    end
  endtask

  // Blocks with slips, as the block number and L or E, in block order
  function automatic string slip_list(bit [1:0] slips[$]);
    string text;
    text = "";
    foreach (slips[n]) begin
      if (slips[n] != 2'b00) text = {text, $sformatf(" %0d%s", n, slips[n][1] ? "L" : "E")};
    end
    return text;
  endfunction

  function automatic void expect_slips(string what, bit [1:0] slips[$], string expected);
    checks++;
    if (slip_list(slips) != expected)
      failures.push_back($sformatf("%s: slips%s, expected%s", what, slip_list(slips), expected));
  endfunction

  // Open run, a closed burst, open run. Eight blocks of c = noise open the eye on block 7, and
  // the burst of length blocks with c = 16 starts at block 12. pd_d is first_pd up to the end of
  // the burst and second_pd from there on.
  task automatic burst_pattern(input ctrl_grp_t ctrl, input int length, input int first_pd,
                               input int second_pd, input int noise, output run_state_t state,
                               output bit [1:0] slips[$]);
    int closed[$];
    int classified[$];
    for (int n = 0; n < 12 + length + 16; n++) begin
      closed.push_back((n >= 12 && n < 12 + length) ? 16 : noise);
      classified.push_back((n < 7) ? 0 : (n < 12 + length) ? first_pd : second_pd);
    end
    run_blocks(ctrl, closed, classified, state, slips);
  endtask

  task automatic test_run_hand();
    run_state_t       state;
    ctrl_grp_t        ctrl;
    ctrl_grp_t        narrow;
    bit               late;
    bit               early;
    int               closed    [$];
    int               classified[$];
    bit         [1:0] slips     [$];
    ctrl = ctrl_default(VARIANT_LR);

    // Reset values per variant
    expect_equal("LR eye_thr", ctrl.eye_thr, 12);
    expect_equal("LR eye_open", ctrl.eye_open, 32);
    expect_equal("LR eye_closed", ctrl.eye_closed, 56);
    expect_equal("SR eye_thr", ctrl_default(VARIANT_SR).eye_thr, 16);
    expect_equal("SR eye_open", ctrl_default(VARIANT_SR).eye_open, 32);
    expect_equal("SR eye_closed", ctrl_default(VARIANT_SR).eye_closed, 48);
    expect_equal("lock_eye_thr", ctrl.lock_eye_thr, 88);

    // Fill count: seven blocks of c = 0 leave E closed, the eighth opens it
    state = '0;
    for (int n = 0; n < 7; n++) begin
      state = run_step(state, 0, 0, ctrl, late, early);
      expect_equal($sformatf("E held on block %0d", n), state.eye, 0);
    end
    expect_equal("fill after seven blocks", state.fill, 7);
    state = run_step(state, 0, 0, ctrl, late, early);
    expect_equal("block 7 opens the eye", state.eye, 1);
    expect_equal("fill saturates", state.fill, 7);

    // Hysteresis on W, with eye_open 32 and eye_closed 56
    closed = '{0, 0, 0, 0, 0, 0, 0, 0, 16, 16, 16, 8, 1, 0, 0, 0, 0, 0};
    classified = '{};
    for (int n = 0; n < closed.size(); n++) classified.push_back(0);
    state = '0;
    foreach (closed[n]) begin
      state = run_step(state, 0, closed[n], ctrl, late, early);
      case (n)
        8: expect_equal("W 16 open", state.eye, 1);
        9: expect_equal("W 32 holds open", state.eye, 1);
        11: expect_equal("W 56 holds open", state.eye, 1);
        12: expect_equal("W 57 closes", state.eye, 0);
        15: expect_equal("W 57 stays closed", state.eye, 0);
        16: expect_equal("W 41 holds closed", state.eye, 0);
        17: expect_equal("W 25 opens", state.eye, 1);
        default: ;
      endcase
    end
    expect_equal("stored sum of blocks 11 to 17", state.count_sum, 9);

    // Centred window: the block that opens the eye classifies the block four before it
    closed = '{0, 0, 0, 0, 0, 0, 0, 0};
    state = '0;
    foreach (closed[n]) begin
      state = run_step(state, (n == 3) ? 77 : (n == 4) ? -5 : 0, 0, ctrl, late, early);
    end
    expect_equal("entry sum from block 3", state.entry_sum, 77);
    expect_equal("snapshot of the opening block", state.snapshot, SIDE_EARLY);
    state = run_step(state, 0, 0, ctrl, late, early);
    expect_equal("entry sum of blocks 3 and 4", state.entry_sum, 72);

    // A burst of four closed blocks closes the eye from block 15 to block 21 (classified blocks
    // 11 to 17), and the open run after it has its entry side on block 23
    burst_pattern(ctrl, 4, -10, 10, 0, state, slips);
    expect_slips("four closed blocks, late then early", slips, " 23L");
    burst_pattern(ctrl, 4, 10, -10, 0, state, slips);
    expect_slips("four closed blocks, early then late", slips, " 23E");
    burst_pattern(ctrl, 4, 10, 10, 0, state, slips);
    expect_slips("four closed blocks, same side", slips, "");

    // Two closed blocks leave W at 32 and the eye open in LR, also over a W of 12 from noise
    burst_pattern(ctrl, 2, -10, 10, 0, state, slips);
    expect_slips("two closed blocks in LR", slips, "");
    burst_pattern(ctrl, 2, -10, 10, 2, state, slips);
    expect_slips("two closed blocks over c = 2 in LR", slips, "");
    burst_pattern(ctrl, 3, -10, 10, 2, state, slips);
    expect_slips("three closed blocks over c = 2 in LR", slips, " 22L");
    burst_pattern(ctrl_default(VARIANT_SR), 2, -10, 10, 2, state, slips);
    expect_slips("two closed blocks over c = 2 in SR", slips, "");
    burst_pattern(ctrl_default(VARIANT_SR), 3, -10, 10, 2, state, slips);
    expect_slips("three closed blocks over c = 2 in SR", slips, " 22L");

    // A closed run longer than the window: twelve closed blocks
    burst_pattern(ctrl, 12, -10, 10, 0, state, slips);
    expect_slips("twelve closed blocks", slips, " 31L");

    // Exit side where W last rose past eye_open: the run is late while W < 32 (classified blocks
    // 7 to 10) and early after it (11 and 12); a side taken at the end of the run would call
    // the slip an excursion, and the other way round
    closed = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 16, 16, 16, 16, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    classified = '{0, 0, 0, 0, 0, 0, 0, -50, -50, -50, -50, 100, 100, 0, 0, 0, 0, 0, 0, 0, 60, 60};
    run_blocks(ctrl, closed, classified, state, slips);
    expect_slips("exit side before W rose, late then early", slips, " 21L");
    classified = '{0, 0, 0, 0, 0, 0, 0, 50, 50, 50, 50, -100, -100, 0, 0, 0, 0, 0, 0, 0, 60, 60};
    run_blocks(ctrl, closed, classified, state, slips);
    expect_slips("exit side before W rose, early then early", slips, "");
    expect_equal("stored exit side", state.exit_side, SIDE_EARLY);

    // An open run shorter than R (eye_closed 40): W is 30 on block 20 and 46 on block 21, so the
    // closed run is judged on block 21 with the side of block 20 alone
    narrow = ctrl;
    narrow.eye_closed = 8'd40;
    closed = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 16, 16, 16, 0, 0, 10, 10, 10, 0, 0, 0, 16, 0, 0, 0, 0};
    classified = '{0, 0, 0, 0, 0, 0, 0, -50, -50, -50, -50, -50, -50, 0, 0, 0, 0, 0, 0, 0, 30};
    run_blocks(narrow, closed, classified, state, slips);
    expect_slips("one-block open run judged as it closes", slips, " 21L");
    expect_equal("exit side of the one-block run", state.exit_side, SIDE_EARLY);

    // First open run since reset
    burst_pattern(ctrl, 0, 0, 0, 0, state, slips);
    expect_slips("first open run after reset", slips, "");
    expect_equal("nothing pending after reset", state.pending, 0);
    expect_equal("no exit side yet", state.exit_side, SIDE_NONE);
  endtask

  task automatic test_lock_hand();
    lock_state_t  state;
    lock_window_t window;
    ctrl_grp_t    ctrl;
    bit           done;
    ctrl = ctrl_default(VARIANT_LR);
    ctrl.lock_window = 4'd2;
    ctrl.lock_good = 2'd1;
    state = '0;

    // Two good windows of four blocks raise lock at the second judgement
    for (int count = 0; count < 2; count++) begin
      for (int block = 0; block < 4; block++) begin
        state = lock_accumulate(state, 50, 2, 1'b0, ctrl, window, done);
        expect_equal($sformatf("window end at block %0d", block), done, block == 3);
      end
      state = lock_judge(state, window, 0, ctrl);
      expect_equal($sformatf("lock after good window %0d", count), state.lock, count == 1);
    end

    // Mean closed count above lock_eye_thr: 16 * 24 >> 2 = 96 > 88
    for (int block = 0; block < 4; block++) begin
      state = lock_accumulate(state, 0, 6, 1'b0, ctrl, window, done);
    end
    expect_equal("closed eye in 1/16 lane", window_closed(window, ctrl), 96);
    state = lock_judge(state, window, 0, ctrl);
    expect_equal("closed eye drops lock", state.lock, 0);

    // Mean pd above lol_pd_thr
    for (int count = 0; count < 2; count++) begin
      for (int block = 0; block < 4; block++) state = lock_accumulate(state, 0, 0, 1'b0, ctrl, window, done);
      state = lock_judge(state, window, 0, ctrl);
    end
    expect_equal("relocked", state.lock, 1);
    for (int block = 0; block < 4; block++) state = lock_accumulate(state, 1100, 0, 1'b0, ctrl, window, done);
    state = lock_judge(state, window, 0, ctrl);
    expect_equal("mean 1100 drops lock", state.lock, 0);

    // Drift against f on the previous judging cycle
    for (int count = 0; count < 2; count++) begin
      for (int block = 0; block < 4; block++) state = lock_accumulate(state, 0, 0, 1'b0, ctrl, window, done);
      state = lock_judge(state, window, 1000, ctrl);
    end
    expect_equal("drift 1000 then 0 keeps lock", state.lock, 1);
    for (int block = 0; block < 4; block++) state = lock_accumulate(state, 0, 0, 1'b0, ctrl, window, done);
    state = lock_judge(state, window, 1000 + 16385, ctrl);
    expect_equal("drift 16385 drops lock", state.lock, 0);

    // One slip: neither good nor bad below lol_slips, so lock holds and the good run restarts
    ctrl.lol_slips = 8'd4;
    for (int count = 0; count < 2; count++) begin
      for (int block = 0; block < 4; block++) state = lock_accumulate(state, 0, 0, 1'b0, ctrl, window, done);
      state = lock_judge(state, window, 17385, ctrl);
    end
    expect_equal("relocked after drift", state.lock, 1);
    for (int block = 0; block < 4; block++) state = lock_accumulate(state, 0, 0, block == 1, ctrl, window, done);
    state = lock_judge(state, window, 17385, ctrl);
    expect_equal("one slip holds lock", state.lock, 1);
    expect_equal("one slip restarts the good run", state.good_run, 0);
    ctrl.lol_slips = 8'd1;
    for (int block = 0; block < 4; block++) state = lock_accumulate(state, 0, 0, block == 2, ctrl, window, done);
    state = lock_judge(state, window, 17385, ctrl);
    expect_equal("one slip at lol_slips 1 drops lock", state.lock, 0);
  endtask

  task automatic test_escape_hand();
    ramp_state_t                    state;
    ramp_state_t                    next;
    lock_window_t                   window;
    set_t                           set;
    longint                         ramp;
    logic        [LEVEL_HOLD_W-1:0] hold;
    set = set_default(VARIANT_LR);
    set.ctrl.lock_window = 4'd2;
    window = '0;
    window.closed_total = 24'd23;
    expect_equal("closed 92 wants a ramp", escape_wanted(window, set), 1);
    window.closed_total = 24'd22;
    expect_equal("closed 88 does not", escape_wanted(window, set), 0);
    window.closed_total = 24'd23;
    window.slips = 8'd1;
    expect_equal("no ramp after a slip", escape_wanted(window, set), 0);
    window.slips = 8'd0;
    set.gear.faid_en = 1'b0;
    expect_equal("no ramp in the tracking gear", escape_wanted(window, set), 0);
    set.gear.faid_en = 1'b1;

    // esc_step 4 sixteenths per block until an open block after 32 ramp blocks
    state = '0;
    state.on = 1'b1;
    ramp = ramp_step(state, 1'b0, set, 1'b1, 1'b1, next);
    expect_equal("ramp on an open block before the delay", ramp, 4 << 12);
    expect_equal("ramp block counted", next.applied, 1);
    state.applied = 8'd32;
    ramp = ramp_step(state, 1'b0, set, 1'b0, 1'b1, next);
    expect_equal("block not taken in", ramp, 0);
    expect_equal("ramp holds", next.on, 1);
    ramp = ramp_step(state, 1'b0, set, 1'b1, 1'b0, next);
    expect_equal("closed block after the delay", ramp, 4 << 12);
    ramp = ramp_step(state, 1'b0, set, 1'b1, 1'b1, next);
    expect_equal("open block ends the ramp", next.on, 0);
    expect_equal("no ramp on the block that ends it", ramp, 0);
    expect_equal("mask after the ramp", next.mask, 32);
    ramp = ramp_step(state, 1'b1, set, 1'b1, 1'b0, next);
    expect_equal("a flip ends the ramp", next.on, 0);
    state = next;
    ramp = ramp_step(state, 1'b1, set, 1'b1, 1'b0, next);
    expect_equal("mask counts down", next.mask, 31);

    // Level hold count of 16 cycle windows
    hold = '0;
    hold = level_hold_step(hold, 1'b0, 6);
    expect_equal("level hold stays at 0", hold, 0);
    hold = level_hold_step(hold, 1'b1, 6);
    expect_equal("level hold at agc_window 6", hold, 1024);
    hold = level_hold_step(hold, 1'b0, 6);
    expect_equal("level hold counts down", hold, 1023);
    hold = level_hold_step(hold, 1'b1, 0);
    expect_equal("level hold at agc_window 0", hold, 16);
    hold = level_hold_step(hold, 1'b1, 15);
    expect_equal("level hold at agc_window 15", hold, 524288);
    hold = 20'd1;
    hold = level_hold_step(hold, 1'b0, 6);
    expect_equal("level hold reaches 0", hold, 0);

    // The hold, lock and a holding slip train stop a ramp only in service
    expect_equal("in service, in lock", escape_held(1'b1, 1'b1, '0, 1'b0), 1);
    expect_equal("in service, count 1", escape_held(1'b1, 1'b0, 20'd1, 1'b0), 1);
    expect_equal("in service, count 0, no lock", escape_held(1'b1, 1'b0, '0, 1'b0), 0);
    expect_equal("in service, slip train", escape_held(1'b1, 1'b0, '0, 1'b1), 1);
    expect_equal("out of service, in lock, count 1024, slip train",
                 escape_held(1'b0, 1'b1, 20'd1024, 1'b1), 0);
  endtask

  // SLIP TRAIN STATE

  function automatic slip_train_t train_of(int count, bit aided, side_e side, int age);
    slip_train_t train;
    train.count = 2'(count);
    train.aided = aided;
    train.side  = side;
    train.age   = 11'(age);
    return train;
  endfunction

  task automatic test_train_hand();
    slip_train_t train;
    train = slip_train_reset();
    expect_equal("no live train after the reset", train_live(train), 0);
    expect_equal("age saturated after the reset", train.age, 1024);

    // First slip, then the age up to its saturation
    train = slip_train_step(train, 1'b1, SIDE_LATE, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("first slip: K", train.count, 1);
    expect_equal("first slip: A", train.aided, 0);
    expect_equal("first slip: S", train.side, SIDE_LATE);
    expect_equal("first slip: G", train.age, 1);
    for (int edge_count = 0; edge_count < 1022; edge_count++)
      train = slip_train_step(train, 1'b0, SIDE_LATE, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("G 1,023", train.age, 1023);
    expect_equal("live at G 1,023", train_live(train), 1);
    train = slip_train_step(train, 1'b0, SIDE_LATE, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("G 1,024", train.age, 1024);
    expect_equal("not live at G 1,024", train_live(train), 0);
    train = slip_train_step(train, 1'b0, SIDE_LATE, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("G saturates", train.age, 1024);

    // Continuing, and the aid in service from the third slip or once aided
    train = train_of(1, 1'b0, SIDE_LATE, 5);
    expect_equal("same side continues", train_continues(train, SIDE_LATE), 1);
    expect_equal("other side does not continue", train_continues(train, SIDE_EARLY), 0);
    expect_equal("second slip held in service", service_holds_aid(train, SIDE_LATE, 1'b1, 1'b0),
                 1);
    expect_equal("any slip aided out of service",
                 service_holds_aid(train, SIDE_EARLY, 1'b0, 1'b1), 0);
    train = slip_train_step(train, 1'b1, SIDE_LATE, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("second slip: K", train.count, 2);
    expect_equal("third slip aided", service_holds_aid(train, SIDE_LATE, 1'b1, 1'b0), 0);
    expect_equal("third slip held in lock", service_holds_aid(train, SIDE_LATE, 1'b1, 1'b1), 1);
    expect_equal("third slip on the other side held",
                 service_holds_aid(train, SIDE_EARLY, 1'b1, 1'b0), 1);
    train = slip_train_step(train, 1'b1, SIDE_LATE, 1'b1, 1'b0, 1'b0, 1'b0);
    expect_equal("aided train: A", train.aided, 1);
    expect_equal("aided train turns", service_holds_aid(train, SIDE_EARLY, 1'b1, 1'b0), 0);
    train = slip_train_step(train, 1'b1, SIDE_EARLY, 1'b1, 1'b0, 1'b0, 1'b0);
    expect_equal("turned train: S", train.side, SIDE_EARLY);
    expect_equal("turned train: K", train.count, 2);
    train = train_of(1, 1'b0, SIDE_LATE, 5);
    train = slip_train_step(train, 1'b1, SIDE_EARLY, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("a slip on the other side starts a train", train.count, 1);
    train = train_of(2, 1'b1, SIDE_LATE, 1024);
    train = slip_train_step(train, 1'b1, SIDE_LATE, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("a slip after the train starts another: K", train.count, 1);
    expect_equal("a slip after the train starts another: A", train.aided, 0);

    // Clears read the state before the edge and give way to an updating slip
    train = slip_train_step(train_of(2, 1'b0, SIDE_LATE, 9), 1'b0, SIDE_LATE, 1'b0, 1'b1, 1'b0,
                            1'b0);
    expect_equal("gain change ends an unaided train", train.count, 0);
    expect_equal("the age runs on", train.age, 10);
    train = slip_train_step(train_of(2, 1'b1, SIDE_LATE, 9), 1'b0, SIDE_LATE, 1'b0, 1'b1, 1'b0,
                            1'b0);
    expect_equal("gain change keeps an aided train: K", train.count, 2);
    expect_equal("gain change keeps an aided train: A", train.aided, 0);
    train = slip_train_step(train_of(2, 1'b1, SIDE_LATE, 9), 1'b0, SIDE_LATE, 1'b0, 1'b0, 1'b1,
                            1'b0);
    expect_equal("lock rise: K", train.count, 2);
    expect_equal("lock rise: A", train.aided, 0);
    train = slip_train_step(train_of(1, 1'b0, SIDE_LATE, 9), 1'b0, SIDE_LATE, 1'b0, 1'b0, 1'b0,
                            1'b1);
    expect_equal("ramp ends an unaided train", train.count, 0);
    train = slip_train_step(train_of(2, 1'b1, SIDE_LATE, 9), 1'b0, SIDE_LATE, 1'b0, 1'b0, 1'b0,
                            1'b1);
    expect_equal("ramp keeps an aided train: K", train.count, 2);
    expect_equal("ramp keeps an aided train: A", train.aided, 1);
    train = slip_train_step(train_of(2, 1'b1, SIDE_LATE, 9), 1'b0, SIDE_LATE, 1'b0, 1'b1, 1'b0,
                            1'b1);
    expect_equal("gain change and ramp on an aided train: K", train.count, 2);
    expect_equal("gain change and ramp on an aided train: A", train.aided, 0);
    train = slip_train_step(train_of(1, 1'b0, SIDE_LATE, 9), 1'b1, SIDE_LATE, 1'b0, 1'b1, 1'b0,
                            1'b1);
    expect_equal("a slip wins over the clears", train.count, 2);

    // Escape hold
    expect_equal("two slips hold the escape", train_holds_escape(train_of(2, 1'b0, SIDE_LATE, 9)),
                 1);
    expect_equal("an aided train holds the escape",
                 train_holds_escape(train_of(1, 1'b1, SIDE_LATE, 9)), 1);
    expect_equal("one unaided slip does not hold the escape",
                 train_holds_escape(train_of(1, 1'b0, SIDE_LATE, 9)), 0);
    expect_equal("an old train does not hold the escape",
                 train_holds_escape(train_of(2, 1'b1, SIDE_LATE, 1024)), 0);
  endtask

  task automatic test_agc_hand();
    agc_state_t state;
    ctrl_grp_t ctrl;
    int trimmed[];
    ctrl = ctrl_default(VARIANT_LR);
    trimmed = new[32];
    for (int lane = 0; lane < 32; lane++) trimmed[lane] = (lane % 2 == 1) ? -128 : 3;
    expect_equal("measure over lanes 0 to 15", agc_measure(trimmed, 1'b1), 8 * 131);
    expect_equal("measure of an invalid block", agc_measure(trimmed, 1'b0), 0);

    // Window of 4 cycles, mean = M >> 6, with the ungated rule
    ctrl.agc_en = 1'b1;
    ctrl.agc_ungated = 1'b1;
    ctrl.agc_window = 4'd2;
    state = agc_reset();
    for (int cycle = 0; cycle < 4; cycle++) state = agc_step(state, 26 * 64 / 4, ctrl);
    expect_equal("mean 26 is inside the deadband", state.vga_code, VGA_RESET);
    for (int cycle = 0; cycle < 4; cycle++) state = agc_step(state, 27 * 64 / 4, ctrl);
    expect_equal("mean 27 is above 24 + 2", state.vga_code, VGA_RESET - 1);
    expect_equal("signal detect at mean 27", state.signal_detect, 1);
    for (int cycle = 0; cycle < 4; cycle++) state = agc_step(state, 22 * 64 / 4, ctrl);
    expect_equal("mean 22 is inside the deadband", state.vga_code, VGA_RESET - 1);
    for (int cycle = 0; cycle < 4; cycle++) state = agc_step(state, 4 * 64 / 4, ctrl);
    expect_equal("mean 4 raises the gain", state.vga_code, VGA_RESET);
    expect_equal("mean 4 holds signal detect", state.signal_detect, 1);
    for (int cycle = 0; cycle < 4; cycle++) state = agc_step(state, 64 / 4, ctrl);
    expect_equal("mean 1 clears signal detect", state.signal_detect, 0);
    for (int cycle = 0; cycle < 4; cycle++) state = agc_step(state, 6 * 64 / 4, ctrl);
    expect_equal("mean 6 holds signal detect low", state.signal_detect, 0);
    ctrl.agc_window = 4'd0;
    state.vga_code = '0;
    state = agc_step(state, 2048, ctrl);
    expect_equal("gain floor", state.vga_code, 0);

    // agc_run low holds the gain and leaves signal detect running
    state.vga_code = 6'd20;
    state.signal_detect = 1'b0;
    state = agc_step(state, 0, ctrl, 1'b0);
    expect_equal("agc_run 0 holds the gain", state.vga_code, 20);
    state = agc_step(state, 2048, ctrl, 1'b0);
    expect_equal("agc_run 0 still detects the signal", state.signal_detect, 1);
    state = agc_step(state, 0, ctrl, 1'b1);
    expect_equal("a mean below sd_deassert holds the gain", state.vga_code, 20);
    state = agc_step(state, 160, ctrl, 1'b1);
    expect_equal("agc_run 1 moves the gain", state.vga_code, 21);
  endtask

  function automatic agc_gate_t gate_block(ctrl_grp_t ctrl, int closed, int mean);
    agc_gate_t gate;
    gate.valid = 1'b1;
    gate.closed = closed;
    gate.measure = 16 * mean;
    gate.ctrl = ctrl;
    return gate;
  endfunction

  task automatic test_agc_gated_hand();
    agc_state_t state;
    agc_state_t follow;
    ctrl_grp_t ctrl;
    int cycle_measure = 16 * 24;  // cycle windows read the target
    agc_mode_t agc_state_mode = '{run: 1'b1, track: 1'b0, fast: 1'b1};
    agc_mode_t track_mode = '{run: 1'b1, track: 1'b1, fast: 1'b0};
    agc_mode_t acquire_mode = '{run: 1'b0, track: 1'b0, fast: 1'b0};
    ctrl = ctrl_default(VARIANT_LR);
    ctrl.agc_en = 1'b1;
    ctrl.agc_window = 4'd2;  // gated windows of 1 block outside TRACK, 4 in TRACK
    ctrl.agc_target = 8'd24;
    ctrl.agc_deadband = 8'd2;
    state = agc_reset();
    expect_equal("converging after reset", state.converging, 1);

    // In the AGC state every entering block ends a window
    state = agc_cycle(state, cycle_measure, ctrl, agc_state_mode, gate_block(ctrl, 3, 27), 12);
    expect_equal("gated mean 27 steps down", state.vga_code, 31);
    expect_equal("skip after the step", state.skip, 12);
    for (int cycle = 0; cycle < 12; cycle++)
      state = agc_cycle(state, cycle_measure, ctrl, agc_state_mode, gate_block(ctrl, 0, 40), 12);
    expect_equal("no block enters during the skip", state.vga_code, 31);
    state = agc_cycle(state, cycle_measure, ctrl, agc_state_mode, gate_block(ctrl, 4, 40), 12);
    expect_equal("closed count 4 keeps a block out", state.vga_code, 31);
    state = agc_cycle(state, cycle_measure, ctrl, agc_state_mode, gate_block(ctrl, 0, 4), 12);
    expect_equal("a block at sd_deassert stays out", state.vga_code, 31);
    state = agc_cycle(state, cycle_measure, ctrl, agc_state_mode, gate_block(ctrl, 0, 25), 12);
    expect_equal("gated mean 25 holds", state.vga_code, 31);
    expect_equal("a window without a step ends converging", state.converging, 0);

    // In TRACK, once settled, the band is twice the dead band and the window 4 blocks
    for (int block = 0; block < 4; block++)
      state = agc_cycle(state, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 27), 12);
    expect_equal("mean 27 inside the TRACK band", state.vga_code, 31);
    for (int block = 0; block < 3; block++)
      state = agc_cycle(state, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 29), 12);
    expect_equal("no step before the fourth block", state.vga_code, 31);
    state = agc_cycle(state, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 29), 12);
    expect_equal("mean 29 leaves the TRACK band", state.vga_code, 30);
    expect_equal("the step sets converging", state.converging, 1);
    expect_equal("a step down clears rising", state.rising, 0);

    // Following in TRACK: down while above the target, then up once
    follow = state;
    for (int cycle = 0; cycle < 12 + 4; cycle++)
      follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 25), 12);
    expect_equal("following, mean 25 steps down inside the band", follow.vga_code, 29);
    for (int cycle = 0; cycle < 12 + 4; cycle++)
      follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 24), 12);
    expect_equal("following, mean 24 steps up", follow.vga_code, 30);
    expect_equal("a step up sets rising", follow.rising, 1);
    for (int cycle = 0; cycle < 12 + 4; cycle++)
      follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 25), 12);
    expect_equal("following, mean 25 after a rise holds", follow.vga_code, 30);
    expect_equal("the hold ends following", follow.converging, 0);
    for (int block = 0; block < 4; block++)
      follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 22), 12);
    expect_equal("settled, mean 22 inside the TRACK band", follow.vga_code, 30);

    // After a rise a move turns down only beyond the TRACK band
    follow.converging = 1'b1;
    for (int block = 0; block < 4; block++)
      follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 28), 12);
    expect_equal("following after a rise, mean 28 holds", follow.vga_code, 30);
    follow.converging = 1'b1;
    for (int block = 0; block < 4; block++)
      follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 29), 12);
    expect_equal("following after a rise, mean 29 steps down", follow.vga_code, 29);

    // A window ending on the first TRACK cycle is judged with the narrow band, not followed
    follow = state;
    follow.track = 1'b0;
    follow.converging = 1'b1;
    follow.skip = '0;
    follow.gated_count = 16'd3;
    follow.gated_total = 32'(3 * 16 * 25);
    follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 25), 12);
    expect_equal("first TRACK cycle, mean 25 holds", follow.vga_code, 30);
    expect_equal("first TRACK cycle ends converging", follow.converging, 0);
    follow = state;
    follow.track = 1'b0;
    follow.converging = 1'b1;
    follow.skip = '0;
    follow.gated_count = 16'd3;
    follow.gated_total = 32'(3 * 16 * 27);
    follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 27), 12);
    expect_equal("first TRACK cycle, mean 27 steps down", follow.vga_code, 29);
    expect_equal("and keeps converging", follow.converging, 1);

    // A decision beyond the top code is not a step
    follow = state;
    follow.vga_code = 6'(VGA_MAX);
    follow.skip = '0;
    follow.gated_count = 16'd3;
    follow.gated_total = 32'(3 * 16 * 20);
    follow = agc_cycle(follow, cycle_measure, ctrl, track_mode, gate_block(ctrl, 0, 20), 12);
    expect_equal("up at the top code holds", follow.vga_code, VGA_MAX);
    expect_equal("and ends converging", follow.converging, 0);
    expect_equal("and keeps rising", follow.rising, 0);
    expect_equal("and starts no skip", follow.skip, 0);

    // agc_run 0 fills and ends windows without a step
    for (int cycle = 0; cycle < 12; cycle++)
      state = agc_cycle(state, cycle_measure, ctrl, agc_state_mode, gate_block(ctrl, 9, 0), 12);
    for (int block = 0; block < 4; block++)
      state = agc_cycle(state, cycle_measure, ctrl, acquire_mode, gate_block(ctrl, 0, 40), 12);
    expect_equal("agc_run 0 holds the gain", state.vga_code, 30);
    expect_equal("and converging", state.converging, 1);
    expect_equal("the window restarts", state.gated_count, 0);
  endtask

  // FFE AGAINST A PLAIN CONVOLUTION

  task automatic test_ffe_conv_one(variant_e variant, int lanes);
    int   span;
    int   total;
    int   stream[];
    set_t set;
    span = int'(ffe_span(variant, lanes));
    total = CONV_BLOCKS * lanes;
    stream = new[total];
    set = set_default(variant);
    for (int ntap = 1; ntap <= int'(ntaps(variant)); ntap++) begin
      for (int main = 0; main < int'(ntaps(variant)); main++) begin
        set.shape.ntaps = 5'(ntap);
        set.shape.main  = 5'(main);
        for (int j = 0; j < NT_MAX; j++) set.coef.ffe[j] = COEF_W'($urandom);
        for (int i = 0; i < total; i++) begin
          stream[i] = ($urandom_range(0, 9) == 0) ? (($urandom_range(0, 1) == 1) ? 127 : -128) :
              $signed(8'($urandom));
        end

        // Every block with a full neighbourhood inside the stream
        for (int block = span; block < CONV_BLOCKS - span; block++) begin
          int window[];
          int y[];
          window = new[(2 * span + 1) * lanes];
          for (int i = 0; i < window.size(); i++) window[i] = stream[(block-span)*lanes+i];
          ffe_block(window, lanes, span, set, y);
          for (int k = 0; k < lanes; k++) begin
            longint acc;
            int n;
            n   = block * lanes + k;
            acc = 0;
            for (int j = 0; j < ntap; j++)
            acc += longint'($signed(set.coef.ffe[j])) * stream[n+main-j];
            acc = (acc + 32) >>> 6;
            if (acc > 127) acc = 127;
            if (acc < -128) acc = -128;
            checks++;
            if (y[k] != acc) begin
              failures.push_back($sformatf(
                                 "%s LANES %0d N %0d M %0d block %0d lane %0d: %0d, sum %0d",
                                 variant.name(),
                                 lanes,
                                 ntap,
                                 main,
                                 block,
                                 k,
                                 y[k],
                                 acc
                                 ));
              return;
            end
          end
        end
      end
    end
  endtask

  task automatic test_ffe_conv();
    test_ffe_conv_one(VARIANT_LR, 16);
    test_ffe_conv_one(VARIANT_LR, 32);
    test_ffe_conv_one(VARIANT_SR, 16);
    test_ffe_conv_one(VARIANT_SR, 32);
  endtask

  // MLSE

  // Outer symbols +3 and two middle paths (+1, -1... as level indices 1,2 and 2,1) of equal cost
  function automatic coef_grp_t tie_coef();
    coef_grp_t coef;
    coef = set_default(VARIANT_LR).coef;
    coef.feedback = 8'sd127;  // alpha = 1 is not representable, 127/128 rounds to it here
    coef.level[0] = -8'sd48;
    coef.level[1] = -8'sd16;
    coef.level[2] = 8'sd16;
    coef.level[3] = 8'sd48;
    coef.mlse_rel_thr = 8'd4;
    return coef;
  endfunction

  task automatic test_mlse_tie();
    coef_grp_t coef;
    int y[MLSE_WINDOW];
    int sym[SUB_BLOCK];
    bit flag[SUB_BLOCK];
    int score[SUB_BLOCK][LEVELS];
    stg_ref_viterbi viterbi;
    int path[MLSE_WINDOW];
    int cost;
    bit disagree;
    string reason;
    coef = tie_coef();
    for (int s = 0; s < 4; s++) begin
      for (int t = 0; t < 4; t++) begin
        expect_equal($sformatf("tie r(%0d,%0d)", s, t), branch_ref(coef, s, t), $signed(
                     coef.level[s]) + $signed(coef.level[t]));
      end
    end

    // +3 everywhere except the middle pair at core symbols 5 and 6
    for (int n = 0; n < MLSE_WINDOW; n++) y[n] = 96;
    y[SUB_BLOCK+5] = 48;
    y[SUB_BLOCK+6] = 0;
    y[SUB_BLOCK+7] = 48;
    mlse_window(y, coef, sym, flag, score);
    for (int i = 0; i < SUB_BLOCK; i++) begin
      expect_equal($sformatf("tie decision %0d", i), sym[i], (i == 5) ? 1 : (i == 6) ? 2 : 3);
      expect_equal($sformatf("tie flag %0d", i), flag[i], i == 5 || i == 6);
    end
    expect_equal("tie score of the first middle symbol, level 1", score[5][1], 32);
    expect_equal("tie score of the first middle symbol, level 2", score[5][2], 32);
    expect_equal("tie score of the last +3", score[7][3], 32);

    // The plain Viterbi takes the other path at the same cost
    viterbi = new();
    viterbi.load(coef);
    viterbi.decide(y, path, cost);
    expect_equal("Viterbi cost", cost, 32);
    expect_equal("Viterbi middle symbol 1", path[SUB_BLOCK+5], 2);
    expect_equal("Viterbi middle symbol 2", path[SUB_BLOCK+6], 1);
    reason = viterbi.check_window(y, coef, sym, flag, disagree);
    checks++;
    if (reason != "") failures.push_back({"tie window: ", reason});
    expect_equal("tie disagreement seen", disagree, 1);

    // As the first core symbol the pair takes the argmin of S, then follows one path
    for (int n = 0; n < MLSE_WINDOW; n++) y[n] = 96;
    y[SUB_BLOCK]   = 48;
    y[SUB_BLOCK+1] = 0;
    y[SUB_BLOCK+2] = 48;
    mlse_window(y, coef, sym, flag, score);
    expect_equal("first core tie decision 0", sym[0], 1);
    expect_equal("first core tie decision 1", sym[1], 2);
    expect_equal("first core tie decision 2", sym[2], 3);

    // A saturated window: every metric 63, every score 3024, every decision 0
    for (int n = 0; n < MLSE_WINDOW; n++) y[n] = 127;
    coef.level[0] = -8'sd20;
    coef.level[1] = -8'sd10;
    coef.level[2] = 8'sd10;
    coef.level[3] = 8'sd20;
    coef.feedback = 8'sd64;
    mlse_window(y, coef, sym, flag, score);
    for (int i = 0; i < SUB_BLOCK; i++) begin
      expect_equal($sformatf("rail decision %0d", i), sym[i], 0);
      expect_equal($sformatf("rail flag %0d", i), flag[i], 1);
      expect_equal($sformatf("rail score %0d", i), score[i][3], MLSE_WINDOW * BM_MAX);
    end
  endtask

  task automatic test_mlse_viterbi();
    stg_ref_viterbi viterbi;
    int disagreements;
    viterbi = new();
    disagreements = 0;
    for (int trial = 0; trial < RANDOM_WINDOWS; trial++) begin
      coef_grp_t coef;
      int y[MLSE_WINDOW];
      int sym[SUB_BLOCK];
      bit flag[SUB_BLOCK];
      int score[SUB_BLOCK][LEVELS];
      bit disagree;
      string reason;
      int kind;
      kind = trial % 3;
      coef = tie_coef();
      if (kind == 0) begin
        for (int level = 0; level < 4; level++) coef.level[level] = LEVEL_W'($urandom);
        coef.feedback = FB_W'($urandom);
        coef.mlse_rel_thr = 8'($urandom);
      end
      for (int n = 0; n < MLSE_WINDOW; n++) begin
        case (kind)
          0: y[n] = $signed(8'($urandom));
          1: y[n] = 16 * $signed(4'($urandom));  // a coarse grid makes ties common
          default: y[n] = ($urandom_range(0, 1) == 1) ? 127 : -128;
        endcase
      end
      mlse_window(y, coef, sym, flag, score);
      reason = viterbi.check_window(y, coef, sym, flag, disagree);
      checks++;
      if (reason != "") begin
        failures.push_back($sformatf("random window %0d: %s", trial, reason));
        return;
      end
      if (disagree) disagreements++;
    end
    $display("mlse_viterbi: %0d of %0d windows decided another minimum-cost path", disagreements,
             RANDOM_WINDOWS);
    checks++;
    if (disagreements == 0) failures.push_back("no window with two minimum-cost paths was drawn");
  endtask

  // SEQUENCER EXITS ON ONE EDGE

  // The SR sequencer from START on a line with signal and lock. Every commit flips two edges
  // after its request, so it is done 35 edges after the request.
  class stg_seq_driver;
    stg_ref_seq seq;
    ctrl_grp_t ctrl;
    longint at;
    longint los_edge;  // first edge stepped without signal, -1 for none
    longint signal_edge;  // first edge stepped with signal again, -1 for none
    longint lol_edge;  // first edge stepped without lock, -1 for none

    // Outputs in the cycle that ends with each edge
    seq_state_e state_at[longint];
    bit agc_run_at[longint];
    bit agc_track_at[longint];
    bit agc_fast_at[longint];
    bit adapt_run_at[longint];
    bit cdr_scale_at[longint];
    bit cdr_service_at[longint];

    function new(int t_track);
      seq = new(VARIANT_SR);
      ctrl = ctrl_default(VARIANT_SR);
      ctrl.t_agc = 16'd8;
      ctrl.t_acq = 16'd200;
      ctrl.t_ffe = 16'd8;
      ctrl.t_track = 16'(t_track);
      at = 0;
      los_edge = -1;
      signal_edge = -1;
      lol_edge = -1;
      step_to(4);
      seq.start();
    endfunction

    function void step_to(longint last);
      while (at <= last) begin
        bit signal;
        bit lock;
        signal = los_edge < 0 || at < los_edge || (signal_edge >= 0 && at >= signal_edge);
        lock = lol_edge < 0 || at < lol_edge;
        state_at[at] = seq.state;
        agc_run_at[at] = seq.agc_run();
        agc_track_at[at] = seq.agc_track();
        agc_fast_at[at] = seq.agc_fast();
        adapt_run_at[at] = seq.adapt_run();
        cdr_scale_at[at] = seq.cdr_scale();
        cdr_service_at[at] = seq.cdr_service();
        seq.step(at, signal, lock, ctrl, 1'b0);
        if (seq.owns_flip(at) && at >= seq.raised_edge + 2) seq.flip_at = at;
        at++;
      end
    endfunction
  endclass

  task automatic test_seq_hand();
    stg_seq_driver driver;
    longint entered;
    longint done_edge;
    longint left;
    int tie;

    // TRACK's entry and the edge its commit is done, with a long timer
    driver = new(200);
    driver.step_to(400);
    expect_equal("long t_track: TRACK", driver.seq.state, SEQ_TRACK);
    entered = driver.seq.state_edges[SEQ_TRACK];
    done_edge = driver.seq.released_edge;
    left = driver.seq.state_edges[SEQ_AGC];
    expect_equal("long t_track: done 35 edges after the entry", done_edge - entered, 35);
    expect_equal("long t_track: SNAP_BRINGUP", driver.seq.bringup, done_edge - left);
    tie = int'(done_edge - entered - 1);

    // The commit done wins over the timer on one edge
    driver = new(tie);
    driver.step_to(done_edge + 4);
    expect_equal("tie: TRACK", driver.seq.state, SEQ_TRACK);
    expect_equal("tie: BRINGUP_DONE", driver.seq.done_events, 1);
    expect_equal("tie: no BRINGUP_FAIL", driver.seq.fail_events, 0);
    expect_equal("tie: SNAP_BRINGUP", driver.seq.bringup, done_edge - left);

    // The timer one edge earlier, with a START on the edge that enters FAIL
    driver = new(tie - 1);
    driver.step_to(done_edge - 2);
    driver.seq.start();
    driver.step_to(done_edge + 4);
    expect_equal("timer first: FAIL", driver.seq.state, SEQ_FAIL);
    expect_equal("timer first: FAIL entered", driver.seq.entered, done_edge - 1);
    expect_equal("timer first: BRINGUP_FAIL", driver.seq.fail_events, 1);
    expect_equal("timer first: no BRINGUP_DONE", driver.seq.done_events, 0);
    expect_equal("timer first: SNAP_BRINGUP unchanged", driver.seq.bringup, 0);

    // Loss of signal on the done edge
    driver = new(200);
    driver.los_edge = done_edge;
    driver.step_to(done_edge + 4);
    expect_equal("loss of signal on the done edge: WAIT_SIGNAL", driver.seq.state,
                 SEQ_WAIT_SIGNAL);
    expect_equal("loss of signal on the done edge: BRINGUP_DONE", driver.seq.done_events, 1);
    expect_equal("loss of signal on the done edge: SNAP_BRINGUP", driver.seq.bringup,
                 done_edge - left);

    // Loss of lock on the done edge, then a re-acquisition that leaves SNAP_BRINGUP alone
    driver = new(200);
    driver.lol_edge = done_edge;
    driver.step_to(done_edge + 1);
    expect_equal("loss of lock on the done edge: REACQUIRE", driver.seq.state, SEQ_REACQUIRE);
    expect_equal("loss of lock on the done edge: BRINGUP_DONE", driver.seq.done_events, 1);
    expect_equal("loss of lock on the done edge: SNAP_BRINGUP", driver.seq.bringup,
                 done_edge - left);
    driver.lol_edge = -1;
    driver.step_to(done_edge + 200);
    expect_equal("re-acquisition: TRACK", driver.seq.state, SEQ_TRACK);
    expect_equal("re-acquisition: from REACQUIRE", driver.seq.previous, SEQ_REACQUIRE);
    expect_equal("re-acquisition: BRINGUP_DONE", driver.seq.done_events, 2);
    expect_equal("re-acquisition: SNAP_BRINGUP unchanged", driver.seq.bringup, done_edge - left);
  endtask

  // Outputs of the cycle that ends with edge at, as the sequencer drives them
  task automatic expect_outputs(string what, stg_seq_driver driver, longint at,
                                seq_state_e state, bit agc_run, bit agc_track, bit agc_fast,
                                bit adapt_run, bit cdr_scale, bit cdr_service);
    expect_equal({what, ": state"}, driver.state_at[at], state);
    expect_equal({what, ": agc_run"}, driver.agc_run_at[at], agc_run);
    expect_equal({what, ": agc_track"}, driver.agc_track_at[at], agc_track);
    expect_equal({what, ": agc_fast"}, driver.agc_fast_at[at], agc_fast);
    expect_equal({what, ": adapt_run"}, driver.adapt_run_at[at], adapt_run);
    expect_equal({what, ": cdr_scale"}, driver.cdr_scale_at[at], cdr_scale);
    expect_equal({what, ": cdr_service"}, driver.cdr_service_at[at], cdr_service);
  endtask

  // Edges in first .. last whose cycle had cdr_scale, or cdr_service, at 1
  function automatic int count_set(const ref bit values[longint], input longint first,
                                    input longint last);
    int count;
    count = 0;
    for (longint at = first; at <= last; at++) count += values[at];
    return count;
  endfunction

  task automatic test_seq_service_hand();
    stg_seq_driver driver;
    longint entered;
    longint done_edge;
    longint reacquire_entered;
    longint fail_entered;
    longint track_entered;

    // First bring-up: both outputs from the first TRACK cycle, trained from the done edge
    driver = new(200);
    driver.step_to(400);
    entered = driver.seq.state_edges[SEQ_TRACK];
    done_edge = driver.seq.released_edge;
    expect_equal("bring-up: no cdr_scale before TRACK", count_set(driver.cdr_scale_at, 0, entered), 0);
    expect_equal("bring-up: no cdr_service before TRACK", count_set(driver.cdr_service_at, 0, entered), 0);
    expect_outputs("bring-up, last FFE cycle", driver, entered, SEQ_FFE, 1'b0, 1'b0, 1'b0, 1'b1,
                   1'b0, 1'b0);
    expect_outputs("bring-up, first TRACK cycle", driver, entered + 1, SEQ_TRACK, 1'b1, 1'b1, 1'b0,
                   1'b1, 1'b1, 1'b1);
    expect_equal("bring-up: trained", driver.seq.trained, 1);

    // Loss of signal on the edge before the done edge: not trained, so both fall and the AGC
    // state leads to ACQUIRE
    driver = new(200);
    driver.los_edge = done_edge - 1;
    driver.signal_edge = done_edge + 20;
    driver.step_to(done_edge + 40);
    expect_outputs("loss of signal before done, WAIT_SIGNAL", driver, done_edge,
                   SEQ_WAIT_SIGNAL, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_outputs("loss of signal before done, AGC", driver, done_edge + 21, SEQ_AGC, 1'b1, 1'b0,
                   1'b1, 1'b0, 1'b0, 1'b0);
    expect_outputs("loss of signal before done, ACQUIRE", driver,
                   driver.seq.state_edges[SEQ_ACQUIRE] + 1, SEQ_ACQUIRE, 1'b0, 1'b0, 1'b0, 1'b0,
                   1'b0, 1'b0);
    expect_equal("loss of signal before done: not trained", driver.seq.trained, 0);

    // Loss of signal on the done edge: trained, so cdr_scale holds through WAIT_SIGNAL and AGC
    // into REACQUIRE and back to TRACK, while cdr_service is 0 until TRACK
    driver = new(200);
    driver.los_edge = done_edge;
    driver.signal_edge = done_edge + 20;
    driver.step_to(done_edge + 200);
    expect_outputs("loss of signal on done, last TRACK cycle", driver, done_edge, SEQ_TRACK, 1'b1,
                   1'b1, 1'b0, 1'b1, 1'b1, 1'b1);
    expect_outputs("loss of signal on done, WAIT_SIGNAL", driver, done_edge + 1, SEQ_WAIT_SIGNAL,
                   1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    expect_outputs("loss of signal on done, AGC", driver, done_edge + 21, SEQ_AGC, 1'b1, 1'b0, 1'b1,
                   1'b0, 1'b1, 1'b0);
    reacquire_entered = driver.seq.state_edges[SEQ_REACQUIRE];
    expect_equal("loss of signal on done: REACQUIRE after AGC", reacquire_entered,
                 done_edge + 20 + 9);
    expect_outputs("loss of signal on done, REACQUIRE", driver, reacquire_entered + 1,
                   SEQ_REACQUIRE, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0);
    track_entered = driver.seq.state_edges[SEQ_TRACK];
    expect_equal("loss of signal on done: back in TRACK", driver.seq.state, SEQ_TRACK);
    expect_equal("loss of signal on done: TRACK after REACQUIRE", driver.seq.previous,
                 SEQ_REACQUIRE);
    expect_equal("loss of signal on done: cdr_scale throughout",
                 count_set(driver.cdr_scale_at, done_edge + 1, done_edge + 200), 200);
    expect_equal("loss of signal on done: no cdr_service before TRACK",
                 count_set(driver.cdr_service_at, done_edge + 1, track_entered), 0);
    expect_outputs("loss of signal on done, TRACK again", driver, track_entered + 1, SEQ_TRACK,
                   1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1);

    // Loss of lock in TRACK, REACQUIRE runs out to FAIL, and START clears trained
    driver = new(200);
    driver.lol_edge = done_edge + 10;
    driver.step_to(done_edge + 300);
    reacquire_entered = driver.seq.state_edges[SEQ_REACQUIRE];
    expect_equal("loss of lock: REACQUIRE entered", reacquire_entered, done_edge + 10);
    expect_outputs("loss of lock, REACQUIRE", driver, reacquire_entered + 1, SEQ_REACQUIRE, 1'b1,
                   1'b1, 1'b0, 1'b0, 1'b1, 1'b1);
    fail_entered = driver.seq.state_edges[SEQ_FAIL];
    expect_equal("loss of lock: FAIL after t_acq", fail_entered, reacquire_entered + 201);
    expect_outputs("loss of lock, last REACQUIRE cycle", driver, fail_entered, SEQ_REACQUIRE, 1'b1,
                   1'b1, 1'b0, 1'b0, 1'b1, 1'b1);
    expect_outputs("loss of lock, FAIL", driver, fail_entered + 1, SEQ_FAIL, 1'b1, 1'b0, 1'b0,
                   1'b0, 1'b1, 1'b0);
    driver.seq.start();
    driver.step_to(done_edge + 310);
    expect_equal("START from FAIL: taken", driver.seq.state_edges[SEQ_WAIT_SIGNAL],
                 done_edge + 301);
    expect_outputs("START from FAIL, its cycle", driver, done_edge + 301, SEQ_FAIL, 1'b1, 1'b0,
                   1'b0, 1'b0, 1'b1, 1'b0);
    expect_outputs("START from FAIL, WAIT_SIGNAL", driver, done_edge + 302, SEQ_WAIT_SIGNAL, 1'b0,
                   1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    expect_equal("START from FAIL: no cdr_scale after it",
                 count_set(driver.cdr_scale_at, done_edge + 302, done_edge + 310), 0);
  endtask

  // OBSERVATION LANES

  // SNR sums of one slicer block with y_k = k and every error 1, in a one-block window
  class stg_snr_probe #(
      int unsigned LANES = 16
  );
    static function void run(output longint signal, output longint error);
      stg_ref_mon #(LANES, VARIANT_LR) mon;
      stg_ref_block block;
      set_t set;
      mon = new();
      block = new(LANES);
      block.slicer_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        block.y[lane] = lane;
        block.slicer_err[lane] = 1;
      end
      set = set_default(VARIANT_LR);
      set.ctrl.snr_window = '0;
      mon.snr_take(block, set);
      signal = longint'(mon.status.snr_signal);
      error  = longint'(mon.status.snr_error);
    endfunction
  endclass

  // The correlation reads lanes 0 to 15 at 16 lanes, 8 to 23 at 32 and 72 to 87 at 160, while
  // m, c and the SNR sums read lanes 0 to 15 at every size. The patterns give other values on
  // any other 16 lanes.
  task automatic test_obs_hand();
    int lane_counts[3] = '{16, 32, 160};
    int firsts[3] = '{0, 8, 72};
    longint signal;
    longint error;
    foreach (lane_counts[size]) begin
      int lanes;
      int first;
      int trimmed[];
      int err[];
      int sym[];
      int window[];
      shape_grp_t shape;
      lanes = lane_counts[size];
      first = firsts[size];
      trimmed = new[lanes];
      err = new[lanes];
      sym = new[lanes];
      for (int lane = 0; lane < lanes; lane++) begin
        trimmed[lane] = (lane % 2 == 0) ? lane : -lane;
        err[lane] = lane;
      end
      expect_equal($sformatf("m over lanes 0 to 15 at %0d lanes", lanes),
                   agc_measure(trimmed, 1'b1), 120);
      expect_equal($sformatf("c over lanes 0 to 15 at %0d lanes", lanes), closed_count(err, 12),
                   3);

      // Feedback: errors positive from the first observed lane on, decisions 0 except the lane
      // before it, which is 3. At 16 lanes that lane is the carry.
      for (int lane = 0; lane < lanes; lane++) begin
        err[lane] = (lane < first) ? -1 : 1;
        sym[lane] = (first > 0 && lane == first - 1) ? 3 : 0;
      end
      shape = '0;
      shape.main = 4'd3;
      shape.ntaps = 5'd8;
      window = new[3 * lanes];
      expect_equal($sformatf("feedback correlation at %0d lanes", lanes),
                   adapt_correlation(int'(UPD_FB), window, 1, lanes, shape, sym, err,
                                     (first == 0) ? 3 : 0), 3 - 15 * 3);

      // Tap 0 with M = 3: the regressor of lane k is x_t[k + 3] relative to lane 0 of block b
      for (int index = 0; index < 3 * lanes; index++) begin
        window[index] = (index >= lanes + first + 3 && index <= lanes + first + 18) ? 1 : -1;
      end
      for (int lane = 0; lane < lanes; lane++) err[lane] = 1;
      expect_equal($sformatf("tap correlation at %0d lanes", lanes),
                   adapt_correlation(0, window, 1, lanes, shape, sym, err, 0), 16);
      expect_equal($sformatf("tap correlation at %0d lanes, one sample later", lanes),
                   adapt_correlation(1, window, 1, lanes, shape, sym, err, 0), 14);
    end

    // Sum of k^2 over lanes 0 to 15
    stg_snr_probe#(16)::run(signal, error);
    expect_equal("SNR signal at 16 lanes", signal, 1240);
    expect_equal("SNR error at 16 lanes", error, 16);
    stg_snr_probe#(32)::run(signal, error);
    expect_equal("SNR signal at 32 lanes", signal, 1240);
    expect_equal("SNR error at 32 lanes", error, 16);
    stg_snr_probe#(160)::run(signal, error);
    expect_equal("SNR signal at 160 lanes", signal, 1240);
    expect_equal("SNR error at 160 lanes", error, 16);
  endtask

  // TOP-LEVEL MODEL SCENARIOS

  task automatic top_check(string name, string reason);
    checks++;
    if (reason != "") failures.push_back({name, ": ", reason});
  endtask

  task automatic test_top_clean();
    int levels_lr[4] = '{-36, -12, 12, 36};
    int levels_sr[4] = '{-48, -16, 16, 48};
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16", scenario.run_clean(1'b0, 64, levels_lr));
    end
    begin
      stg_ref_scenario #(32, VARIANT_LR) scenario = new();
      top_check("LR 32 precoded", scenario.run_clean(1'b1, 64, levels_lr));
    end
    begin
      stg_ref_scenario #(16, VARIANT_SR) scenario = new();
      top_check("SR 16 precoded", scenario.run_clean(1'b1, 32, levels_sr));
    end
    begin
      stg_ref_scenario #(32, VARIANT_SR) scenario = new();
      top_check("SR 32", scenario.run_clean(1'b0, 0, levels_sr));
    end
  endtask

  task automatic test_top_timing();
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 loop", scenario.run_loop_timing());
    end
    begin
      stg_ref_scenario #(32, VARIANT_SR) scenario = new();
      top_check("SR 32 loop", scenario.run_loop_timing());
    end
    begin
      stg_ref_scenario #(16, VARIANT_SR) scenario = new();
      top_check("SR 16 AGC", scenario.run_agc_timing());
    end
    begin
      stg_ref_scenario #(32, VARIANT_LR) scenario = new();
      top_check("LR 32 AGC", scenario.run_agc_timing());
    end
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 offset", scenario.run_offset_timing());
    end
    begin
      stg_ref_scenario #(32, VARIANT_SR) scenario = new();
      top_check("SR 32 offset", scenario.run_offset_timing());
    end
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 lock", scenario.run_lock_timing(1'b0));
    end
    begin
      stg_ref_scenario #(32, VARIANT_SR) scenario = new();
      top_check("SR 32 lock", scenario.run_lock_timing(1'b0));
    end
    begin
      stg_ref_scenario #(16, VARIANT_SR) scenario = new();
      top_check("SR 16 escape", scenario.run_lock_timing(1'b1));
    end
    begin
      stg_ref_scenario #(32, VARIANT_LR) scenario = new();
      top_check("LR 32 escape", scenario.run_lock_timing(1'b1));
    end
  endtask

  // cdr_scale and cdr_service in the clock recovery: the SR detector sum, the aid, the level
  // hold and the adaptation it holds
  task automatic test_top_service();
    begin
      stg_ref_scenario #(32, VARIANT_SR) scenario = new();
      top_check("SR 32 detector", scenario.run_detector_scale(60));
    end
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 detector", scenario.run_detector_scale(60));
    end
    begin
      stg_ref_scenario #(16, VARIANT_SR) scenario = new();
      top_check("SR 16 slip aid", scenario.check_slip_aid());
    end
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 slip aid", scenario.check_slip_aid());
    end
    begin
      stg_ref_scenario #(16, VARIANT_SR) scenario = new();
      top_check("SR 16 slip train", scenario.check_slip_train());
    end
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 slip train", scenario.check_slip_train());
    end
    begin
      stg_ref_scenario #(16, VARIANT_SR) scenario = new();
      top_check("SR 16 escape held by a slip train", scenario.check_escape_train());
    end
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 escape held by a slip train", scenario.check_escape_train());
    end
    begin
      stg_ref_scenario #(32, VARIANT_SR) scenario = new();
      top_check("SR 32 level hold", scenario.check_level_hold());
    end
    begin
      stg_ref_scenario #(16, VARIANT_LR) scenario = new();
      top_check("LR 16 level hold", scenario.check_level_hold());
    end
  endtask

  // TEST SELECTION

  task automatic run(string name);
    int earlier_failures;
    earlier_failures = failures.size();
    checks = 0;
    case (name)
      "trim_hand": test_trim_hand();
      "refs_hand": test_refs_hand();
      "slicer_hand": test_slicer_hand();
      "pd_hand": test_pd_hand();
      "decode_hand": test_decode_hand();
      "loop_hand": test_loop_hand();
      "lock_hand": test_lock_hand();
      "run_hand": test_run_hand();
      "escape_hand": test_escape_hand();
      "agc_hand": test_agc_hand();
      "agc_gated_hand": test_agc_gated_hand();
      "ffe_conv": test_ffe_conv();
      "mlse_tie": test_mlse_tie();
      "mlse_viterbi": test_mlse_viterbi();
      "seq_hand": test_seq_hand();
      "seq_service_hand": test_seq_service_hand();
      "top_clean": test_top_clean();
      "top_timing": test_top_timing();
      "top_service": test_top_service();
      "obs_hand": test_obs_hand();
      "train_hand": test_train_hand();
      default: failures.push_back($sformatf("unknown test %s", name));
    endcase
    if (failures.size() == earlier_failures && checks == 0) failures.push_back("no check ran");
    if (failures.size() == earlier_failures) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED: %s", name, failures[earlier_failures]);
  endtask

  initial begin
    string name;
    string names[$];
    void'($urandom(SEED));
    if ($value$plusargs("TEST=%s", name) && name != "all") begin
      names.push_back(name);
    end else begin
      names = '{
          "trim_hand",
          "refs_hand",
          "slicer_hand",
          "pd_hand",
          "decode_hand",
          "loop_hand",
          "lock_hand",
          "run_hand",
          "escape_hand",
          "agc_hand",
          "agc_gated_hand",
          "ffe_conv",
          "mlse_tie",
          "mlse_viterbi",
          "seq_hand",
          "seq_service_hand",
          "top_clean",
          "top_timing",
          "top_service",
          "obs_hand",
          "train_hand"
      };
    end
    foreach (names[i]) run(names[i]);
    if (failures.size() != 0) $fatal(1, "%0d check(s) failed", failures.size());
    $finish;
  end

endmodule
