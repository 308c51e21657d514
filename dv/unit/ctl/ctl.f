-Idv/unit/ctl
rtl/pkg/stg_pkg.sv
rtl/if/stg_cdc_if.sv
rtl/if/stg_seq_if.sv
rtl/if/stg_set_if.sv
rtl/if/stg_upd_if.sv
rtl/common/stg_event_cdc_dst.sv
rtl/common/stg_event_cdc_src.sv
rtl/common/stg_hs_recv.sv
rtl/common/stg_hs_send.sv
rtl/common/stg_sync_2ff.sv
rtl/regs/stg_apb_bank.sv
rtl/regs/stg_apb_regs.sv
rtl/regs/stg_apb_shadow.sv
rtl/regs/stg_commit_ctrl.sv
rtl/regs/stg_dsp_cmd.sv
rtl/sva/stg_apb_regs_chk.sv
rtl/sva/stg_commit_ctrl_chk.sv
rtl/sva/stg_apb_regs_cov.sv
rtl/sva/stg_commit_ctrl_cov.sv
dv/tb/stg_apb_if.sv
dv/tb/stg_reg_words_pkg.sv
dv/unit/ctl/stg_ctl_tb_pkg.sv
dv/unit/ctl/stg_ctl_cdc_chk.sv
dv/unit/ctl/stg_ctl_fresh_chk.sv
dv/unit/ctl/stg_ctl_tb.sv
