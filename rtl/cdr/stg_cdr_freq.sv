// Eye state, open-run slip classifier and false-lock escape ramp of the clock recovery.
module stg_cdr_freq
  import stg_pkg::*;
(
    input logic clk_dsp,
    input logic rst_dsp_n,
    input logic take,  // stage 3 block is taken in by the loop
    input logic tag,
    input logic signed [PD_W-1:0] pd_in,
    input logic [EYE_COUNT_W-1:0] closed,
    input logic [EYE_SUM_W-1:0] eye_open,
    input logic [EYE_SUM_W-1:0] eye_closed,
    input logic [7:0] esc_step,
    input logic faid_en,
    input logic manual,
    input logic escape,  // judged window asks for a ramp
    input logic escape_tag,
    input logic service,  // cdr_service of the sequencer
    input logic lock,
    input logic lock_rise,  // lock is 1 after this edge and 0 before it
    input logic gain_change,  // vga_code differs from its value of the previous cycle
    output logic signed [PMAX_SHIFT+8:0] ramp,  // r, in theta fraction units
    output logic ramp_apply,  // the loop filter ignores pd_in of this block
    output logic slip_late,
    output logic slip_early,
    output logic aid_late,  // slips passed to the aid, which faid_en then gates
    output logic aid_early,
    output logic train_hold,  // live train that has stepped F or holds two slips
    output logic eye  // eye state E, 1 open
);

  localparam int unsigned HISTORY = CDR_EYE_BLOCKS - 1;
  localparam int unsigned FILL_W = $clog2(HISTORY + 1);
  localparam int unsigned SIDE_COUNT_W = $clog2(CDR_SIDE_BLOCKS + 1);
  localparam int unsigned SIDE_SUM_W = PD_W + SIDE_COUNT_W;
  localparam int unsigned AGE_W = $clog2(CDR_ESCAPE_DELAY + 1);
  localparam logic [FILL_W-1:0] FILLED = FILL_W'(HISTORY);
  localparam logic [SIDE_COUNT_W-1:0] SIDE_BLOCKS = SIDE_COUNT_W'(CDR_SIDE_BLOCKS);
  localparam logic [AGE_W-1:0] ESCAPE_DELAY = AGE_W'(CDR_ESCAPE_DELAY);
  localparam int unsigned TRAIN_AGE_W = $clog2(CDR_SLIP_TRAIN + 1);
  localparam logic [TRAIN_AGE_W-1:0] TRAIN_SPAN = TRAIN_AGE_W'(CDR_SLIP_TRAIN);

  typedef enum logic [1:0] {
    SIDE_NONE  = 2'd0,
    SIDE_EARLY = 2'd1,
    SIDE_LATE  = 2'd2
  } side_e;

  typedef enum logic [1:0] {
    TRAIN_NONE = 2'd0,
    TRAIN_ONE  = 2'd1,
    TRAIN_MANY = 2'd2
  } train_e;

  typedef logic signed [SIDE_SUM_W-1:0] side_sum_t;

  function automatic side_e side_of(side_sum_t sum);
    if (sum[SIDE_SUM_W-1]) begin
      return SIDE_LATE;
    end else if (sum != '0) begin
      return SIDE_EARLY;
    end
    return SIDE_NONE;
  endfunction

  // Eye sum state
  logic [HISTORY-1:0][EYE_COUNT_W-1:0] history;  // closed counts, newest first
  logic [EYE_SUM_W-1:0] history_sum;
  logic [FILL_W-1:0] fill;  // blocks taken in since reset, saturating
  logic [CDR_EYE_LAG-1:0][PD_W-1:0] pd_delay;  // newest first

  // Run state
  logic pending;  // a closed run waits for the entry side of the open run after it
  side_e exit_side;
  side_e snapshot;  // exit side of the current open run so far
  side_sum_t entry_sum;
  logic [SIDE_COUNT_W-1:0] entry_count;
  logic [CDR_SIDE_BLOCKS-1:0][PD_W-1:0] tail;  // last blocks of the open run

  // Ramp state
  logic ramp_on;
  logic ramp_tag;
  logic [AGE_W-1:0] ramp_age;
  logic [AGE_W-1:0] mask_count;

  // Train state
  train_e train_count;
  logic train_aided;  // a slip of the train has stepped F
  logic train_late;  // side of the last slip of the train
  logic [TRAIN_AGE_W-1:0] train_age;  // cycles since that slip, saturating at TRAIN_SPAN

  logic [EYE_SUM_W-1:0] window;  // W of the stage 3 block
  logic below_open;
  logic signed [PD_W-1:0] pd_classified;
  logic eye_next;
  logic run_starts;
  logic run_continues;
  logic run_ends;
  side_sum_t entry_next;
  logic [SIDE_COUNT_W-1:0] entry_count_next;
  logic [CDR_SIDE_BLOCKS-1:0][PD_W-1:0] tail_next;
  side_sum_t tail_sum;
  side_e snapshot_next;
  logic judge;
  side_e judge_exit;
  side_e judge_entry;
  logic late_slip;
  logic early_slip;
  logic masked;
  logic late;  // unmasked slips classified when the stage 3 block is taken in
  logic early;

  logic train_update;
  logic train_live;
  logic train_continues;
  logic train_due;
  logic aid_gate;
  logic stepped;

  logic ramp_stop_flip;
  logic ramp_stop_open;
  logic ramp_end;
  logic ramp_start;

  // EYE SUM
  assign window = history_sum + EYE_SUM_W'(closed);
  assign below_open = window < eye_open;
  assign pd_classified = pd_delay[CDR_EYE_LAG-1];

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      history <= '0;
      history_sum <= '0;
      fill <= '0;
      pd_delay <= '0;
    end else if (take) begin
      history <= {history[HISTORY-2:0], closed};
      history_sum <= window - EYE_SUM_W'(history[HISTORY-1]);
      if (fill != FILLED) begin
        fill <= fill + 1'b1;
      end
      pd_delay <= {pd_delay[CDR_EYE_LAG-2:0], pd_in};
    end
  end

  // EYE STATE
  always_comb begin
    eye_next = eye;
    if (take && (fill == FILLED)) begin
      if (below_open) begin
        eye_next = 1'b1;
      end else if (window > eye_closed) begin
        eye_next = 1'b0;
      end
    end
  end

  assign run_starts    = take && !eye && eye_next;
  assign run_continues = take && eye && eye_next;
  assign run_ends      = take && eye && !eye_next;

  // ENTRY AND EXIT SIDES
  always_comb begin
    tail_next = tail;
    if (run_starts) begin
      tail_next = {{(CDR_SIDE_BLOCKS - 1) {PD_W'(0)}}, pd_classified};
    end else if (run_continues) begin
      tail_next = {tail[CDR_SIDE_BLOCKS-2:0], pd_classified};
    end
  end

  always_comb begin
    tail_sum = '0;
    for (int i = 0; i < CDR_SIDE_BLOCKS; i++) begin
      tail_sum = tail_sum + SIDE_SUM_W'($signed(tail_next[i]));
    end
  end

  assign snapshot_next = ((run_starts || run_continues) && below_open) ? side_of(
      tail_sum
  ) : snapshot;

  always_comb begin
    entry_next = entry_sum;
    entry_count_next = entry_count;
    if (run_starts) begin
      entry_next = SIDE_SUM_W'(pd_classified);
      entry_count_next = SIDE_COUNT_W'(1);
    end else if (run_continues && (entry_count < SIDE_BLOCKS)) begin
      entry_next = entry_sum + SIDE_SUM_W'(pd_classified);
      entry_count_next = entry_count + 1'b1;
    end
  end

  // CLASSIFICATION
  always_comb begin
    judge = 1'b0;
    judge_exit = exit_side;
    judge_entry = side_of(entry_next);
    if (run_starts) begin
      judge = (exit_side != SIDE_NONE) && (entry_count_next == SIDE_BLOCKS);
    end else if (run_continues) begin
      judge = pending && (entry_count != SIDE_BLOCKS) && (entry_count_next == SIDE_BLOCKS);
    end else if (run_ends) begin
      judge = pending;
      judge_entry = side_of(entry_sum);
    end
  end

  assign late_slip = judge && (judge_exit == SIDE_LATE) && (judge_entry == SIDE_EARLY);
  assign early_slip = judge && (judge_exit == SIDE_EARLY) && (judge_entry == SIDE_LATE);
  assign masked = ramp_on || (mask_count != '0);
  assign late = late_slip && !masked;
  assign early = early_slip && !masked;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      eye <= 1'b0;
      pending <= 1'b0;
      exit_side <= SIDE_NONE;
      snapshot <= SIDE_NONE;
      entry_sum <= '0;
      entry_count <= '0;
      tail <= '0;
      slip_late <= 1'b0;
      slip_early <= 1'b0;
    end else begin
      eye <= eye_next;
      entry_sum <= entry_next;
      entry_count <= entry_count_next;
      tail <= tail_next;
      snapshot <= snapshot_next;
      if (run_starts) begin
        pending <= (exit_side != SIDE_NONE) && !judge;
      end else if (run_continues) begin
        pending <= pending && !judge;
      end else if (run_ends) begin
        pending   <= 1'b0;
        exit_side <= snapshot;
      end
      slip_late  <= late;
      slip_early <= early;
    end
  end

  // SLIP TRAIN
  assign train_update = (late || early) && !manual;
  assign train_live = (train_count != TRAIN_NONE) && (train_age != TRAIN_SPAN);
  assign train_continues = train_live && (train_aided || (late == train_late));
  assign train_due = train_aided || (train_count == TRAIN_MANY);
  assign train_hold = train_live && train_due;

  // AID GATE
  assign aid_gate = !service || (!lock && train_continues && train_due);
  assign aid_late = late && aid_gate;
  assign aid_early = early && aid_gate;
  assign stepped = faid_en && aid_gate;

  // A slip on the edge of a clear wins, and every clear tests the state before the edge
  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      train_count <= TRAIN_NONE;
      train_aided <= 1'b0;
      train_late  <= 1'b0;
      train_age   <= TRAIN_SPAN;
    end else if (train_update) begin
      train_count <= train_continues ? TRAIN_MANY : TRAIN_ONE;
      train_aided <= (train_continues && train_aided) || stepped;
      train_late  <= late;
      train_age   <= TRAIN_AGE_W'(1);
    end else begin
      if (!train_aided && (gain_change || ramp_start)) begin
        train_count <= TRAIN_NONE;
      end
      if (gain_change || lock_rise) begin
        train_aided <= 1'b0;
      end
      if (train_age != TRAIN_SPAN) begin
        train_age <= train_age + 1'b1;
      end
    end
  end

  // ESCAPE RAMP
  assign ramp_stop_flip = ramp_on && ((tag != ramp_tag) || manual || !faid_en);
  assign ramp_stop_open = ramp_on && take && (ramp_age >= ESCAPE_DELAY) && eye_next;
  assign ramp_apply = ramp_on && take && !ramp_stop_flip && !ramp_stop_open;
  assign ramp_end = ramp_stop_flip || ramp_stop_open;
  assign ramp_start = !ramp_on && escape;
  assign ramp = ramp_apply ? (PMAX_SHIFT + 9)'({esc_step, {PMAX_SHIFT{1'b0}}}) : '0;

  always_ff @(posedge clk_dsp) begin
    if (!rst_dsp_n) begin
      ramp_on <= 1'b0;
      ramp_tag <= 1'b0;
      ramp_age <= '0;
      mask_count <= '0;
    end else begin
      if (ramp_end) begin
        ramp_on <= 1'b0;
      end else if (ramp_start) begin
        ramp_on  <= 1'b1;
        ramp_tag <= escape_tag;
        ramp_age <= '0;
      end else if (ramp_apply && (ramp_age != ESCAPE_DELAY)) begin
        ramp_age <= ramp_age + 1'b1;
      end

      if (ramp_end) begin
        mask_count <= ESCAPE_DELAY;
      end else if (mask_count != '0) begin
        mask_count <= mask_count - 1'b1;
      end
    end
  end

endmodule
