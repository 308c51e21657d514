// Control shadow (group CTRL) as APB words.
module stg_apb_shadow
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic      [ 4:0] word,
    input  logic             wr_en,
    input  logic      [31:0] wr_data,
    input  logic      [31:0] wr_mask,  // bit mask from the byte strobes
    output logic      [31:0] rd_data,
    output ctrl_grp_t        ctrl
);
  localparam int unsigned GAIN_WORDS = SLICES / 4;
  localparam ctrl_grp_t CTRL_RESET = ctrl_default(VARIANT);

  ctrl_grp_t ctrl_q;

  // GEAR PRESET LAYOUT
  function automatic logic [31:0] pack_gear(gear_grp_t gear, logic second);
    logic [31:0] data;
    data = '0;
    if (second) begin
      data[7:0] = gear.faid_step;
    end else begin
      data[4:0]   = gear.kp;
      data[12:8]  = gear.ki;
      data[23:16] = gear.pmax;
      data[24]    = gear.faid_en;
    end
    return data;
  endfunction

  // WORD LAYOUT
  function automatic logic [31:0] pack_word(ctrl_grp_t value, logic [4:0] index);
    logic [31:0] data;
    data = '0;
    for (int group = 0; group < GAIN_WORDS; group++) begin
      if (index == 5'(CTRL_TRIM_GAIN + group)) begin
        for (int lane = 0; lane < 4; lane++) begin
          data[8*lane+:8] = value.trim_gain[4*group+lane];
        end
      end
    end
    case (index)
      5'(CTRL_TRIM): begin
        data[0]    = value.ofs_track_en;
        data[11:8] = value.ofs_mu;
      end
      5'(CTRL_AGC): begin
        data[0]     = value.agc_en;
        data[1]     = value.agc_ungated;
        data[11:8]  = value.agc_window;
        data[23:16] = value.agc_target;
        data[31:24] = value.agc_deadband;
      end
      5'(CTRL_SIGDET): begin
        data[7:0]  = value.sd_assert;
        data[15:8] = value.sd_deassert;
      end
      5'(CTRL_DECODE): begin
        data[0] = value.precode_en;
        data[1] = value.lane_rev;
        data[2] = value.bit_swap;
      end
      5'(CTRL_EPOCH):     data[3:0] = value.epoch_log2;
      5'(CTRL_CDR): begin
        data[0]     = value.cdr_manual;
        data[14:8]  = value.manual_code;
        data[19:16] = value.ctle_code;
      end
      5'(CTRL_EYE): begin
        data[7:0]   = value.eye_thr;
        data[15:8]  = value.eye_open;
        data[23:16] = value.eye_closed;
        data[31:24] = value.lock_eye_thr;
      end
      5'(CTRL_LOCK0): begin
        data[3:0]   = value.lock_window;
        data[5:4]   = value.lock_good;
        data[15:8]  = value.lol_slips;
        data[31:16] = value.lock_pd_thr;
      end
      5'(CTRL_LOCK1): begin
        data[15:0]  = value.lol_pd_thr;
        data[31:16] = value.lock_f_thr;
      end
      5'(CTRL_LOCK2): begin
        data[15:0]  = value.lol_f_thr;
        data[23:16] = value.esc_step;
      end
      5'(CTRL_GEAR_ACQ0): data = pack_gear(value.gear_acq, 1'b0);
      5'(CTRL_GEAR_ACQ1): data = pack_gear(value.gear_acq, 1'b1);
      5'(CTRL_GEAR_TRK0): data = pack_gear(value.gear_trk, 1'b0);
      5'(CTRL_GEAR_TRK1): data = pack_gear(value.gear_trk, 1'b1);
      5'(CTRL_ADAPT): begin
        data[0]     = value.adapt_freeze;
        data[11:8]  = value.mu_ffe;
        data[15:12] = value.mu_level;
        data[19:16] = value.mu_fb;
        data[27:24] = value.leak;
      end
      5'(CTRL_HOLD): begin
        data[NT_MAX-1:0] = value.hold_tap;
        data[24]         = value.hold_fb;
        data[25]         = value.hold_level;
      end
      5'(CTRL_BOUND): begin
        data[7:0]   = value.bound_tap;
        data[14:8]  = value.bound_fb;
        data[22:16] = value.level_min;
        data[30:24] = value.level_max;
      end
      5'(CTRL_MON): begin
        data[1:0]  = value.prbs_poly;
        data[2]    = value.prbs_en;
        data[3]    = value.hist_mode;
        data[11:8] = value.snr_window;
      end
      5'(CTRL_SEQ0): begin
        data[15:0]  = value.t_sigdet;
        data[31:16] = value.t_agc;
      end
      5'(CTRL_SEQ1): begin
        data[15:0]  = value.t_acq;
        data[31:16] = value.t_ffe;
      end
      5'(CTRL_SEQ2):      data[15:0] = value.t_track;
      default:            ;
    endcase
    return data;
  endfunction

  function automatic ctrl_grp_t unpack_word(ctrl_grp_t value, logic [4:0] index, logic [31:0] data);
    ctrl_grp_t result;
    result = value;
    for (int group = 0; group < GAIN_WORDS; group++) begin
      if (index == 5'(CTRL_TRIM_GAIN + group)) begin
        for (int lane = 0; lane < 4; lane++) begin
          result.trim_gain[4*group+lane] = data[8*lane+:8];
        end
      end
    end
    case (index)
      5'(CTRL_TRIM): begin
        result.ofs_track_en = data[0];
        result.ofs_mu       = data[11:8];
      end
      5'(CTRL_AGC): begin
        result.agc_en       = data[0];
        result.agc_ungated  = data[1];
        result.agc_window   = data[11:8];
        result.agc_target   = data[23:16];
        result.agc_deadband = data[31:24];
      end
      5'(CTRL_SIGDET): begin
        result.sd_assert   = data[7:0];
        result.sd_deassert = data[15:8];
      end
      5'(CTRL_DECODE): begin
        result.precode_en = data[0];
        result.lane_rev   = data[1];
        result.bit_swap   = data[2];
      end
      5'(CTRL_EPOCH):     result.epoch_log2 = data[3:0];
      5'(CTRL_CDR): begin
        result.cdr_manual  = data[0];
        result.manual_code = data[14:8];
        result.ctle_code   = data[19:16];
      end
      5'(CTRL_EYE): begin
        result.eye_thr      = data[7:0];
        result.eye_open     = data[15:8];
        result.eye_closed   = data[23:16];
        result.lock_eye_thr = data[31:24];
      end
      5'(CTRL_LOCK0): begin
        result.lock_window = data[3:0];
        result.lock_good   = data[5:4];
        result.lol_slips   = data[15:8];
        result.lock_pd_thr = data[31:16];
      end
      5'(CTRL_LOCK1): begin
        result.lol_pd_thr = data[15:0];
        result.lock_f_thr = data[31:16];
      end
      5'(CTRL_LOCK2): begin
        result.lol_f_thr = data[15:0];
        result.esc_step  = data[23:16];
      end
      5'(CTRL_GEAR_ACQ0): begin
        result.gear_acq.kp      = data[4:0];
        result.gear_acq.ki      = data[12:8];
        result.gear_acq.pmax    = data[23:16];
        result.gear_acq.faid_en = data[24];
      end
      5'(CTRL_GEAR_ACQ1): result.gear_acq.faid_step = data[7:0];
      5'(CTRL_GEAR_TRK0): begin
        result.gear_trk.kp      = data[4:0];
        result.gear_trk.ki      = data[12:8];
        result.gear_trk.pmax    = data[23:16];
        result.gear_trk.faid_en = data[24];
      end
      5'(CTRL_GEAR_TRK1): result.gear_trk.faid_step = data[7:0];
      5'(CTRL_ADAPT): begin
        result.adapt_freeze = data[0];
        result.mu_ffe       = data[11:8];
        result.mu_level     = data[15:12];
        result.mu_fb        = data[19:16];
        result.leak         = data[27:24];
      end
      5'(CTRL_HOLD): begin
        result.hold_tap   = data[NT_MAX-1:0];
        result.hold_fb    = data[24];
        result.hold_level = data[25];
      end
      5'(CTRL_BOUND): begin
        result.bound_tap = data[7:0];
        result.bound_fb  = data[14:8];
        result.level_min = data[22:16];
        result.level_max = data[30:24];
      end
      5'(CTRL_MON): begin
        result.prbs_poly  = data[1:0];
        result.prbs_en    = data[2];
        result.hist_mode  = data[3];
        result.snr_window = data[11:8];
      end
      5'(CTRL_SEQ0): begin
        result.t_sigdet = data[15:0];
        result.t_agc    = data[31:16];
      end
      5'(CTRL_SEQ1): begin
        result.t_acq = data[15:0];
        result.t_ffe = data[31:16];
      end
      5'(CTRL_SEQ2):      result.t_track = data[15:0];
      default:            ;
    endcase
    return result;
  endfunction

  // STORAGE
  assign rd_data = pack_word(ctrl_q, word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET;
    end else if (wr_en) begin
      ctrl_q <= unpack_word(ctrl_q, word, (rd_data & ~wr_mask) | (wr_data & wr_mask));
    end
  end

  assign ctrl = ctrl_q;

endmodule
