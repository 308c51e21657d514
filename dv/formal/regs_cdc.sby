[tasks]
safety
forgotten
fresh
stale_start
stale_snapshot
stale_hist
stale_commit
answers
answers_bmc
progress
cover
cover_long

[options]
# The safety properties run as two tasks, because abc pdr decided them apart in about 20 s
# each and together not within 20 minutes on a loaded machine.
safety: mode prove
forgotten: mode prove
fresh: mode prove
# No stale acknowledge runs apart from the other answer properties and one task a port,
# because abc pdr decided the START port alone in about a minute, all four ports together
# once in 5 minutes and once not in 10, and the whole set of answers not in 20.
stale_start: mode prove
stale_snapshot: mode prove
stale_hist: mode prove
stale_commit: mode prove
stale_start: timeout 300
stale_snapshot: timeout 300
stale_hist: timeout 300
stale_commit: timeout 300
answers: mode prove
answers: timeout 180
# answers_bmc is no proof. It is the bounded run that reached the stale acknowledge of HS-17
# (design review, Findings of the regs_cdc proofs) in 37 steps on the single raise.
answers_bmc: mode bmc
answers_bmc: depth 40
progress: mode prove
progress: timeout 180
cover: mode cover
cover: depth 44
cover_long: mode cover
cover_long: depth 76
multiclock on

[engines]
safety: abc pdr
forgotten: abc pdr
fresh: abc pdr
stale_start: abc pdr
stale_snapshot: abc pdr
stale_hist: abc pdr
stale_commit: abc pdr
answers: abc pdr
answers_bmc: abc bmc3
progress: abc pdr
cover: smtbmc yices
cover_long: smtbmc yices

[script]
read_slang stg_pkg.sv stg_cdc_if.sv stg_set_if.sv stg_seq_if.sv stg_upd_if.sv stg_sync_2ff_fv.sv stg_hs_send.sv stg_hs_recv.sv stg_event_cdc_src.sv stg_event_cdc_dst.sv stg_apb_bank.sv stg_apb_shadow.sv stg_apb_regs.sv stg_dsp_cmd.sv stg_commit_ctrl.sv stg_regs_cdc_flat.sv --top stg_regs_cdc_flat
safety: read_verilog -formal -sv -DSAFETY regs_cdc_fv.sv
forgotten: read_verilog -formal -sv -DFORGOTTEN regs_cdc_fv.sv
fresh: read_verilog -formal -sv -DFRESH regs_cdc_fv.sv
stale_start: read_verilog -formal -sv -DSTALE_ACK=0 regs_cdc_fv.sv
stale_snapshot: read_verilog -formal -sv -DSTALE_ACK=1 regs_cdc_fv.sv
stale_hist: read_verilog -formal -sv -DSTALE_ACK=2 regs_cdc_fv.sv
stale_commit: read_verilog -formal -sv -DSTALE_ACK=3 regs_cdc_fv.sv
answers: read_verilog -formal -sv -DANSWERS regs_cdc_fv.sv
answers_bmc: read_verilog -formal -sv -DANSWERS -DSTALE_ACK=4 regs_cdc_fv.sv
progress: read_verilog -formal -sv -DPROGRESS regs_cdc_fv.sv
cover: read_verilog -formal -sv -DCOVER regs_cdc_fv.sv
cover_long: read_verilog -formal -sv -DCOVER_LONG regs_cdc_fv.sv
prep -top regs_cdc_fv
flatten
# The DSP-side sets are free on every step. Only the epoch length of the working set reaches
# the handshakes, so the flip may come on any edge, which covers every epoch setting.
cutpoint w:u_dut.u_ctrl.set_q

[files]
rtl/pkg/stg_pkg.sv
rtl/if/stg_cdc_if.sv
rtl/if/stg_set_if.sv
rtl/if/stg_seq_if.sv
rtl/if/stg_upd_if.sv
dv/formal/stg_sync_2ff_fv.sv
rtl/common/stg_hs_send.sv
rtl/common/stg_hs_recv.sv
rtl/common/stg_event_cdc_src.sv
rtl/common/stg_event_cdc_dst.sv
rtl/regs/stg_apb_bank.sv
rtl/regs/stg_apb_shadow.sv
rtl/regs/stg_apb_regs.sv
rtl/regs/stg_dsp_cmd.sv
rtl/regs/stg_commit_ctrl.sv
dv/formal/stg_regs_cdc_flat.sv
dv/formal/regs_cdc_fv.sv
