// Register word layout of the banks and the control shadow, shared by the testbench models.
package stg_reg_words_pkg;
  import stg_pkg::*;

  typedef logic [BANK_WORDS-1:0][31:0] bank_words_t;
  typedef logic [CTRL_WORDS-1:0][31:0] ctrl_words_t;

  // INTERRUPT CLEAR
  // An event raised this many DSP edges after the edge of its W1C, or fewer, may be lost to that
  // W1C. An event raised later must set its IRQ_STATUS bit.
  localparam int IRQ_CLEAR_FREE_EDGES = 5;

  // PACKING
  function automatic logic [1:0][31:0] gear_to_words(gear_grp_t gear);
    logic [1:0][31:0] words;
    words = '0;
    words[0][4:0] = gear.kp;
    words[0][12:8] = gear.ki;
    words[0][23:16] = gear.pmax;
    words[0][24] = gear.faid_en;
    words[1][7:0] = gear.faid_step;
    return words;
  endfunction

  function automatic gear_grp_t gear_from_words(logic [31:0] first, logic [31:0] second);
    gear_grp_t gear;
    gear.kp = first[4:0];
    gear.ki = first[12:8];
    gear.pmax = first[23:16];
    gear.faid_en = first[24];
    gear.faid_step = second[7:0];
    return gear;
  endfunction

  function automatic bank_t bank_from_words(bank_words_t words, variant_e variant);
    bank_t bank;
    bank = '0;
    for (int tap = 0; tap < NT_MAX; tap++) begin
      if (tap < int'(ntaps(variant))) bank.coef.ffe[tap] = words[BANK_FFE+tap][COEF_W-1:0];
    end
    bank.coef.feedback = words[BANK_FEEDBACK][FB_W-1:0];
    for (int level = 0; level < 4; level++) begin
      bank.coef.level[level] = words[BANK_LEVELS][8*level+:8];
    end
    bank.coef.mlse_rel_thr = words[BANK_THRESH][7:0];
    bank.coef.slicer_margin = words[BANK_THRESH][15:8];
    bank.shape.ntaps = words[BANK_SHAPE][4:0];
    bank.shape.main = words[BANK_SHAPE][12:8];
    bank.mlse.enable = words[BANK_MLSE][0];
    bank.gear = gear_from_words(words[BANK_GEAR0], words[BANK_GEAR1]);
    return bank;
  endfunction

  function automatic bank_words_t bank_to_words(bank_t bank, variant_e variant);
    bank_words_t words;
    logic [1:0][31:0] gear;
    words = '0;
    for (int tap = 0; tap < NT_MAX; tap++) begin
      if (tap < int'(ntaps(variant))) words[BANK_FFE+tap][COEF_W-1:0] = bank.coef.ffe[tap];
    end
    words[BANK_FEEDBACK][FB_W-1:0] = bank.coef.feedback;
    for (int level = 0; level < 4; level++) begin
      words[BANK_LEVELS][8*level+:8] = bank.coef.level[level];
    end
    words[BANK_THRESH][7:0] = bank.coef.mlse_rel_thr;
    words[BANK_THRESH][15:8] = bank.coef.slicer_margin;
    words[BANK_SHAPE][4:0] = bank.shape.ntaps;
    words[BANK_SHAPE][12:8] = bank.shape.main;
    words[BANK_MLSE][0] = bank.mlse.enable;
    gear = gear_to_words(bank.gear);
    words[BANK_GEAR0] = gear[0];
    words[BANK_GEAR1] = gear[1];
    return words;
  endfunction

  function automatic ctrl_grp_t ctrl_from_words(ctrl_words_t words);
    ctrl_grp_t ctrl;
    ctrl = '0;
    for (int slice = 0; slice < int'(SLICES); slice++) begin
      ctrl.trim_gain[slice] = words[CTRL_TRIM_GAIN+slice/4][8*(slice%4)+:8];
    end
    ctrl.ofs_track_en = words[CTRL_TRIM][0];
    ctrl.ofs_mu = words[CTRL_TRIM][11:8];
    ctrl.agc_en = words[CTRL_AGC][0];
    ctrl.agc_ungated = words[CTRL_AGC][1];
    ctrl.agc_window = words[CTRL_AGC][11:8];
    ctrl.agc_target = words[CTRL_AGC][23:16];
    ctrl.agc_deadband = words[CTRL_AGC][31:24];
    ctrl.sd_assert = words[CTRL_SIGDET][7:0];
    ctrl.sd_deassert = words[CTRL_SIGDET][15:8];
    ctrl.precode_en = words[CTRL_DECODE][0];
    ctrl.lane_rev = words[CTRL_DECODE][1];
    ctrl.bit_swap = words[CTRL_DECODE][2];
    ctrl.epoch_log2 = words[CTRL_EPOCH][3:0];
    ctrl.cdr_manual = words[CTRL_CDR][0];
    ctrl.manual_code = words[CTRL_CDR][14:8];
    ctrl.ctle_code = words[CTRL_CDR][19:16];
    ctrl.eye_thr = words[CTRL_EYE][7:0];
    ctrl.eye_open = words[CTRL_EYE][15:8];
    ctrl.eye_closed = words[CTRL_EYE][23:16];
    ctrl.lock_eye_thr = words[CTRL_EYE][31:24];
    ctrl.lock_window = words[CTRL_LOCK0][3:0];
    ctrl.lock_good = words[CTRL_LOCK0][5:4];
    ctrl.lol_slips = words[CTRL_LOCK0][15:8];
    ctrl.lock_pd_thr = words[CTRL_LOCK0][31:16];
    ctrl.lol_pd_thr = words[CTRL_LOCK1][15:0];
    ctrl.lock_f_thr = words[CTRL_LOCK1][31:16];
    ctrl.lol_f_thr = words[CTRL_LOCK2][15:0];
    ctrl.esc_step = words[CTRL_LOCK2][23:16];
    ctrl.gear_acq = gear_from_words(words[CTRL_GEAR_ACQ0], words[CTRL_GEAR_ACQ1]);
    ctrl.gear_trk = gear_from_words(words[CTRL_GEAR_TRK0], words[CTRL_GEAR_TRK1]);
    ctrl.adapt_freeze = words[CTRL_ADAPT][0];
    ctrl.mu_ffe = words[CTRL_ADAPT][11:8];
    ctrl.mu_level = words[CTRL_ADAPT][15:12];
    ctrl.mu_fb = words[CTRL_ADAPT][19:16];
    ctrl.leak = words[CTRL_ADAPT][27:24];
    ctrl.hold_tap = words[CTRL_HOLD][NT_MAX-1:0];
    ctrl.hold_fb = words[CTRL_HOLD][24];
    ctrl.hold_level = words[CTRL_HOLD][25];
    ctrl.bound_tap = words[CTRL_BOUND][7:0];
    ctrl.bound_fb = words[CTRL_BOUND][14:8];
    ctrl.level_min = words[CTRL_BOUND][22:16];
    ctrl.level_max = words[CTRL_BOUND][30:24];
    ctrl.prbs_poly = words[CTRL_MON][1:0];
    ctrl.prbs_en = words[CTRL_MON][2];
    ctrl.hist_mode = words[CTRL_MON][3];
    ctrl.snr_window = words[CTRL_MON][11:8];
    ctrl.t_sigdet = words[CTRL_SEQ0][15:0];
    ctrl.t_agc = words[CTRL_SEQ0][31:16];
    ctrl.t_acq = words[CTRL_SEQ1][15:0];
    ctrl.t_ffe = words[CTRL_SEQ1][31:16];
    ctrl.t_track = words[CTRL_SEQ2][15:0];
    return ctrl;
  endfunction

  function automatic ctrl_words_t ctrl_to_words(ctrl_grp_t ctrl);
    ctrl_words_t words;
    logic [1:0][31:0] gear;
    words = '0;
    for (int slice = 0; slice < int'(SLICES); slice++) begin
      words[CTRL_TRIM_GAIN+slice/4][8*(slice%4)+:8] = ctrl.trim_gain[slice];
    end
    words[CTRL_TRIM][0] = ctrl.ofs_track_en;
    words[CTRL_TRIM][11:8] = ctrl.ofs_mu;
    words[CTRL_AGC][0] = ctrl.agc_en;
    words[CTRL_AGC][1] = ctrl.agc_ungated;
    words[CTRL_AGC][11:8] = ctrl.agc_window;
    words[CTRL_AGC][23:16] = ctrl.agc_target;
    words[CTRL_AGC][31:24] = ctrl.agc_deadband;
    words[CTRL_SIGDET][7:0] = ctrl.sd_assert;
    words[CTRL_SIGDET][15:8] = ctrl.sd_deassert;
    words[CTRL_DECODE][0] = ctrl.precode_en;
    words[CTRL_DECODE][1] = ctrl.lane_rev;
    words[CTRL_DECODE][2] = ctrl.bit_swap;
    words[CTRL_EPOCH][3:0] = ctrl.epoch_log2;
    words[CTRL_CDR][0] = ctrl.cdr_manual;
    words[CTRL_CDR][14:8] = ctrl.manual_code;
    words[CTRL_CDR][19:16] = ctrl.ctle_code;
    words[CTRL_EYE][7:0] = ctrl.eye_thr;
    words[CTRL_EYE][15:8] = ctrl.eye_open;
    words[CTRL_EYE][23:16] = ctrl.eye_closed;
    words[CTRL_EYE][31:24] = ctrl.lock_eye_thr;
    words[CTRL_LOCK0][3:0] = ctrl.lock_window;
    words[CTRL_LOCK0][5:4] = ctrl.lock_good;
    words[CTRL_LOCK0][15:8] = ctrl.lol_slips;
    words[CTRL_LOCK0][31:16] = ctrl.lock_pd_thr;
    words[CTRL_LOCK1][15:0] = ctrl.lol_pd_thr;
    words[CTRL_LOCK1][31:16] = ctrl.lock_f_thr;
    words[CTRL_LOCK2][15:0] = ctrl.lol_f_thr;
    words[CTRL_LOCK2][23:16] = ctrl.esc_step;
    gear = gear_to_words(ctrl.gear_acq);
    words[CTRL_GEAR_ACQ0] = gear[0];
    words[CTRL_GEAR_ACQ1] = gear[1];
    gear = gear_to_words(ctrl.gear_trk);
    words[CTRL_GEAR_TRK0] = gear[0];
    words[CTRL_GEAR_TRK1] = gear[1];
    words[CTRL_ADAPT][0] = ctrl.adapt_freeze;
    words[CTRL_ADAPT][11:8] = ctrl.mu_ffe;
    words[CTRL_ADAPT][15:12] = ctrl.mu_level;
    words[CTRL_ADAPT][19:16] = ctrl.mu_fb;
    words[CTRL_ADAPT][27:24] = ctrl.leak;
    words[CTRL_HOLD][NT_MAX-1:0] = ctrl.hold_tap;
    words[CTRL_HOLD][24] = ctrl.hold_fb;
    words[CTRL_HOLD][25] = ctrl.hold_level;
    words[CTRL_BOUND][7:0] = ctrl.bound_tap;
    words[CTRL_BOUND][14:8] = ctrl.bound_fb;
    words[CTRL_BOUND][22:16] = ctrl.level_min;
    words[CTRL_BOUND][30:24] = ctrl.level_max;
    words[CTRL_MON][1:0] = ctrl.prbs_poly;
    words[CTRL_MON][2] = ctrl.prbs_en;
    words[CTRL_MON][3] = ctrl.hist_mode;
    words[CTRL_MON][11:8] = ctrl.snr_window;
    words[CTRL_SEQ0][15:0] = ctrl.t_sigdet;
    words[CTRL_SEQ0][31:16] = ctrl.t_agc;
    words[CTRL_SEQ1][15:0] = ctrl.t_acq;
    words[CTRL_SEQ1][31:16] = ctrl.t_ffe;
    words[CTRL_SEQ2][15:0] = ctrl.t_track;
    return words;
  endfunction

  // Bits of each word that hold a field; every other bit reads 0
  function automatic bank_words_t bank_field_mask(variant_e variant);
    bank_words_t ones;
    ones = '1;
    return bank_to_words(bank_from_words(ones, variant), variant);
  endfunction

  function automatic ctrl_words_t ctrl_field_mask();
    ctrl_words_t ones;
    ones = '1;
    return ctrl_to_words(ctrl_from_words(ones));
  endfunction

endpackage
