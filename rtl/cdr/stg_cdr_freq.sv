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
    output logic late,  // unmasked slips classified when the stage 3 block is taken in
    output logic early,
    output logic signed [PMAX_SHIFT+8:0] ramp,  // r, in theta fraction units
    output logic ramp_apply,  // the loop filter ignores pd_in of this block
    output logic slip_late,
    output logic slip_early,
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

  typedef enum logic [1:0] {
    SIDE_NONE  = 2'd0,
    SIDE_EARLY = 2'd1,
    SIDE_LATE  = 2'd2
  } side_e;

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

  logic ramp_stop_flip;
  logic ramp_stop_open;
  logic ramp_end;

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

  // ESCAPE RAMP
  assign ramp_stop_flip = ramp_on && ((tag != ramp_tag) || manual || !faid_en);
  assign ramp_stop_open = ramp_on && take && (ramp_age >= ESCAPE_DELAY) && eye_next;
  assign ramp_apply = ramp_on && take && !ramp_stop_flip && !ramp_stop_open;
  assign ramp_end = ramp_stop_flip || ramp_stop_open;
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
      end else if (!ramp_on && escape) begin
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
