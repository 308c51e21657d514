// Cover points of the APB slave: every PSLVERR cause and every interrupt bit set and cleared.
module stg_apb_regs_cov
  import stg_pkg::*;
(
    input logic                     pclk,
    input logic                     presetn,
    input logic                     access,
    input logic                     pwrite,
    input logic                     pslverr,
    input logic                     mapped,
    input logic                     read_only,
    input logic                     ready,
    input logic                     sel_commit,
    input logic                     commit_busy,
    input group_mask_t              commit_write_mask,
    input logic                     commit_write_has_bank,
    input logic                     commit_write_bank,
    input logic                     active_valid,
    input logic                     active_bank,
    input logic                     sel_cmd,
    input logic        [  CMDS-1:0] cmd_write,
    input logic        [  CMDS-1:0] cmd_busy,
    input logic                     sel_hist_addr,
    input logic                     hist_busy,
    input logic        [       1:0] sel_bank,
    input logic        [       1:0] bank_lock,
    input logic                     sel_ctrl,
    input logic                     shadow_lock,
    input logic        [EVENTS-1:0] irq_status,
    input logic        [EVENTS-1:0] irq_clear
);
  default clocking @(posedge pclk);
  endclocking

  default disable iff (!presetn);

  logic write_error;
  logic bank_active;
  logic [EVENTS-1:0] irq_status_q;

  assign write_error = access && pwrite && pslverr;
  assign bank_active = active_valid && (sel_bank[active_bank]);

  always_ff @(posedge pclk) begin
    irq_status_q <= irq_status;
  end

  // PSLVERR CAUSES
  c_pslverr_unmapped_read :
  cover property (access && !pwrite && pslverr && !mapped);
  c_pslverr_unmapped_write :
  cover property (write_error && !mapped);
  c_pslverr_read_only :
  cover property (write_error && mapped && read_only);
  c_pslverr_commit_busy :
  cover property (write_error && sel_commit && commit_busy);
  c_pslverr_commit_not_ready :
  cover property (write_error && sel_commit && !ready);
  c_pslverr_commit_empty_mask :
  cover property (write_error && sel_commit && commit_write_mask == '0);
  c_pslverr_commit_active_bank :
  cover property (write_error && sel_commit && commit_write_has_bank && active_valid &&
                  active_bank == commit_write_bank);
  c_pslverr_cmd_busy :
  cover property (write_error && sel_cmd && |(cmd_write & cmd_busy));
  c_pslverr_cmd_not_ready :
  cover property (write_error && sel_cmd && !ready);
  c_pslverr_hist_busy :
  cover property (write_error && sel_hist_addr && hist_busy);
  c_pslverr_hist_not_ready :
  cover property (write_error && sel_hist_addr && !ready);
  c_pslverr_bank_active :
  cover property (write_error && bank_active);
  c_pslverr_bank_locked :
  cover property (write_error && |(sel_bank & bank_lock));
  c_pslverr_shadow_locked :
  cover property (write_error && sel_ctrl && shadow_lock);

  // INTERRUPT SOURCES
  c_irq_commit_set :
  cover property (!irq_status_q[EV_COMMIT] && irq_status[EV_COMMIT]);
  c_irq_commit_clear :
  cover property (irq_status_q[EV_COMMIT] && !irq_status[EV_COMMIT]);
  c_irq_los_set :
  cover property (!irq_status_q[EV_LOS] && irq_status[EV_LOS]);
  c_irq_los_clear :
  cover property (irq_status_q[EV_LOS] && !irq_status[EV_LOS]);
  c_irq_lol_set :
  cover property (!irq_status_q[EV_LOL] && irq_status[EV_LOL]);
  c_irq_lol_clear :
  cover property (irq_status_q[EV_LOL] && !irq_status[EV_LOL]);
  c_irq_bringup_done_set :
  cover property (!irq_status_q[EV_BRINGUP_DONE] && irq_status[EV_BRINGUP_DONE]);
  c_irq_bringup_done_clear :
  cover property (irq_status_q[EV_BRINGUP_DONE] && !irq_status[EV_BRINGUP_DONE]);
  c_irq_bringup_fail_set :
  cover property (!irq_status_q[EV_BRINGUP_FAIL] && irq_status[EV_BRINGUP_FAIL]);
  c_irq_bringup_fail_clear :
  cover property (irq_status_q[EV_BRINGUP_FAIL] && !irq_status[EV_BRINGUP_FAIL]);
  c_irq_prbs_set :
  cover property (!irq_status_q[EV_PRBS] && irq_status[EV_PRBS]);
  c_irq_prbs_clear :
  cover property (irq_status_q[EV_PRBS] && !irq_status[EV_PRBS]);
  c_irq_hist_full_set :
  cover property (!irq_status_q[EV_HIST_FULL] && irq_status[EV_HIST_FULL]);
  c_irq_hist_full_clear :
  cover property (irq_status_q[EV_HIST_FULL] && !irq_status[EV_HIST_FULL]);
  c_irq_set_wins_clear :
  cover property (|(irq_clear & irq_status_q & irq_status));

endmodule

bind stg_apb_regs stg_apb_regs_cov u_cov (
    .pclk(pclk),
    .presetn(presetn),
    .access(access),
    .pwrite(pwrite),
    .pslverr(pslverr),
    .mapped(mapped),
    .read_only(read_only),
    .ready(ready),
    .sel_commit(sel_commit),
    .commit_busy(commit_busy),
    .commit_write_mask(commit_write_mask),
    .commit_write_has_bank(commit_write_has_bank),
    .commit_write_bank(commit_write_bank),
    .active_valid(active_valid_q),
    .active_bank(active_bank_q),
    .sel_cmd(sel_cmd),
    .cmd_write(cmd_write),
    .cmd_busy(cmd_busy),
    .sel_hist_addr(sel_hist_addr),
    .hist_busy(hist_busy),
    .sel_bank(sel_bank),
    .bank_lock(bank_lock_q),
    .sel_ctrl(sel_ctrl),
    .shadow_lock(shadow_lock_q),
    .irq_status(irq_status),
    .irq_clear(irq_clear)
);
