module stg_regs_header_tb;
  import stg_pkg::*;
  import stg_ctl_tb_pkg::*;

  import "DPI-C" function int stg_header_value(
    input  string  name,
    output longint value
  );
  import "DPI-C" function int stg_header_indexed(
    input string name,
    input int first,
    input int second,
    output longint value
  );
  import "DPI-C" function int stg_header_count();
  import "DPI-C" function string stg_header_name(input int index);

  string errors[$];
  bit checked[string];

  // CHECKS
  function automatic void check(string name, longint expected);
    longint value;
    int found;
    found = stg_header_value(name, value);
    checked[name] = 1'b1;
    if (found < 0) errors.push_back({name, ": not in the bench macro table"});
    else if (found == 0) errors.push_back({name, ": missing from the header"});
    else if (value != expected)
      errors.push_back($sformatf("%s: header 0x%0h, package 0x%0h", name, value, expected));
  endfunction

  function automatic void check_indexed(string name, int first, int second, longint expected);
    longint value;
    int found;
    found = stg_header_indexed(name, first, second, value);
    if (found < 0) errors.push_back({name, ": not in the bench macro table"});
    else if (found == 0) errors.push_back({name, ": missing from the header"});
    else if (value != expected)
      errors.push_back(
          $sformatf(
          "%s(%0d, %0d): header 0x%0h, package 0x%0h", name, first, second, value, expected));
  endfunction

  function automatic int lowest_bit(word_t mask);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (mask[bit_index]) return bit_index;
    end
    return -1;
  endfunction

  // NAME_SHIFT and NAME_MASK of a field with the given in-place mask
  function automatic void check_field(string name, word_t mask);
    if (mask == 0) errors.push_back({name, ": the bench has no bits for this field"});
    check({name, "_SHIFT"}, longint'(lowest_bit(mask)));
    check({name, "_MASK"}, longint'(mask));
  endfunction

  function automatic word_t bit_mask(int high, int low);
    word_t mask;
    mask = '0;
    for (int bit_index = low; bit_index <= high; bit_index++) mask[bit_index] = 1'b1;
    return mask;
  endfunction

  // Field masks from the word layout of the testbench model
  function automatic word_t bank_field(int word, bank_t ones);
    bank_words_t words;
    words = bank_to_words(ones, VARIANT_LR);
    return words[word];
  endfunction

  function automatic word_t ctrl_field(int word, ctrl_grp_t ones);
    ctrl_words_t words;
    words = ctrl_to_words(ones);
    return words[word];
  endfunction

  function automatic word_t snap_field(logic [ADDR_W-1:0] addr, status_t ones);
    return snap_word(ones, addr);
  endfunction

  initial begin
    bank_t bank;
    ctrl_grp_t ctrl;
    gear_grp_t gear;
    logic [1:0][31:0] gear_words;
    status_t status;
    bank_words_t reset_words;
    string name;

    // ADDRESSES
    check("STG_REG_ID", REG_ID);
    check("STG_REG_CONFIG", REG_CONFIG);
    check("STG_REG_COMMIT", REG_COMMIT);
    check("STG_REG_COMMIT_STATUS", REG_COMMIT_STATUS);
    check("STG_REG_IRQ_STATUS", REG_IRQ_STATUS);
    check("STG_REG_IRQ_ENABLE", REG_IRQ_ENABLE);
    check("STG_REG_CMD", REG_CMD);
    check("STG_REG_CMD_STATUS", REG_CMD_STATUS);
    check("STG_REG_SNAP_CDR", REG_SNAP_CDR);
    check("STG_REG_SNAP_FREQ", REG_SNAP_FREQ);
    check("STG_REG_SNAP_AGC", REG_SNAP_AGC);
    check("STG_REG_SNAP_SET", REG_SNAP_SET);
    check("STG_REG_SNAP_PRBS_ERR", REG_SNAP_PRBS_ERR);
    check("STG_REG_SNAP_PRBS_BITS", REG_SNAP_PRBS_BITS);
    check("STG_REG_SNAP_SNR_SIG", REG_SNAP_SNR_SIG);
    check("STG_REG_SNAP_SNR_ERR", REG_SNAP_SNR_ERR);
    check("STG_REG_HIST_ADDR", REG_HIST_ADDR);
    check("STG_REG_HIST_DATA", REG_HIST_DATA);
    check("STG_REG_SNAP_BRINGUP", REG_SNAP_BRINGUP);
    for (int slice = 0; slice < int'(SLICES); slice++) begin
      check_indexed("STG_REG_SNAP_OFFSET", slice, 0, REG_SNAP_OFFSET + 4 * slice);
    end
    for (int word = 0; word < int'(BANK_WORDS); word++) begin
      check_indexed("STG_REG_BANK0", word, 0, REG_BANK0 + 4 * word);
      check_indexed("STG_REG_BANK1", word, 0, REG_BANK1 + 4 * word);
      check_indexed("STG_REG_BANK", 0, word, REG_BANK0 + 4 * word);
      check_indexed("STG_REG_BANK", 1, word, REG_BANK1 + 4 * word);
    end
    for (int word = 0; word < int'(CTRL_WORDS); word++) begin
      check_indexed("STG_REG_CTRL", word, 0, REG_CTRL + 4 * word);
    end

    // SIZES AND CODES
    check("STG_ID_VALUE", ID_VALUE);
    check("STG_NT_LR", NT_LR);
    check("STG_NT_SR", NT_SR);
    check("STG_SLICES", SLICES);
    check("STG_BANK_WORDS", BANK_WORDS);
    check("STG_CTRL_WORDS", CTRL_WORDS);
    check("STG_HIST_BINS", 1 << 9);
    check("STG_VARIANT_LR", VARIANT_LR);
    check("STG_VARIANT_SR", VARIANT_SR);
    check("STG_RESULT_NONE", RESULT_NONE);
    check("STG_RESULT_DONE", RESULT_DONE);
    check("STG_RESULT_ABORTED", RESULT_ABORTED);
    check("STG_PRBS_POLY_PRBS7", 0);
    check("STG_PRBS_POLY_PRBS15", 1);
    check("STG_PRBS_POLY_PRBS31", 2);
    check_field("STG_CONFIG_LANES", bit_mask(15, 0));
    check_field("STG_CONFIG_NT", bit_mask(20, 16));
    check_field("STG_CONFIG_VARIANT", bit_mask(24, 24));

    // COMMIT
    check("STG_GRP_COEF", 1 << GRP_COEF);
    check("STG_GRP_SHAPE", 1 << GRP_SHAPE);
    check("STG_GRP_MLSE", 1 << GRP_MLSE);
    check("STG_GRP_GEAR", 1 << GRP_GEAR);
    check("STG_GRP_CTRL", 1 << GRP_CTRL);
    check("STG_GRP_BANK", (1 << GRP_COEF) | (1 << GRP_SHAPE) | (1 << GRP_MLSE) | (1 << GRP_GEAR));
    check_field("STG_COMMIT_GROUPS", bit_mask(GROUPS - 1, 0));
    check_field("STG_COMMIT_BANK", bit_mask(8, 8));
    check_field("STG_COMMIT_STATUS_BUSY", bit_mask(0, 0));
    check_field("STG_COMMIT_STATUS_RESULT", bit_mask(2, 1));
    check_field("STG_COMMIT_STATUS_ACTIVE_VALID", bit_mask(3, 3));
    check_field("STG_COMMIT_STATUS_ACTIVE_BANK", bit_mask(4, 4));
    check_field("STG_COMMIT_STATUS_READY", bit_mask(5, 5));
    check_field("STG_COMMIT_STATUS_BANK0_LOCKED", bit_mask(6, 6));
    check_field("STG_COMMIT_STATUS_BANK1_LOCKED", bit_mask(7, 7));
    check_field("STG_COMMIT_STATUS_SHADOW_LOCKED", bit_mask(8, 8));
    check_field("STG_COMMIT_STATUS_LAST_MASK", bit_mask(8 + GROUPS, 9));

    // INTERRUPTS AND COMMANDS
    check("STG_IRQ_COMMIT", 1 << EV_COMMIT);
    check("STG_IRQ_LOS", 1 << EV_LOS);
    check("STG_IRQ_LOL", 1 << EV_LOL);
    check("STG_IRQ_BRINGUP_DONE", 1 << EV_BRINGUP_DONE);
    check("STG_IRQ_BRINGUP_FAIL", 1 << EV_BRINGUP_FAIL);
    check("STG_IRQ_PRBS", 1 << EV_PRBS);
    check("STG_IRQ_HIST_FULL", 1 << EV_HIST_FULL);
    check("STG_IRQ_ALL", (1 << EVENTS) - 1);
    check("STG_CMD_START", 1 << CMD_START);
    check("STG_CMD_SNAPSHOT", 1 << CMD_SNAPSHOT);
    check("STG_CMD_CLEAR", 1 << CMD_CLEAR);
    check("STG_CMD_HIST_RUN", 1 << CMD_HIST_RUN);
    check("STG_CMD_HIST_STOP", 1 << CMD_HIST_STOP);
    check("STG_CMD_ALL", (1 << CMDS) - 1);
    check_field("STG_CMD_STATUS_BUSY", bit_mask(CMDS - 1, 0));
    check_field("STG_CMD_STATUS_SNAPSHOT_DONE", bit_mask(8, 8));
    check_field("STG_CMD_STATUS_NOT_SERVED", bit_mask(16 + CMDS - 1, 16));

    // SNAPSHOT
    status = '0;
    status.pi_code = '1;
    check_field("STG_SNAP_CDR_PI_CODE", snap_field(REG_SNAP_CDR, status));
    status = '0;
    status.lock = '1;
    check_field("STG_SNAP_CDR_LOCK", snap_field(REG_SNAP_CDR, status));
    status = '0;
    status.gear_trk = '1;
    check_field("STG_SNAP_CDR_GEAR_TRK", snap_field(REG_SNAP_CDR, status));
    status = '0;
    status.vga_code = '1;
    check_field("STG_SNAP_AGC_VGA_CODE", snap_field(REG_SNAP_AGC, status));
    status = '0;
    status.signal_detect = '1;
    check_field("STG_SNAP_AGC_SIGNAL", snap_field(REG_SNAP_AGC, status));
    status = '0;
    status.flip_count = '1;
    check_field("STG_SNAP_SET_FLIP_COUNT", snap_field(REG_SNAP_SET, status));
    status = '0;
    status.work_tag = '1;
    check_field("STG_SNAP_SET_WORK_TAG", snap_field(REG_SNAP_SET, status));
    status = '0;
    status.seq_state = '1;
    check_field("STG_SNAP_SET_SEQ_STATE", snap_field(REG_SNAP_SET, status));
    status = '0;
    status.prbs_sync = '1;
    check_field("STG_SNAP_SET_PRBS_SYNC", snap_field(REG_SNAP_SET, status));
    status = '0;
    status.bringup_cycles = '1;
    check_field("STG_SNAP_BRINGUP_CYCLES", snap_field(REG_SNAP_BRINGUP, status));
    check("STG_SNAP_OFFSET_MASK", bit_mask(OFS_W - 1, 0));

    // HISTOGRAM
    check_field("STG_HIST_ADDR_BIN", bit_mask(8, 0));
    check_field("STG_HIST_DATA_COUNT", bit_mask(15, 0));
    check_field("STG_HIST_DATA_NOT_SERVED", bit_mask(30, 30));
    check_field("STG_HIST_DATA_COMPLETE", bit_mask(31, 31));

    // BANK WORDS
    check("STG_BANK_FFE", BANK_FFE);
    check("STG_BANK_FEEDBACK", BANK_FEEDBACK);
    check("STG_BANK_LEVELS", BANK_LEVELS);
    check("STG_BANK_THRESH", BANK_THRESH);
    check("STG_BANK_SHAPE", BANK_SHAPE);
    check("STG_BANK_MLSE", BANK_MLSE);
    check("STG_BANK_GEAR0", BANK_GEAR0);
    check("STG_BANK_GEAR1", BANK_GEAR1);
    bank = '0;
    bank.coef.ffe[0] = '1;
    check_field("STG_BANK_FFE_TAP", bank_field(BANK_FFE, bank));
    bank = '0;
    bank.coef.feedback = '1;
    check_field("STG_BANK_FEEDBACK", bank_field(BANK_FEEDBACK, bank));
    for (int level = 0; level < 4; level++) begin
      bank = '0;
      bank.coef.level[level] = '1;
      check_indexed("STG_BANK_LEVEL_SHIFT", level, 0, lowest_bit(bank_field(BANK_LEVELS, bank)));
      check_indexed("STG_BANK_LEVEL_MASK", level, 0, bank_field(BANK_LEVELS, bank));
    end
    bank = '0;
    bank.coef.mlse_rel_thr = '1;
    check_field("STG_BANK_MLSE_REL_THR", bank_field(BANK_THRESH, bank));
    bank = '0;
    bank.coef.slicer_margin = '1;
    check_field("STG_BANK_SLICER_MARGIN", bank_field(BANK_THRESH, bank));
    bank = '0;
    bank.shape.ntaps = '1;
    check_field("STG_BANK_NTAPS", bank_field(BANK_SHAPE, bank));
    bank = '0;
    bank.shape.main = '1;
    check_field("STG_BANK_MAIN", bank_field(BANK_SHAPE, bank));
    bank = '0;
    bank.mlse.enable = '1;
    check_field("STG_BANK_MLSE_ENABLE", bank_field(BANK_MLSE, bank));

    // BANK RESET VALUES
    reset_words = bank_to_words(bank_default(VARIANT_LR), VARIANT_LR);
    check("STG_BANK_LEVELS_RESET_LR", reset_words[BANK_LEVELS]);
    check("STG_BANK_THRESH_RESET_LR", reset_words[BANK_THRESH]);
    reset_words = bank_to_words(bank_default(VARIANT_SR), VARIANT_SR);
    check("STG_BANK_LEVELS_RESET_SR", reset_words[BANK_LEVELS]);
    check("STG_BANK_THRESH_RESET_SR", reset_words[BANK_THRESH]);

    // GEAR WORDS
    gear = '0;
    gear.kp = '1;
    gear_words = gear_to_words(gear);
    check_field("STG_GEAR_KP", gear_words[0]);
    gear = '0;
    gear.ki = '1;
    gear_words = gear_to_words(gear);
    check_field("STG_GEAR_KI", gear_words[0]);
    gear = '0;
    gear.pmax = '1;
    gear_words = gear_to_words(gear);
    check_field("STG_GEAR_PMAX", gear_words[0]);
    gear = '0;
    gear.faid_en = '1;
    gear_words = gear_to_words(gear);
    check_field("STG_GEAR_FAID_EN", gear_words[0]);
    gear = '0;
    gear.faid_step = '1;
    gear_words = gear_to_words(gear);
    check_field("STG_GEAR_FAID_STEP", gear_words[1]);

    // CONTROL SHADOW WORDS
    check("STG_CTRL_TRIM_GAIN", CTRL_TRIM_GAIN);
    check("STG_CTRL_TRIM", CTRL_TRIM);
    check("STG_CTRL_AGC", CTRL_AGC);
    check("STG_CTRL_SIGDET", CTRL_SIGDET);
    check("STG_CTRL_DECODE", CTRL_DECODE);
    check("STG_CTRL_EPOCH", CTRL_EPOCH);
    check("STG_CTRL_CDR", CTRL_CDR);
    check("STG_CTRL_EYE", CTRL_EYE);
    check("STG_CTRL_LOCK0", CTRL_LOCK0);
    check("STG_CTRL_LOCK1", CTRL_LOCK1);
    check("STG_CTRL_LOCK2", CTRL_LOCK2);
    check("STG_CTRL_GEAR_ACQ0", CTRL_GEAR_ACQ0);
    check("STG_CTRL_GEAR_ACQ1", CTRL_GEAR_ACQ1);
    check("STG_CTRL_GEAR_TRK0", CTRL_GEAR_TRK0);
    check("STG_CTRL_GEAR_TRK1", CTRL_GEAR_TRK1);
    check("STG_CTRL_ADAPT", CTRL_ADAPT);
    check("STG_CTRL_HOLD", CTRL_HOLD);
    check("STG_CTRL_BOUND", CTRL_BOUND);
    check("STG_CTRL_MON", CTRL_MON);
    check("STG_CTRL_SEQ0", CTRL_SEQ0);
    check("STG_CTRL_SEQ1", CTRL_SEQ1);
    check("STG_CTRL_SEQ2", CTRL_SEQ2);
    for (int slice = 0; slice < int'(SLICES); slice++) begin
      ctrl = '0;
      ctrl.trim_gain[slice] = '1;
      check_indexed("STG_CTRL_TRIM_GAIN_SHIFT", slice, 0, lowest_bit(
                    ctrl_field(CTRL_TRIM_GAIN + slice / 4, ctrl)));
      check_indexed("STG_CTRL_TRIM_GAIN_MASK", slice, 0, ctrl_field(CTRL_TRIM_GAIN + slice / 4, ctrl
                    ));
    end
    ctrl = '0;
    ctrl.ofs_track_en = '1;
    check_field("STG_CTRL_OFS_TRACK_EN", ctrl_field(CTRL_TRIM, ctrl));
    ctrl = '0;
    ctrl.ofs_mu = '1;
    check_field("STG_CTRL_OFS_MU", ctrl_field(CTRL_TRIM, ctrl));
    ctrl = '0;
    ctrl.agc_en = '1;
    check_field("STG_CTRL_AGC_EN", ctrl_field(CTRL_AGC, ctrl));
    ctrl = '0;
    ctrl.agc_ungated = '1;
    check_field("STG_CTRL_AGC_UNGATED", ctrl_field(CTRL_AGC, ctrl));
    ctrl = '0;
    ctrl.agc_window = '1;
    check_field("STG_CTRL_AGC_WINDOW", ctrl_field(CTRL_AGC, ctrl));
    ctrl = '0;
    ctrl.agc_target = '1;
    check_field("STG_CTRL_AGC_TARGET", ctrl_field(CTRL_AGC, ctrl));
    ctrl = '0;
    ctrl.agc_deadband = '1;
    check_field("STG_CTRL_AGC_DEADBAND", ctrl_field(CTRL_AGC, ctrl));
    ctrl = '0;
    ctrl.sd_assert = '1;
    check_field("STG_CTRL_SD_ASSERT", ctrl_field(CTRL_SIGDET, ctrl));
    ctrl = '0;
    ctrl.sd_deassert = '1;
    check_field("STG_CTRL_SD_DEASSERT", ctrl_field(CTRL_SIGDET, ctrl));
    ctrl = '0;
    ctrl.precode_en = '1;
    check_field("STG_CTRL_PRECODE_EN", ctrl_field(CTRL_DECODE, ctrl));
    ctrl = '0;
    ctrl.lane_rev = '1;
    check_field("STG_CTRL_LANE_REV", ctrl_field(CTRL_DECODE, ctrl));
    ctrl = '0;
    ctrl.bit_swap = '1;
    check_field("STG_CTRL_BIT_SWAP", ctrl_field(CTRL_DECODE, ctrl));
    ctrl = '0;
    ctrl.epoch_log2 = '1;
    check_field("STG_CTRL_EPOCH_LOG2", ctrl_field(CTRL_EPOCH, ctrl));
    ctrl = '0;
    ctrl.cdr_manual = '1;
    check_field("STG_CTRL_CDR_MANUAL", ctrl_field(CTRL_CDR, ctrl));
    ctrl = '0;
    ctrl.manual_code = '1;
    check_field("STG_CTRL_MANUAL_CODE", ctrl_field(CTRL_CDR, ctrl));
    ctrl = '0;
    ctrl.ctle_code = '1;
    check_field("STG_CTRL_CTLE_CODE", ctrl_field(CTRL_CDR, ctrl));
    ctrl = '0;
    ctrl.eye_thr = '1;
    check_field("STG_CTRL_EYE_THR", ctrl_field(CTRL_EYE, ctrl));
    ctrl = '0;
    ctrl.eye_open = '1;
    check_field("STG_CTRL_EYE_OPEN", ctrl_field(CTRL_EYE, ctrl));
    ctrl = '0;
    ctrl.eye_closed = '1;
    check_field("STG_CTRL_EYE_CLOSED", ctrl_field(CTRL_EYE, ctrl));
    ctrl = '0;
    ctrl.lock_eye_thr = '1;
    check_field("STG_CTRL_LOCK_EYE_THR", ctrl_field(CTRL_EYE, ctrl));
    ctrl = '0;
    ctrl.lock_window = '1;
    check_field("STG_CTRL_LOCK_WINDOW", ctrl_field(CTRL_LOCK0, ctrl));
    ctrl = '0;
    ctrl.lock_good = '1;
    check_field("STG_CTRL_LOCK_GOOD", ctrl_field(CTRL_LOCK0, ctrl));
    ctrl = '0;
    ctrl.lol_slips = '1;
    check_field("STG_CTRL_LOL_SLIPS", ctrl_field(CTRL_LOCK0, ctrl));
    ctrl = '0;
    ctrl.lock_pd_thr = '1;
    check_field("STG_CTRL_LOCK_PD_THR", ctrl_field(CTRL_LOCK0, ctrl));
    ctrl = '0;
    ctrl.lol_pd_thr = '1;
    check_field("STG_CTRL_LOL_PD_THR", ctrl_field(CTRL_LOCK1, ctrl));
    ctrl = '0;
    ctrl.lock_f_thr = '1;
    check_field("STG_CTRL_LOCK_F_THR", ctrl_field(CTRL_LOCK1, ctrl));
    ctrl = '0;
    ctrl.lol_f_thr = '1;
    check_field("STG_CTRL_LOL_F_THR", ctrl_field(CTRL_LOCK2, ctrl));
    ctrl = '0;
    ctrl.esc_step = '1;
    check_field("STG_CTRL_ESC_STEP", ctrl_field(CTRL_LOCK2, ctrl));
    ctrl = '0;
    ctrl.adapt_freeze = '1;
    check_field("STG_CTRL_ADAPT_FREEZE", ctrl_field(CTRL_ADAPT, ctrl));
    ctrl = '0;
    ctrl.mu_ffe = '1;
    check_field("STG_CTRL_MU_FFE", ctrl_field(CTRL_ADAPT, ctrl));
    ctrl = '0;
    ctrl.mu_level = '1;
    check_field("STG_CTRL_MU_LEVEL", ctrl_field(CTRL_ADAPT, ctrl));
    ctrl = '0;
    ctrl.mu_fb = '1;
    check_field("STG_CTRL_MU_FB", ctrl_field(CTRL_ADAPT, ctrl));
    ctrl = '0;
    ctrl.leak = '1;
    check_field("STG_CTRL_LEAK", ctrl_field(CTRL_ADAPT, ctrl));
    ctrl = '0;
    ctrl.hold_tap = '1;
    check_field("STG_CTRL_HOLD_TAP", ctrl_field(CTRL_HOLD, ctrl));
    ctrl = '0;
    ctrl.hold_fb = '1;
    check_field("STG_CTRL_HOLD_FB", ctrl_field(CTRL_HOLD, ctrl));
    ctrl = '0;
    ctrl.hold_level = '1;
    check_field("STG_CTRL_HOLD_LEVEL", ctrl_field(CTRL_HOLD, ctrl));
    ctrl = '0;
    ctrl.bound_tap = '1;
    check_field("STG_CTRL_BOUND_TAP", ctrl_field(CTRL_BOUND, ctrl));
    ctrl = '0;
    ctrl.bound_fb = '1;
    check_field("STG_CTRL_BOUND_FB", ctrl_field(CTRL_BOUND, ctrl));
    ctrl = '0;
    ctrl.level_min = '1;
    check_field("STG_CTRL_LEVEL_MIN", ctrl_field(CTRL_BOUND, ctrl));
    ctrl = '0;
    ctrl.level_max = '1;
    check_field("STG_CTRL_LEVEL_MAX", ctrl_field(CTRL_BOUND, ctrl));
    ctrl = '0;
    ctrl.prbs_poly = '1;
    check_field("STG_CTRL_PRBS_POLY", ctrl_field(CTRL_MON, ctrl));
    ctrl = '0;
    ctrl.prbs_en = '1;
    check_field("STG_CTRL_PRBS_EN", ctrl_field(CTRL_MON, ctrl));
    ctrl = '0;
    ctrl.hist_mode = '1;
    check_field("STG_CTRL_HIST_MODE", ctrl_field(CTRL_MON, ctrl));
    ctrl = '0;
    ctrl.snr_window = '1;
    check_field("STG_CTRL_SNR_WINDOW", ctrl_field(CTRL_MON, ctrl));
    ctrl = '0;
    ctrl.t_sigdet = '1;
    check_field("STG_CTRL_T_SIGDET", ctrl_field(CTRL_SEQ0, ctrl));
    ctrl = '0;
    ctrl.t_agc = '1;
    check_field("STG_CTRL_T_AGC", ctrl_field(CTRL_SEQ0, ctrl));
    ctrl = '0;
    ctrl.t_acq = '1;
    check_field("STG_CTRL_T_ACQ", ctrl_field(CTRL_SEQ1, ctrl));
    ctrl = '0;
    ctrl.t_ffe = '1;
    check_field("STG_CTRL_T_FFE", ctrl_field(CTRL_SEQ1, ctrl));
    ctrl = '0;
    ctrl.t_track = '1;
    check_field("STG_CTRL_T_TRACK", ctrl_field(CTRL_SEQ2, ctrl));

    // Every macro of the table must have been compared
    for (int index = 0; index < stg_header_count(); index++) begin
      name = stg_header_name(index);
      if (!checked.exists(name)) errors.push_back({name, ": in the header but not checked"});
    end

    if (errors.size() == 0) begin
      $display("TEST regs_header PASSED (%0d macros)", checked.size());
      $finish;
    end else begin
      foreach (errors[index]) $display("%s", errors[index]);
      $display("TEST regs_header FAILED: %s", errors[0]);
      $fatal(1, "%0d mismatches", errors.size());
    end
  end

endmodule
