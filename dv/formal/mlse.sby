[tasks]
control
data

[options]
mode prove
control: depth 4
data: depth 16

[engines]
# The data induction tries only the step of 14 frames (-t 0:13:16), the reset-free history
# that the output needs. Every shorter step has a counterexample, and each took bitwuzla
# one to several minutes to find.
control: smtbmc bitwuzla
data: smtbmc --basecase yices
data: smtbmc --induction bitwuzla -- -t 0:13:16

[script]
control: read_slang stg_pkg.sv stg_blk_if.sv stg_set_if.sv stg_mlse_pkg.sv stg_mlse_argmin4.sv stg_mlse_backward.sv stg_mlse_branch.sv stg_mlse_decide.sv stg_mlse_forward.sv stg_mlse_front.sv stg_mlse_line.sv stg_mlse_matvec.sv stg_mlse_metrics.sv stg_mlse_min4.sv stg_mlse_minplus.sv stg_mlse_path.sv stg_mlse_rank.sv stg_mlse_survivor.sv stg_mlse_tree.sv stg_mlse_vecmat.sv stg_mlse.sv stg_mlse_flat.sv mlse_fv.sv --top mlse_fv
data: read_slang stg_pkg.sv stg_blk_if.sv stg_set_if.sv stg_mlse_pkg.sv stg_mlse_argmin4.sv stg_mlse_backward.sv stg_mlse_branch.sv stg_mlse_decide.sv stg_mlse_forward.sv stg_mlse_front.sv stg_mlse_line.sv stg_mlse_matvec.sv stg_mlse_metrics.sv stg_mlse_min4.sv stg_mlse_minplus.sv stg_mlse_path.sv stg_mlse_rank.sv stg_mlse_survivor.sv stg_mlse_tree.sv stg_mlse_vecmat.sv stg_mlse.sv stg_mlse_flat.sv mlse_fv.sv --top mlse_fv -G CHECK_DATA=1
prep -top mlse_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/if/stg_blk_if.sv
rtl/if/stg_set_if.sv
rtl/mlse/stg_mlse_pkg.sv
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
rtl/mlse/stg_mlse.sv
dv/formal/stg_mlse_flat.sv
dv/formal/noiseless_fv.svh
dv/formal/mlse_fv.sv
