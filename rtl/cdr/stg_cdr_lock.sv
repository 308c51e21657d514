// Cycle slip detector and windowed lock detector of the clock recovery.
module stg_cdr_lock
  import stg_pkg::*;
(
    input logic clk_dsp,
    input logic rst_dsp_n,
    stg_set_if.stage sets,
    input logic sum_valid,
    input logic sum_tag,
    input logic signed [PD_W-1:0] pd_sum,
    input logic signed [FREQ_W-1:0] freq,
    output logic late,  // stage 3 input, for the frequency aid
    output logic early,
    output logic slip_late,
    output logic slip_early,
    output logic lock
);

  localparam int unsigned WINDOW_LOG_W = 4;
  localparam int unsigned COUNT_W = (1 << WINDOW_LOG_W) - 1;  // longest window 2^15 cycles
  localparam int unsigned ACC_W = PD_W + COUNT_W;
  localparam int unsigned SLIP_COUNT_W = 8;
  localparam int unsigned DRIFT_W = FREQ_W + 1;
  localparam int unsigned GOOD_RUN_W = 2;
  localparam logic [SLIP_COUNT_W-1:0] SLIP_COUNT_MAX = '1;
  localparam logic [GOOD_RUN_W-1:0] GOOD_RUN_MAX = '1;

  logic signed [PD_W:0] slip_high;
  logic signed [PD_W:0] slip_low;
  logic signed [PD_W-1:0] previous_pd;  // last valid pd_in
  logic previous_high;
  logic previous_low;

  // Stage 3 registers
  logic signed [PD_W-1:0] window_pd;
  logic window_tag;

  logic [WINDOW_LOG_W-1:0] window_log;
  logic [COUNT_W-1:0] window_last;
  logic [COUNT_W-1:0] count;
  logic window_end;
  logic signed [ACC_W-1:0] acc_pd;
  logic signed [ACC_W-1:0] acc_pd_next;
  logic [SLIP_COUNT_W-1:0] slips;
  logic [SLIP_COUNT_W-1:0] slips_next;

  // Totals are judged one cycle after the window ends, against the f it left behind.
  logic judge;
  logic judge_tag;
  logic signed [ACC_W-1:0] total_pd;
  logic [SLIP_COUNT_W-1:0] total_slips;

  logic [WINDOW_LOG_W-1:0] judge_log;
  logic [1:0] lock_good;
  logic [15:0] lock_pd_thr;
  logic [15:0] lock_f_thr;
  logic [7:0] lol_slips;
  logic [15:0] lol_pd_thr;
  logic [15:0] lol_f_thr;
  logic [ACC_W-1:0] magnitude;
  logic [ACC_W-1:0] mean;
  logic signed [DRIFT_W-1:0] freq_change;
  logic [DRIFT_W-1:0] drift;
  logic signed [FREQ_W-1:0] freq_start;
  logic good;
  logic bad;
  logic [GOOD_RUN_W-1:0] good_run;  // consecutive good windows before this one

  // SLIP DETECTOR
  assign slip_high = (PD_W + 1)'(sum_tag ? sets.set1.ctrl.slip_thr : sets.set0.ctrl.slip_thr);
  assign slip_low = -slip_high;

  assign previous_high = (PD_W + 1)'(previous_pd) > slip_high;
  assign previous_low = (PD_W + 1)'(previous_pd) < slip_low;
  assign late = sum_valid && previous_low && ((PD_W + 1)'(pd_sum) > slip_high);
  assign early = sum_valid && previous_high && ((PD_W + 1)'(pd_sum) < slip_low);

  // STAGE 3
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      previous_pd <= '0;
      window_pd   <= '0;
      window_tag  <= 1'b0;
      slip_late   <= 1'b0;
      slip_early  <= 1'b0;
    end else begin
      if (sum_valid) begin
        previous_pd <= pd_sum;
      end
      window_pd  <= pd_sum;
      window_tag <= sum_tag;
      slip_late  <= late;
      slip_early <= early;
    end
  end

  // LOCK WINDOW
  assign window_log = window_tag ? sets.set1.ctrl.lock_window : sets.set0.ctrl.lock_window;
  assign window_last = COUNT_W'((32'd1 << window_log) - 32'd1);
  assign window_end = count >= window_last;

  assign acc_pd_next = acc_pd + ACC_W'(window_pd);
  assign slips_next = (slip_late || slip_early) && (slips != SLIP_COUNT_MAX) ? slips + 1'b1 : slips;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      count <= '0;
      acc_pd <= '0;
      slips <= '0;
      judge <= 1'b0;
      judge_tag <= 1'b0;
      total_pd <= '0;
      total_slips <= '0;
    end else if (window_end) begin
      count <= '0;
      acc_pd <= '0;
      slips <= '0;
      judge <= 1'b1;
      judge_tag <= window_tag;
      total_pd <= acc_pd_next;
      total_slips <= slips_next;
    end else begin
      count  <= count + 1'b1;
      acc_pd <= acc_pd_next;
      slips  <= slips_next;
      judge  <= 1'b0;
    end
  end

  // WINDOW JUDGEMENT
  assign judge_log = judge_tag ? sets.set1.ctrl.lock_window : sets.set0.ctrl.lock_window;
  assign lock_good = judge_tag ? sets.set1.ctrl.lock_good : sets.set0.ctrl.lock_good;
  assign lock_pd_thr = judge_tag ? sets.set1.ctrl.lock_pd_thr : sets.set0.ctrl.lock_pd_thr;
  assign lock_f_thr = judge_tag ? sets.set1.ctrl.lock_f_thr : sets.set0.ctrl.lock_f_thr;
  assign lol_slips = judge_tag ? sets.set1.ctrl.lol_slips : sets.set0.ctrl.lol_slips;
  assign lol_pd_thr = judge_tag ? sets.set1.ctrl.lol_pd_thr : sets.set0.ctrl.lol_pd_thr;
  assign lol_f_thr = judge_tag ? sets.set1.ctrl.lol_f_thr : sets.set0.ctrl.lol_f_thr;
  assign magnitude = total_pd[ACC_W-1] ? ACC_W'(-total_pd) : ACC_W'(total_pd);
  assign mean = magnitude >> judge_log;
  assign freq_change = DRIFT_W'(freq) - DRIFT_W'(freq_start);
  assign drift = freq_change[DRIFT_W-1] ? DRIFT_W'(-freq_change) : DRIFT_W'(freq_change);

  assign good = (total_slips == '0)
              && (mean <= ACC_W'(lock_pd_thr))
              && (drift <= DRIFT_W'(lock_f_thr));
  assign bad = (total_slips >= lol_slips)
             || (mean > ACC_W'(lol_pd_thr))
             || (drift > DRIFT_W'(lol_f_thr));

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
        if (good_run >= lock_good) begin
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

endmodule
