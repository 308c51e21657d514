// Shared widths, configuration set, register map and latencies of the PAM4 receive DSP.
package stg_pkg;

  // VARIANTS
  typedef enum logic {
    VARIANT_LR = 1'b0,
    VARIANT_SR = 1'b1
  } variant_e;

  localparam int unsigned NT_LR = 24;
  localparam int unsigned NT_SR = 8;
  localparam int unsigned NT_MAX = NT_LR;
  localparam int unsigned SLICES = 32;
  localparam int unsigned SUB_BLOCK = 16;  // MLSE sub-block, warm-up and lookahead length
  localparam int unsigned COPY_LANES = 16;  // lanes served by one copy of a set field
  localparam int unsigned TAP_COPY_LANES = 8;  // lanes served by one copy of the FFE taps

  // DATAPATH WIDTHS
  localparam int unsigned ADC_W = 7;
  localparam int unsigned SAMPLE_W = 8;  // trimmed sample
  localparam int unsigned COEF_W = 9;
  localparam int unsigned FFE_SHIFT = 6;  // 64 = 1.0
  localparam int unsigned Y_W = 8;  // FFE output
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned FB_W = 8;  // DFE tap or alpha, 128 = 1.0
  localparam int unsigned FB_FRAC = 7;
  localparam int unsigned REF_W = 10;  // branch reference r(s,t)
  localparam int unsigned ERR_W = 8;
  localparam int unsigned SYM_W = 2;
  localparam int unsigned BM_W = 6;  // MLSE branch metric
  localparam int unsigned PM_W = 12;  // MLSE path metric, 48 branches of at most 63
  localparam int unsigned GAIN_W = 8;  // trim gain, 128 = 1.0
  localparam int unsigned GAIN_FRAC = 7;
  localparam int unsigned OFS_W = 12;  // applied offset, 1/16 LSB
  localparam int unsigned OFS_FRAC = 4;
  localparam int unsigned OFS_ACC_W = 24;  // offset accumulator, 2^-16 LSB
  localparam int unsigned OFS_ACC_FRAC = 16;
  localparam int unsigned VGA_W = 6;
  localparam int unsigned CTLE_W = 4;
  localparam int unsigned PI_W = 7;

  // CLOCK RECOVERY WIDTHS
  localparam int unsigned PD_W = 20;  // detector sum over one block
  localparam int unsigned PHASE_FRAC = 16;
  localparam int unsigned THETA_W = PI_W + PHASE_FRAC;
  localparam int unsigned FREQ_W = 20;  // codes per cycle, 16 fraction bits
  localparam int signed FREQ_MAX = 402653;  // 6.144 codes per cycle, 300 ppm
  localparam int unsigned FREQ_ACC_FRAC = 15;  // integrator bits below the LSB of f
  localparam int unsigned PMAX_SHIFT = 12;  // pmax field unit 1/16 code
  localparam int unsigned FAID_SHIFT = 6;  // faid_step field unit 2^-10 code per cycle
  localparam int unsigned EYE_LANES = 16;  // lanes of the closed count
  localparam int unsigned EYE_COUNT_W = 5;
  localparam int unsigned CDR_EYE_BLOCKS = 8;  // blocks in the eye sum W
  localparam int unsigned CDR_EYE_LAG = 4;  // blocks from the newest to the classified block
  localparam int unsigned EYE_SUM_W = 8;  // W, 0 to 128
  localparam int unsigned CDR_SIDE_BLOCKS = 2;  // blocks that give the side of an open run
  localparam int unsigned CDR_ESCAPE_DELAY = 32;  // ramp blocks before the eye is looked at
  localparam int unsigned CDR_LEVEL_HOLD_SHIFT = 4;  // level hold of 16 AGC cycle windows
  localparam int unsigned CDR_SLIP_TRAIN = 1024;  // cycles within which a slip continues a train

  // LATENCIES IN DSP CYCLES
  localparam int unsigned LAT_IN = 1;
  localparam int unsigned LAT_TRIM = 2;
  localparam int unsigned LAT_SLICER = 3;
  localparam int unsigned LAT_MLSE = 12;
  localparam int unsigned LAT_DECODE = 2;
  localparam int unsigned LAT_PD = 3;
  localparam int unsigned LAT_LOOP = 2;
  localparam int unsigned DRAIN_CYCLES = 32;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned COPY_WAIT = 4;  // covers the reset-flag synchronizer

  function automatic int unsigned ntaps(variant_e variant);
    return (variant == VARIANT_LR) ? NT_LR : NT_SR;
  endfunction

  // Blocks of lookahead on each side of the FFE window
  function automatic int unsigned ffe_span(variant_e variant, int unsigned lanes);
    return (ntaps(variant) - 1 + lanes - 1) / lanes;
  endfunction

  function automatic int unsigned ffe_pipe(variant_e variant);
    return (variant == VARIANT_LR) ? 4 : 3;
  endfunction

  function automatic int unsigned lat_ffe(variant_e variant, int unsigned lanes);
    return ffe_span(variant, lanes) + ffe_pipe(variant);
  endfunction

  // AGC gate: m of block n meets the closed count of block n - 2 at the detector's stage-3 input
  localparam int unsigned AGC_GATE_CLOSED = 4;
  localparam int unsigned AGC_SHORT_SHIFT = 2;  // gated window outside TRACK, in log2 blocks
  localparam int unsigned AGC_SKIP_MARGIN = 4;

  function automatic int unsigned agc_gate_delay(variant_e variant, int unsigned lanes);
    return lat_ffe(variant, lanes) + LAT_SLICER;
  endfunction

  function automatic int unsigned lat_data(variant_e variant, int unsigned lanes);
    return LAT_IN + LAT_TRIM + lat_ffe(variant, lanes) +
        ((variant == VARIANT_LR) ? LAT_MLSE : LAT_SLICER) + LAT_DECODE;
  endfunction

  function automatic int unsigned lat_loop(variant_e variant, int unsigned lanes);
    return LAT_IN + LAT_TRIM + lat_ffe(variant, lanes) + LAT_SLICER + LAT_PD + LAT_LOOP;
  endfunction

  // COMMIT GROUPS
  localparam int unsigned GROUPS = 5;
  localparam int unsigned GRP_COEF = 0;
  localparam int unsigned GRP_SHAPE = 1;
  localparam int unsigned GRP_MLSE = 2;
  localparam int unsigned GRP_GEAR = 3;
  localparam int unsigned GRP_CTRL = 4;
  typedef logic [GROUPS-1:0] group_mask_t;

  typedef enum logic [1:0] {
    RESULT_NONE    = 2'd0,
    RESULT_DONE    = 2'd1,
    RESULT_ABORTED = 2'd2
  } commit_result_e;

  // In-reset flag state, coded {flag, round, ready} so that both crossing levels are
  // flip-flop outputs
  typedef enum logic [2:0] {
    FLAG_WAIT   = 3'b000,
    FLAG_FLUSH  = 3'b100,
    FLAG_REWAIT = 3'b010,
    FLAG_RAISED = 3'b110,
    FLAG_DONE   = 3'b011
  } flag_state_e;
  localparam int unsigned FLAG_BIT = 2;
  localparam int unsigned FLAG_READY_BIT = 0;
  localparam int unsigned FLAG_SYNC_STAGES = 2;  // the two raises answer stale seens for this

  function automatic flag_state_e flag_next(flag_state_e state);
    unique case (state)
      FLAG_WAIT:   return FLAG_FLUSH;
      FLAG_FLUSH:  return FLAG_REWAIT;
      FLAG_REWAIT: return FLAG_RAISED;
      default:     return FLAG_DONE;
    endcase
  endfunction

  // CONFIGURATION SET
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [FB_W-1:0] fb_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [REF_W-1:0] ref_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic [SYM_W-1:0] sym_t;

  typedef struct packed {
    coef_t [NT_MAX-1:0] ffe;  // ffe[j] is tap j
    fb_t feedback;  // DFE tap (SR) or alpha (LR)
    level_t [3:0] level;  // level[i] for -3, -1, +1, +3
    logic [7:0] mlse_rel_thr;
    logic [7:0] slicer_margin;
  } coef_grp_t;

  typedef struct packed {
    logic [4:0] ntaps;
    logic [4:0] main;
  } shape_grp_t;

  typedef struct packed {logic enable;} mlse_grp_t;

  typedef struct packed {
    logic [4:0] kp;
    logic [4:0] ki;
    logic [7:0] pmax;
    logic faid_en;
    logic [7:0] faid_step;
  } gear_grp_t;

  typedef struct packed {
    logic [SLICES-1:0][GAIN_W-1:0] trim_gain;
    logic ofs_track_en;
    logic [3:0] ofs_mu;
    logic agc_en;
    logic agc_ungated;
    logic [3:0] agc_window;
    logic [7:0] agc_target;
    logic [7:0] agc_deadband;
    logic [7:0] sd_assert;
    logic [7:0] sd_deassert;
    logic precode_en;
    logic lane_rev;
    logic bit_swap;
    logic [3:0] epoch_log2;
    logic cdr_manual;
    logic [PI_W-1:0] manual_code;
    logic [CTLE_W-1:0] ctle_code;
    logic [7:0] eye_thr;
    logic [EYE_SUM_W-1:0] eye_open;
    logic [EYE_SUM_W-1:0] eye_closed;
    logic [7:0] lock_eye_thr;
    logic [3:0] lock_window;
    logic [1:0] lock_good;
    logic [7:0] lol_slips;
    logic [15:0] lock_pd_thr;
    logic [15:0] lol_pd_thr;
    logic [15:0] lock_f_thr;
    logic [15:0] lol_f_thr;
    logic [7:0] esc_step;
    gear_grp_t gear_acq;
    gear_grp_t gear_trk;
    logic adapt_freeze;
    logic [3:0] mu_ffe;
    logic [3:0] mu_level;
    logic [3:0] mu_fb;
    logic [3:0] leak;
    logic [NT_MAX-1:0] hold_tap;
    logic hold_fb;
    logic hold_level;
    logic [COEF_W-2:0] bound_tap;
    logic [FB_W-2:0] bound_fb;
    logic [LEVEL_W-2:0] level_min;
    logic [LEVEL_W-2:0] level_max;
    logic [1:0] prbs_poly;
    logic prbs_en;
    logic hist_mode;
    logic [3:0] snr_window;
    logic [15:0] t_sigdet;
    logic [15:0] t_agc;
    logic [15:0] t_acq;
    logic [15:0] t_ffe;
    logic [15:0] t_track;
  } ctrl_grp_t;

  typedef struct packed {
    coef_grp_t  coef;
    shape_grp_t shape;
    mlse_grp_t  mlse;
    gear_grp_t  gear;
    ctrl_grp_t  ctrl;
  } set_t;

  // Bank contents seen from the APB side (CTRL comes from the single shadow)
  typedef struct packed {
    coef_grp_t  coef;
    shape_grp_t shape;
    mlse_grp_t  mlse;
    gear_grp_t  gear;
  } bank_t;

  // ADAPTATION UPDATE SELECT
  localparam int unsigned UPD_SEL_W = 5;
  localparam int unsigned UPD_FB = NT_MAX;  // 24
  localparam int unsigned UPD_LEVEL0 = NT_MAX + 1;  // 25..28

  // BRING-UP SEQUENCER
  typedef enum logic [3:0] {
    SEQ_IDLE        = 4'd0,
    SEQ_WAIT_SIGNAL = 4'd1,
    SEQ_AGC         = 4'd2,
    SEQ_ACQUIRE     = 4'd3,
    SEQ_FFE         = 4'd4,
    SEQ_MLSE        = 4'd5,
    SEQ_TRACK       = 4'd6,
    SEQ_REACQUIRE   = 4'd7,
    SEQ_FAIL        = 4'd8
  } seq_state_e;

  localparam int unsigned BRINGUP_W = 20;  // bring-up length in cycles, saturating

  // ADAPTATION ENGINE
  localparam int unsigned ADAPT_LANES = 16;  // observation lanes, correlated in every block
  localparam int unsigned ADAPT_LEVEL_CATCHUP = 2;  // mu_level cut inside the level hold

  // The observation lanes lie in the middle of the block, where the detector summed over the
  // whole block locks the phase
  function automatic int unsigned obs_first(int unsigned lanes);
    return lanes / 2 - ADAPT_LANES / 2;
  endfunction
  localparam int unsigned ADAPT_FRAC = 15;  // accumulator bits below the coefficient LSB
  localparam int unsigned ADAPT_ACC_W = COEF_W + ADAPT_FRAC;
  localparam int unsigned ADAPT_CORR_W = 7;  // -48..48, feedback correlation
  localparam int unsigned LAT_ADAPT = 2;  // slicer output to the update port

  // Coefficients in visiting order: taps, feedback, four levels
  function automatic int unsigned adapt_coefs(variant_e variant);
    return ntaps(variant) + 5;
  endfunction

  // STATUS SNAPSHOT
  typedef struct packed {
    logic [PI_W-1:0] pi_code;
    logic signed [FREQ_W-1:0] freq;
    logic lock;
    logic gear_trk;
    logic [VGA_W-1:0] vga_code;
    logic signal_detect;
    logic [3:0] seq_state;
    logic work_tag;
    logic [15:0] flip_count;
    logic [SLICES-1:0][OFS_W-1:0] offset;
    logic [31:0] prbs_errors;
    logic [31:0] prbs_bits_hi;  // bit count / 2^16
    logic prbs_sync;
    logic [31:0] snr_signal;
    logic [31:0] snr_error;
    logic [BRINGUP_W-1:0] bringup_cycles;
  } status_t;

  // MONITORS
  localparam int unsigned SNR_LANES = 16;  // lanes 0..15 feed the SNR sums
  localparam int unsigned SNR_SUM_W = 32;
  localparam int unsigned HIST_COLUMNS = 32;
  localparam int unsigned HIST_ROWS = 16;
  localparam int unsigned HIST_BINS = HIST_COLUMNS * HIST_ROWS;
  localparam int unsigned HIST_BIN_W = 9;
  localparam int unsigned HIST_COUNT_W = 16;
  localparam int unsigned PRBS_STATE_W = 31;  // longest generator, PRBS31
  localparam int unsigned PRBS_LOSS_ERRORS = 32;  // errors in one block that drop sync
  localparam int unsigned PRBS_ERR_W = 32;
  localparam int unsigned PRBS_BITS_W = 48;  // the status shows bits 47:16

  typedef enum logic [1:0] {
    PRBS_POLY_7  = 2'd0,
    PRBS_POLY_15 = 2'd1,
    PRBS_POLY_31 = 2'd2
  } prbs_poly_e;

  // COMMANDS ACROSS THE CDC
  localparam int unsigned CMDS = 5;
  localparam int unsigned CMD_START = 0;
  localparam int unsigned CMD_SNAPSHOT = 1;
  localparam int unsigned CMD_CLEAR = 2;
  localparam int unsigned CMD_HIST_RUN = 3;
  localparam int unsigned CMD_HIST_STOP = 4;

  // INTERRUPT EVENTS
  localparam int unsigned EVENTS = 7;
  localparam int unsigned EV_COMMIT = 0;  // raised on the APB side
  localparam int unsigned EV_LOS = 1;
  localparam int unsigned EV_LOL = 2;
  localparam int unsigned EV_BRINGUP_DONE = 3;
  localparam int unsigned EV_BRINGUP_FAIL = 4;
  localparam int unsigned EV_PRBS = 5;
  localparam int unsigned EV_HIST_FULL = 6;
  localparam int unsigned DSP_EVENTS = EVENTS - 1;  // events 1..6 cross from the DSP side

  // REGISTER MAP (byte addresses)
  localparam int unsigned ADDR_W = 12;
  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [ADDR_W-1:0] REG_COMMIT = 12'h008;
  localparam logic [ADDR_W-1:0] REG_COMMIT_STATUS = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [ADDR_W-1:0] REG_CMD = 12'h018;
  localparam logic [ADDR_W-1:0] REG_CMD_STATUS = 12'h01C;
  localparam logic [ADDR_W-1:0] REG_SNAP_CDR = 12'h020;
  localparam logic [ADDR_W-1:0] REG_SNAP_FREQ = 12'h024;
  localparam logic [ADDR_W-1:0] REG_SNAP_AGC = 12'h028;
  localparam logic [ADDR_W-1:0] REG_SNAP_SET = 12'h02C;
  localparam logic [ADDR_W-1:0] REG_SNAP_PRBS_ERR = 12'h030;
  localparam logic [ADDR_W-1:0] REG_SNAP_PRBS_BITS = 12'h034;
  localparam logic [ADDR_W-1:0] REG_SNAP_SNR_SIG = 12'h038;
  localparam logic [ADDR_W-1:0] REG_SNAP_SNR_ERR = 12'h03C;
  localparam logic [ADDR_W-1:0] REG_HIST_ADDR = 12'h040;
  localparam logic [ADDR_W-1:0] REG_HIST_DATA = 12'h044;
  localparam logic [ADDR_W-1:0] REG_SNAP_BRINGUP = 12'h048;
  localparam logic [ADDR_W-1:0] REG_SNAP_OFFSET = 12'h080;  // 32 words
  localparam logic [ADDR_W-1:0] REG_BANK0 = 12'h100;
  localparam logic [ADDR_W-1:0] REG_BANK1 = 12'h180;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h200;

  localparam logic [31:0] ID_VALUE = 32'h5354_4701;

  // Word offsets inside a bank
  localparam int unsigned BANK_FFE = 0;  // words 0..23
  localparam int unsigned BANK_FEEDBACK = 24;
  localparam int unsigned BANK_LEVELS = 25;
  localparam int unsigned BANK_THRESH = 26;
  localparam int unsigned BANK_SHAPE = 27;
  localparam int unsigned BANK_MLSE = 28;
  localparam int unsigned BANK_GEAR0 = 29;
  localparam int unsigned BANK_GEAR1 = 30;
  localparam int unsigned BANK_WORDS = 32;

  // Word offsets inside the control shadow
  localparam int unsigned CTRL_TRIM_GAIN = 0;  // words 0..7, four slices each
  localparam int unsigned CTRL_TRIM = 8;
  localparam int unsigned CTRL_AGC = 9;
  localparam int unsigned CTRL_SIGDET = 10;
  localparam int unsigned CTRL_DECODE = 11;
  localparam int unsigned CTRL_EPOCH = 12;
  localparam int unsigned CTRL_CDR = 13;
  localparam int unsigned CTRL_EYE = 14;
  localparam int unsigned CTRL_LOCK0 = 15;
  localparam int unsigned CTRL_LOCK1 = 16;
  localparam int unsigned CTRL_LOCK2 = 17;
  localparam int unsigned CTRL_GEAR_ACQ0 = 18;
  localparam int unsigned CTRL_GEAR_ACQ1 = 19;
  localparam int unsigned CTRL_GEAR_TRK0 = 20;
  localparam int unsigned CTRL_GEAR_TRK1 = 21;
  localparam int unsigned CTRL_ADAPT = 22;
  localparam int unsigned CTRL_HOLD = 23;
  localparam int unsigned CTRL_BOUND = 24;
  localparam int unsigned CTRL_MON = 25;
  localparam int unsigned CTRL_SEQ0 = 26;
  localparam int unsigned CTRL_SEQ1 = 27;
  localparam int unsigned CTRL_SEQ2 = 28;
  localparam int unsigned CTRL_WORDS = 29;

  // DEFAULTS
  function automatic int unsigned main_default(variant_e variant);
    return (variant == VARIANT_LR) ? 3 : 1;
  endfunction

  function automatic gear_grp_t gear_acq_default();
    gear_grp_t gear;
    gear.kp = 5'd12;
    gear.ki = 5'd21;
    gear.pmax = 8'd64;
    gear.faid_en = 1'b1;
    gear.faid_step = 8'd255;
    return gear;
  endfunction

  function automatic gear_grp_t gear_trk_default();
    gear_grp_t gear;
    gear.kp = 5'd12;
    gear.ki = 5'd21;
    gear.pmax = 8'd16;
    gear.faid_en = 1'b0;
    gear.faid_step = 8'd0;
    return gear;
  endfunction

  function automatic bank_t bank_default(variant_e variant);
    bank_t bank;
    bank = '0;
    bank.coef.ffe[main_default(variant)] = coef_t'(64);
    bank.coef.feedback = (variant == VARIANT_LR) ? fb_t'(64) : fb_t'(0);
    // LR levels leave room for alpha 0.5 on the outer references (72 + 36 < 128)
    bank.coef.level[0] = level_t'((variant == VARIANT_LR) ? -72 : -96);
    bank.coef.level[1] = level_t'((variant == VARIANT_LR) ? -24 : -32);
    bank.coef.level[2] = level_t'((variant == VARIANT_LR) ? 24 : 32);
    bank.coef.level[3] = level_t'((variant == VARIANT_LR) ? 72 : 96);
    bank.coef.mlse_rel_thr = (variant == VARIANT_LR) ? 8'd20 : 8'd8;
    bank.coef.slicer_margin = 8'd8;
    bank.shape.ntaps = 5'(ntaps(variant));
    bank.shape.main = 5'(main_default(variant));
    bank.mlse.enable = 1'b0;
    bank.gear = gear_acq_default();
    return bank;
  endfunction

  function automatic ctrl_grp_t ctrl_default(variant_e variant);
    ctrl_grp_t ctrl;
    ctrl = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      ctrl.trim_gain[slice] = 8'd128;
    end
    ctrl.ofs_track_en = 1'b0;
    ctrl.ofs_mu = 4'd10;
    ctrl.agc_en = 1'b0;
    ctrl.agc_ungated = 1'b0;
    ctrl.agc_window = 4'd6;
    ctrl.agc_target = 8'd24;
    ctrl.agc_deadband = 8'd2;
    ctrl.sd_assert = 8'd8;
    ctrl.sd_deassert = 8'd4;
    ctrl.epoch_log2 = 4'd8;
    ctrl.ctle_code = 4'd8;
    ctrl.eye_thr = (variant == VARIANT_LR) ? 8'd12 : 8'd16;
    ctrl.eye_open = 8'd32;
    ctrl.eye_closed = (variant == VARIANT_LR) ? 8'd56 : 8'd48;
    ctrl.lock_eye_thr = 8'd88;
    ctrl.lock_window = 4'd10;
    ctrl.lock_good = 2'd1;
    ctrl.lol_slips = 8'd1;
    ctrl.lock_pd_thr = 16'd128;
    ctrl.lol_pd_thr = 16'd768;
    ctrl.lock_f_thr = 16'd4096;
    ctrl.lol_f_thr = 16'd16384;
    ctrl.esc_step = 8'd4;
    ctrl.gear_acq = gear_acq_default();
    ctrl.gear_trk = gear_trk_default();
    ctrl.adapt_freeze = 1'b1;
    ctrl.mu_ffe = 4'd8;
    ctrl.mu_level = 4'd6;
    ctrl.mu_fb = 4'd8;
    ctrl.leak = 4'd0;
    ctrl.hold_tap = '0;
    ctrl.hold_tap[main_default(variant)] = 1'b1;
    ctrl.hold_tap[main_default(variant)-1] = 1'b1;
    ctrl.bound_tap = 8'd255;
    ctrl.bound_fb = 7'd127;
    ctrl.level_min = 7'd8;
    ctrl.level_max = 7'd120;
    ctrl.prbs_poly = 2'd2;
    ctrl.snr_window = 4'd10;
    ctrl.t_sigdet = 16'd1024;
    ctrl.t_agc = 16'd2048;
    ctrl.t_acq = 16'd8192;
    ctrl.t_ffe = 16'd16384;
    ctrl.t_track = 16'd1024;
    return ctrl;
  endfunction

  function automatic set_t set_default(variant_e variant);
    set_t  set;
    bank_t bank;
    bank = bank_default(variant);
    set.coef = bank.coef;
    set.shape = bank.shape;
    set.mlse = bank.mlse;
    set.gear = bank.gear;
    set.ctrl = ctrl_default(variant);
    return set;
  endfunction

  // Masked merge used at the copy and at the flip
  function automatic set_t set_merge(set_t base, set_t fresh, group_mask_t mask);
    set_t merged;
    merged = base;
    if (mask[GRP_COEF]) merged.coef = fresh.coef;
    if (mask[GRP_SHAPE]) merged.shape = fresh.shape;
    if (mask[GRP_MLSE]) merged.mlse = fresh.mlse;
    if (mask[GRP_GEAR]) merged.gear = fresh.gear;
    if (mask[GRP_CTRL]) merged.ctrl = fresh.ctrl;
    return merged;
  endfunction

  // PAM4 HELPERS
  // Nominal symbol value of a level index: -3, -1, +1, +3
  function automatic logic signed [2:0] sym_value(sym_t sym);
    case (sym)
      2'd0: return -3'sd3;
      2'd1: return -3'sd1;
      2'd2: return 3'sd1;
      default: return 3'sd3;
    endcase
  endfunction

  // Gray decode of a level index: 0->00, 1->01, 2->11, 3->10
  function automatic logic [1:0] gray_bits(sym_t sym);
    return {sym[1], sym[1] ^ sym[0]};
  endfunction

endpackage
