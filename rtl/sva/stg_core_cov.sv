// Cover points of the whole core: commits against the sequencer, a stopped pclk and lone resets.
module stg_core_cov
  import stg_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_LR
) (
    input logic                    clk_dsp,
    input logic                    rst_dsp_n,
    input logic                    pclk,
    input logic                    presetn,
    input logic                    psel,
    input logic                    penable,
    input logic                    adc_valid,
    input logic                    rx_valid,
    input seq_state_e              seq_state,
    input logic        [VGA_W-1:0] vga_code,
    input logic                    flip,
    input group_mask_t             commit_mask,  // mask of the running commit
    input logic                    owner_seq,    // the running commit is the sequencer's
    input set_t                    work_set,
    input set_t                    free_set,
    input logic                    sw_request,
    input logic                    sw_active,
    input logic                    sw_grant,
    input logic                    sw_abort,
    input logic                    sw_done,
    input logic                    seq_start,
    input logic                    seq_done
);
  localparam int unsigned PCLK_QUIET = 8;  // DSP cycles without a pclk edge

  // PREVIOUS CYCLE
  // Sampled without reset, so that the edge of a reset itself can be seen
  logic                   rst_dsp_q;
  logic                   rx_valid_q;
  seq_state_e             seq_state_q;
  logic                   presetn_q;
  logic                   rst_dsp_at_pclk_q;
  logic                   pclk_q;
  logic       [      3:0] pclk_quiet_q;
  logic                   pclk_stopped;
  logic       [VGA_W-1:0] vga_code_q;

  always_ff @(posedge clk_dsp) begin
    rst_dsp_q   <= rst_dsp_n;
    rx_valid_q  <= rx_valid;
    seq_state_q <= seq_state;
    vga_code_q  <= vga_code;
    pclk_q      <= pclk;
    if (pclk != pclk_q) begin
      pclk_quiet_q <= '0;
    end else if (pclk_quiet_q != '1) begin
      pclk_quiet_q <= pclk_quiet_q + 1'b1;
    end
  end

  always_ff @(posedge pclk) begin
    presetn_q         <= presetn;
    rst_dsp_at_pclk_q <= rst_dsp_n;
  end

  assign pclk_stopped = pclk_quiet_q >= 4'(PCLK_QUIET);

  // COMMIT KINDS
  logic sw_flip;
  logic seq_flip;
  logic kind_coef;
  logic kind_shape;
  logic kind_mlse_on;
  logic kind_mlse_off;
  logic kind_gear;
  logic kind_manual;
  logic kind_loop;

  assign sw_flip = flip && !owner_seq;
  assign seq_flip = flip && owner_seq;
  assign kind_coef = commit_mask[GRP_COEF];
  assign kind_shape = commit_mask[GRP_SHAPE] && (free_set.shape.ntaps != work_set.shape.ntaps);
  assign kind_mlse_on = commit_mask[GRP_MLSE] && free_set.mlse.enable && !work_set.mlse.enable;
  assign kind_mlse_off = commit_mask[GRP_MLSE] && !free_set.mlse.enable && work_set.mlse.enable;
  assign kind_gear = commit_mask[GRP_GEAR] && (free_set.gear != work_set.gear);
  assign kind_manual = commit_mask[GRP_CTRL] && free_set.ctrl.cdr_manual &&
      !work_set.ctrl.cdr_manual;
  assign kind_loop = commit_mask[GRP_CTRL] && !free_set.ctrl.cdr_manual && work_set.ctrl.cdr_manual;

  // SOFTWARE COMMITS IN THE GRANT STATES
  c_commit_coef_in_idle :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_coef && seq_state == SEQ_IDLE);
  c_commit_coef_in_track :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_coef && seq_state == SEQ_TRACK);
  c_commit_coef_in_fail :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_coef && seq_state == SEQ_FAIL);
  c_commit_shape_in_idle :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_shape && seq_state == SEQ_IDLE);
  c_commit_shape_in_track :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_shape && seq_state == SEQ_TRACK);
  c_commit_shape_in_fail :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_shape && seq_state == SEQ_FAIL);
  c_commit_gear_in_idle :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_gear && seq_state == SEQ_IDLE);
  c_commit_gear_in_track :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_gear && seq_state == SEQ_TRACK);
  c_commit_gear_in_fail :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_gear && seq_state == SEQ_FAIL);
  c_commit_manual_in_idle :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_manual && seq_state == SEQ_IDLE);
  c_commit_manual_in_track :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_manual && seq_state == SEQ_TRACK);
  c_commit_manual_in_fail :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_manual && seq_state == SEQ_FAIL);
  c_commit_loop_in_idle :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_loop && seq_state == SEQ_IDLE);
  c_commit_loop_in_track :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_loop && seq_state == SEQ_TRACK);
  c_commit_loop_in_fail :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_flip && kind_loop && seq_state == SEQ_FAIL);

  // SEQUENCER COMMITS
  c_commit_seq_gear_in_acquire :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      seq_flip && commit_mask[GRP_GEAR] && seq_state == SEQ_ACQUIRE);
  c_commit_seq_gear_in_reacquire :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      seq_flip && commit_mask[GRP_GEAR] && seq_state == SEQ_REACQUIRE);
  c_commit_seq_gear_in_track :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      seq_flip && commit_mask[GRP_GEAR] && seq_state == SEQ_TRACK);
  c_commit_seq_and_sw_same_cycle :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n) seq_start && sw_request);

  // SOFTWARE COMMITS WAITING IN BRING-UP
  c_commit_waits_in_wait_signal :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_request && !sw_active && seq_state == SEQ_WAIT_SIGNAL);
  c_commit_waits_in_agc :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_request && !sw_active && seq_state == SEQ_AGC);
  c_commit_waits_in_acquire :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_request && !sw_active && seq_state == SEQ_ACQUIRE);
  c_commit_waits_in_ffe :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_request && !sw_active && seq_state == SEQ_FFE);
  c_commit_waits_in_reacquire :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_request && !sw_active && seq_state == SEQ_REACQUIRE);
  c_commit_waits_in_track_commit :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      sw_request && !sw_active && !sw_grant && seq_state == SEQ_TRACK);

  // SOFTWARE COMMITS ABORTED BY THE SEQUENCER
  c_commit_abort_leaving_idle :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n) sw_abort && seq_state_q == SEQ_IDLE);
  c_commit_abort_leaving_track :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n) sw_abort && seq_state_q == SEQ_TRACK);
  c_commit_abort_leaving_fail :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n) sw_abort && seq_state_q == SEQ_FAIL);

  // AGC STEPS IN SERVICE
  c_agc_step_in_reacquire :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
      seq_state == SEQ_REACQUIRE && seq_state_q == SEQ_REACQUIRE && vga_code != vga_code_q);

  // MLSE ENABLE
  if (VARIANT == VARIANT_LR) begin : g_lr
    c_commit_mlse_on_in_idle :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        sw_flip && kind_mlse_on && seq_state == SEQ_IDLE);
    c_commit_mlse_on_in_track :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        sw_flip && kind_mlse_on && seq_state == SEQ_TRACK);
    c_commit_mlse_on_in_fail :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        sw_flip && kind_mlse_on && seq_state == SEQ_FAIL);
    c_commit_mlse_off_in_idle :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        sw_flip && kind_mlse_off && seq_state == SEQ_IDLE);
    c_commit_mlse_off_in_track :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        sw_flip && kind_mlse_off && seq_state == SEQ_TRACK);
    c_commit_mlse_off_in_fail :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        sw_flip && kind_mlse_off && seq_state == SEQ_FAIL);
    c_commit_seq_mlse_on :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        seq_flip && kind_mlse_on && seq_state == SEQ_MLSE);
    c_commit_waits_in_mlse :
    cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n)
        sw_request && !sw_active && seq_state == SEQ_MLSE);
  end

  // STOPPED PCLK
  c_commit_flip_pclk_stopped :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n) sw_flip && pclk_stopped);
  c_commit_done_pclk_stopped :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n) sw_done && pclk_stopped);
  c_commit_seq_done_pclk_stopped :
  cover property (@(posedge clk_dsp) disable iff (!rst_dsp_n) seq_done && pclk_stopped);

  // LONE RESETS IN TRAFFIC
  // A reset falls while the other domain runs and blocks flow, and the first cycle after its
  // release carries a block (DSP) or the setup phase of an access
  c_reset_dsp_alone :
  cover property (@(posedge clk_dsp) rst_dsp_q && !rst_dsp_n && presetn && rx_valid_q);
  c_reset_dsp_first_block :
  cover property (@(posedge clk_dsp) !rst_dsp_q && rst_dsp_n && adc_valid);
  c_reset_dsp_first_access :
  cover property (@(posedge pclk) presetn && !rst_dsp_at_pclk_q && rst_dsp_n && psel && !penable);
  c_reset_apb_alone :
  cover property (@(posedge pclk) presetn_q && !presetn && rst_dsp_n && rx_valid);
  c_reset_apb_first_access :
  cover property (@(posedge pclk) !presetn_q && presetn && psel && !penable);

endmodule

bind stg_pam4rx_core stg_core_cov #(
    .VARIANT(VARIANT)
) u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .pclk(pclk),
    .presetn(presetn),
    .psel(psel),
    .penable(penable),
    .adc_valid(adc_valid),
    .rx_valid(rx_valid),
    .seq_state(seq_state),
    .vga_code(vga_code),
    .flip(flip),
    .commit_mask(u_commit.mask_q),
    .owner_seq(u_commit.owner_seq_q),
    .work_set(u_commit.work_set),
    .free_set(u_commit.free_set),
    .sw_request(u_commit.sw_request),
    .sw_active(u_commit.sw_active),
    .sw_grant(seq.sw_grant),
    .sw_abort(u_commit.sw_abort),
    .sw_done(u_commit.drain_end && !u_commit.owner_seq_q),
    .seq_start(u_commit.seq_start),
    .seq_done(seq.seq_done)
);
