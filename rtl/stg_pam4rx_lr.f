rtl/pkg/stg_pkg.sv
rtl/cdr/stg_cdr.sv
rtl/cdr/stg_cdr_freq.sv
rtl/cdr/stg_cdr_lock.sv
rtl/cdr/stg_cdr_loop.sv
rtl/cdr/stg_cdr_pd.sv
rtl/common/stg_event_cdc_dst.sv
rtl/common/stg_event_cdc_src.sv
rtl/common/stg_hs_recv.sv
rtl/common/stg_hs_send.sv
rtl/common/stg_ram_1r1w.sv
rtl/common/stg_sync_2ff.sv
rtl/ffe/stg_ffe.sv
rtl/ffe/stg_ffe_lane.sv
rtl/ffe/stg_ffe_window.sv
rtl/if/stg_blk_if.sv
rtl/if/stg_cdc_if.sv
rtl/if/stg_dec_if.sv
rtl/if/stg_seq_if.sv
rtl/if/stg_set_if.sv
rtl/if/stg_upd_if.sv
rtl/regs/stg_apb_bank.sv
rtl/regs/stg_apb_regs.sv
rtl/regs/stg_apb_shadow.sv
rtl/regs/stg_commit_ctrl.sv
rtl/regs/stg_dsp_cmd.sv
rtl/slicer/stg_slicer.sv
rtl/slicer/stg_slicer_lane.sv
rtl/slicer/stg_slicer_prefix.sv
rtl/slicer/stg_slicer_refs.sv
rtl/trim/stg_trim.sv
rtl/trim/stg_trim_lanes.sv
rtl/trim/stg_trim_track.sv
rtl/trim/stg_trim_agc.sv
rtl/trim/stg_trim_agc_gate.sv
rtl/trim/stg_trim_offset.sv
rtl/trim/stg_trim_rotate.sv
rtl/mlse/stg_mlse_pkg.sv
rtl/mlse/stg_mlse.sv
rtl/mlse/stg_mlse_argmin4.sv
rtl/mlse/stg_mlse_backward.sv
rtl/mlse/stg_mlse_branch.sv
rtl/mlse/stg_mlse_decide.sv
rtl/mlse/stg_mlse_forward.sv
rtl/mlse/stg_mlse_front.sv
rtl/mlse/stg_mlse_line.sv
rtl/mlse/stg_mlse_matvec.sv
rtl/mlse/stg_mlse_metrics.sv
rtl/mlse/stg_mlse_min4.sv
rtl/mlse/stg_mlse_minplus.sv
rtl/mlse/stg_mlse_path.sv
rtl/mlse/stg_mlse_rank.sv
rtl/mlse/stg_mlse_survivor.sv
rtl/mlse/stg_mlse_tree.sv
rtl/mlse/stg_mlse_vecmat.sv
rtl/adapt/stg_adapt.sv
rtl/adapt/stg_adapt_corr.sv
rtl/adapt/stg_adapt_window.sv
rtl/decode/stg_decode.sv
rtl/mon/stg_snr.sv
rtl/mon/stg_hist.sv
rtl/mon/stg_prbs.sv
rtl/mon/stg_monitor.sv
rtl/seq/stg_seq.sv
rtl/top/stg_core_glue.sv
rtl/top/stg_pam4rx_core.sv
rtl/top/stg_pam4rx_lr.sv
