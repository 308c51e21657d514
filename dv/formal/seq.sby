[tasks]
lr
sr

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
lr: read_slang stg_pkg.sv stg_cdc_if.sv stg_set_if.sv stg_seq_if.sv stg_upd_if.sv stg_sync_2ff.sv stg_hs_recv.sv stg_event_cdc_src.sv stg_dsp_cmd.sv stg_commit_ctrl.sv stg_seq.sv seq_fv.sv --top seq_fv -G SHORT_REACH=0
sr: read_slang stg_pkg.sv stg_cdc_if.sv stg_set_if.sv stg_seq_if.sv stg_upd_if.sv stg_sync_2ff.sv stg_hs_recv.sv stg_event_cdc_src.sv stg_dsp_cmd.sv stg_commit_ctrl.sv stg_seq.sv seq_fv.sv --top seq_fv -G SHORT_REACH=1
prep -top seq_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/if/stg_cdc_if.sv
rtl/if/stg_set_if.sv
rtl/if/stg_seq_if.sv
rtl/if/stg_upd_if.sv
rtl/common/stg_sync_2ff.sv
rtl/common/stg_hs_recv.sv
rtl/common/stg_event_cdc_src.sv
rtl/regs/stg_dsp_cmd.sv
rtl/regs/stg_commit_ctrl.sv
rtl/seq/stg_seq.sv
dv/formal/seq_fv.sv
