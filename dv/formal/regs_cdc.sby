[options]
mode bmc
depth 60
multiclock on

[engines]
smtbmc yices

[script]
read_slang stg_pkg.sv stg_cdc_if.sv stg_set_if.sv stg_seq_if.sv stg_upd_if.sv stg_sync_2ff.sv stg_hs_send.sv stg_hs_recv.sv stg_event_cdc_src.sv stg_event_cdc_dst.sv stg_apb_bank.sv stg_apb_shadow.sv stg_apb_regs.sv stg_dsp_cmd.sv stg_commit_ctrl.sv regs_cdc_fv.sv --top regs_cdc_fv
prep -top regs_cdc_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/if/stg_cdc_if.sv
rtl/if/stg_set_if.sv
rtl/if/stg_seq_if.sv
rtl/if/stg_upd_if.sv
rtl/common/stg_sync_2ff.sv
rtl/common/stg_hs_send.sv
rtl/common/stg_hs_recv.sv
rtl/common/stg_event_cdc_src.sv
rtl/common/stg_event_cdc_dst.sv
rtl/regs/stg_apb_bank.sv
rtl/regs/stg_apb_shadow.sv
rtl/regs/stg_apb_regs.sv
rtl/regs/stg_dsp_cmd.sv
rtl/regs/stg_commit_ctrl.sv
dv/formal/regs_cdc_fv.sv
