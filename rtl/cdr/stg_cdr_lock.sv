// Windowed lock detector, level hold and the request for an escape ramp of the clock recovery.
module stg_cdr_lock
  import stg_pkg::*;
(
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_set_if.stage sets,
    input logic take,  // stage 3 block is taken in by the loop
    input logic sum_tag,
    input logic signed [PD_W-1:0] pd_in,
    input logic [EYE_COUNT_W-1:0] closed,
    input logic slip_late,  // one cycle after stage 3, with the block's other values below
    input logic slip_early,
    input logic signed [FREQ_W-1:0] freq,
    input logic service,  // cdr_service of the sequencer
    input logic [VGA_W-1:0] vga_code,
    input logic train_hold,  // live slip train that keeps the ramp off in service
    output logic escape,
    output logic escape_tag,
    output logic lock,
    output logic lock_rise,
    output logic gain_change,  // vga_code moved on the last edge
    output logic level_hold
);

  localparam int unsigned WINDOW_LOG_W = 4;
  localparam int unsigned COUNT_W = (1 << WINDOW_LOG_W) - 1;  // longest window 2^15 blocks
  localparam int unsigned ACC_W = PD_W + COUNT_W;
  localparam int unsigned CLOSED_W = EYE_COUNT_W + COUNT_W + 4;  // 16 * C
  localparam int unsigned SLIP_COUNT_W = 8;
  localparam int unsigned DRIFT_W = FREQ_W + 1;
  localparam int unsigned GOOD_RUN_W = 2;
  localparam logic [SLIP_COUNT_W-1:0] SLIP_COUNT_MAX = '1;
  localparam logic [GOOD_RUN_W-1:0] GOOD_RUN_MAX = '1;
  localparam int unsigned HOLD_W = 20;  // 2^(15 + CDR_LEVEL_HOLD_SHIFT) cycles at most
  localparam int unsigned HOLD_LOG_W = $clog2(HOLD_W);
  localparam logic [VGA_W-1:0] VGA_RESET = VGA_W'(32);  // reset code of the AGC

  // Stage 4 registers
  logic window_take;
  logic window_tag;
  logic signed [PD_W-1:0] window_pd;
  logic [EYE_COUNT_W-1:0] window_closed;

  logic [WINDOW_LOG_W-1:0] window_log;
  logic [COUNT_W-1:0] window_last;
  logic [COUNT_W-1:0] count;
  logic window_end;
  logic signed [ACC_W-1:0] acc_pd;
  logic signed [ACC_W-1:0] acc_pd_next;
  logic [CLOSED_W-1:0] acc_closed;
  logic [CLOSED_W-1:0] acc_closed_next;
  logic [SLIP_COUNT_W-1:0] slips;
  logic [SLIP_COUNT_W-1:0] slips_next;

  // Totals are judged one cycle after the window ends, against the f it left behind.
  logic judge;
  logic judge_tag;
  logic signed [ACC_W-1:0] total_pd;
  logic [CLOSED_W-1:0] total_closed;
  logic [SLIP_COUNT_W-1:0] total_slips;

  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_grp_t judge_ctrl;
  gear_grp_t judge_gear;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ACC_W-1:0] magnitude;
  logic [ACC_W-1:0] mean;
  logic [CLOSED_W-1:0] closed_mean;
  logic signed [DRIFT_W-1:0] freq_change;
  logic [DRIFT_W-1:0] drift;
  logic signed [FREQ_W-1:0] freq_start;
  logic no_slip;
  logic eye_closed;
  logic good;
  logic bad;
  logic [GOOD_RUN_W-1:0] good_run;  // consecutive good windows before this one
  logic lock_set;

  // Level hold
  logic [3:0] hold_window;  // agc_window of the stage 3 block's set
  logic [HOLD_LOG_W-1:0] hold_log;
  logic [VGA_W-1:0] vga_last;
  logic lock_last;
  logic level_change;
  logic [HOLD_W-1:0] hold_count;
  logic service_hold;
  logic escape_window;  // the judged window asks for a ramp

  // STAGE 4
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      window_take <= 1'b0;
      window_tag <= 1'b0;
      window_pd <= '0;
      window_closed <= '0;
    end else begin
      window_take <= take;
      window_tag <= sum_tag;
      window_pd <= pd_in;
      window_closed <= closed;
    end
  end

  // LOCK WINDOW
  assign window_log = window_tag ? sets.set1.ctrl.lock_window : sets.set0.ctrl.lock_window;
  assign window_last = COUNT_W'((32'd1 << window_log) - 32'd1);
  assign window_end = window_take && (count >= window_last);

  assign acc_pd_next = acc_pd + ACC_W'(window_pd);
  assign acc_closed_next = acc_closed + (CLOSED_W'(window_closed) << 4);
  assign slips_next = (slip_late || slip_early) && (slips != SLIP_COUNT_MAX) ? slips + 1'b1 : slips;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      count <= '0;
      acc_pd <= '0;
      acc_closed <= '0;
      slips <= '0;
      judge <= 1'b0;
      judge_tag <= 1'b0;
      total_pd <= '0;
      total_closed <= '0;
      total_slips <= '0;
    end else if (window_end) begin
      count <= '0;
      acc_pd <= '0;
      acc_closed <= '0;
      slips <= '0;
      judge <= 1'b1;
      judge_tag <= window_tag;
      total_pd <= acc_pd_next;
      total_closed <= acc_closed_next;
      total_slips <= slips_next;
    end else begin
      if (window_take) begin
        count <= count + 1'b1;
        acc_pd <= acc_pd_next;
        acc_closed <= acc_closed_next;
      end
      slips <= slips_next;
      judge <= 1'b0;
    end
  end

  // WINDOW JUDGEMENT
  assign judge_ctrl = judge_tag ? sets.set1.ctrl : sets.set0.ctrl;
  assign judge_gear = judge_tag ? sets.set1.gear : sets.set0.gear;
  assign magnitude = total_pd[ACC_W-1] ? ACC_W'(-total_pd) : ACC_W'(total_pd);
  assign mean = magnitude >> judge_ctrl.lock_window;
  assign closed_mean = total_closed >> judge_ctrl.lock_window;
  assign freq_change = DRIFT_W'(freq) - DRIFT_W'(freq_start);
  assign drift = freq_change[DRIFT_W-1] ? DRIFT_W'(-freq_change) : DRIFT_W'(freq_change);

  assign no_slip = total_slips == '0;
  assign eye_closed = closed_mean > CLOSED_W'(judge_ctrl.lock_eye_thr);
  assign good = no_slip && !eye_closed
              && (mean <= ACC_W'(judge_ctrl.lock_pd_thr))
              && (drift <= DRIFT_W'(judge_ctrl.lock_f_thr));
  assign bad = (total_slips >= judge_ctrl.lol_slips) || eye_closed
             || (mean > ACC_W'(judge_ctrl.lol_pd_thr))
             || (drift > DRIFT_W'(judge_ctrl.lol_f_thr));
  assign lock_set = judge && !bad && good && (good_run >= judge_ctrl.lock_good);
  assign lock_rise = lock_set && !lock;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      freq_start <= '0;
      good_run <= '0;
      lock <= 1'b0;
    end else if (judge) begin
      freq_start <= freq;
      if (bad) begin
        good_run <= '0;
        lock <= 1'b0;
      end else if (good) begin
        if (lock_set) begin
          lock <= 1'b1;
        end
        if (good_run != GOOD_RUN_MAX) begin
          good_run <= good_run + 1'b1;
        end
      end else begin
        good_run <= '0;
      end
    end
  end

  // LEVEL HOLD
  assign hold_window = sum_tag ? sets.set1.ctrl.agc_window : sets.set0.ctrl.agc_window;
  assign hold_log = HOLD_LOG_W'(hold_window) + HOLD_LOG_W'(CDR_LEVEL_HOLD_SHIFT);
  assign gain_change = vga_code != vga_last;
  assign level_change = gain_change || (lock_last && !lock);

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      vga_last   <= VGA_RESET;
      lock_last  <= 1'b0;
      hold_count <= '0;
    end else begin
      vga_last  <= vga_code;
      lock_last <= lock;
      if (level_change) begin
        hold_count <= HOLD_W'(1) << hold_log;
      end else if (hold_count != '0) begin
        hold_count <= hold_count - 1'b1;
      end
    end
  end

  assign level_hold = hold_count != '0;

  // FALSE-LOCK ESCAPE
  // In service, lock before the judgement, a running level hold or a live train keeps the ramp off
  assign escape_window = judge && no_slip && eye_closed && judge_gear.faid_en
                       && !judge_ctrl.cdr_manual && (judge_ctrl.esc_step != '0);
  assign service_hold = service && (lock || level_hold || train_hold);
  assign escape = escape_window && !service_hold;
  assign escape_tag = judge_tag;

endmodule
