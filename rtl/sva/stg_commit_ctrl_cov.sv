// Cover points of the commit sequence: updates around the flip and cancelled commits.
module stg_commit_ctrl_cov
  import stg_pkg::*;
(
    input logic        clk_dsp,
    input logic        rst_dsp_n,
    input logic        flip,
    input group_mask_t mask,
    input logic        owner_seq,
    input logic        upd_apply,
    input logic        upd_valid,
    input logic        upd_tag,
    input logic        work_tag,
    input logic        apb_rst_flag_sync,
    input logic        sw_cancel,
    input logic        sw_abort,
    input logic        sw_waiting,
    input logic        sw_active,
    input logic        drain_end
);
  default clocking @(posedge clk_dsp);
  endclocking

  default disable iff (!rst_dsp_n);

  logic upd_apply_q;
  logic flip_q;
  logic coef_q;  // the commit that flipped last cycle loads COEF

  always_ff @(posedge clk_dsp) begin
    upd_apply_q <= upd_apply;
    flip_q      <= flip;
    coef_q      <= mask[GRP_COEF];
  end

  // UPDATE AGAINST FLIP
  // With COEF in the mask the committed value replaces the update, without it the update is
  // carried into the new set
  c_upd_before_flip_coef :
  cover property (flip && upd_apply_q && mask[GRP_COEF]);
  c_upd_before_flip_carry :
  cover property (flip && upd_apply_q && !mask[GRP_COEF]);
  c_upd_on_flip_coef :
  cover property (flip && upd_valid && upd_tag == work_tag && mask[GRP_COEF]);
  c_upd_on_flip_carry :
  cover property (flip && upd_valid && upd_tag == work_tag && !mask[GRP_COEF]);
  c_upd_after_flip_coef :
  cover property (flip_q && upd_valid && upd_tag != work_tag && coef_q);
  c_upd_after_flip_carry :
  cover property (flip_q && upd_valid && upd_tag != work_tag && !coef_q);

  // ENDS OF SOFTWARE COMMITS
  c_commit_cancel_apb_reset :
  cover property (sw_cancel && apb_rst_flag_sync);
  c_commit_abort_waiting :
  cover property (sw_abort && sw_waiting);
  c_commit_abort_ungranted :
  cover property (sw_abort && !sw_waiting);
  c_commit_drain_apb_reset :
  cover property (sw_active && apb_rst_flag_sync && drain_end);

endmodule

bind stg_commit_ctrl stg_commit_ctrl_cov u_cov (
    .clk_dsp(clk_dsp),
    .rst_dsp_n(rst_dsp_n),
    .flip(flip_now),
    .mask(mask_q),
    .owner_seq(owner_seq_q),
    .upd_apply(upd_apply),
    .upd_valid(upd.valid),
    .upd_tag(upd.tag),
    .work_tag(work_tag_q),
    .apb_rst_flag_sync(apb_rst_flag_sync),
    .sw_cancel(sw_cancel),
    .sw_abort(sw_abort),
    .sw_waiting(sw_waiting),
    .sw_active(sw_active),
    .drain_end(drain_end)
);
