rtl/sva/stg_apb_regs_chk.sv
rtl/sva/stg_cdr_chk.sv
rtl/sva/stg_commit_ctrl_chk.sv
rtl/sva/stg_decode_chk.sv
rtl/sva/stg_ffe_chk.sv
rtl/sva/stg_mlse_chk.sv
rtl/sva/stg_slicer_chk.sv
rtl/sva/stg_trim_chk.sv
rtl/sva/stg_hist_chk.sv
rtl/sva/stg_prbs_chk.sv
rtl/sva/stg_snr_chk.sv
