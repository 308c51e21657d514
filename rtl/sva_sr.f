rtl/sva/stg_adapt_chk.sv
rtl/sva/stg_apb_regs_chk.sv
rtl/sva/stg_cdr_chk.sv
rtl/sva/stg_commit_ctrl_chk.sv
rtl/sva/stg_decode_chk.sv
rtl/sva/stg_ffe_chk.sv
rtl/sva/stg_slicer_chk.sv
rtl/sva/stg_trim_chk.sv
rtl/sva/stg_hist_chk.sv
rtl/sva/stg_prbs_chk.sv
rtl/sva/stg_snr_chk.sv
rtl/sva/stg_seq_chk.sv
rtl/sva/stg_apb_regs_cov.sv
rtl/sva/stg_commit_ctrl_cov.sv
rtl/sva/stg_seq_cov.sv
rtl/sva/stg_core_cov.sv
rtl/sva/stg_cdr_cov.sv
rtl/sva/stg_adapt_cov.sv
rtl/sva/stg_hist_cov.sv
rtl/sva/stg_prbs_cov.sv
