[tasks]
lr16
lr32
sr16

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
lr16: read_slang stg_pkg.sv stg_blk_if.sv stg_set_if.sv stg_ffe_window.sv stg_ffe_window_flat.sv ffe_fv.sv --top ffe_fv -G SHORT_REACH=0 -G LANES=16
lr32: read_slang stg_pkg.sv stg_blk_if.sv stg_set_if.sv stg_ffe_window.sv stg_ffe_window_flat.sv ffe_fv.sv --top ffe_fv -G SHORT_REACH=0 -G LANES=32
sr16: read_slang stg_pkg.sv stg_blk_if.sv stg_set_if.sv stg_ffe_window.sv stg_ffe_window_flat.sv ffe_fv.sv --top ffe_fv -G SHORT_REACH=1 -G LANES=16
prep -top ffe_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/if/stg_blk_if.sv
rtl/if/stg_set_if.sv
rtl/ffe/stg_ffe_window.sv
dv/formal/stg_ffe_window_flat.sv
dv/formal/ffe_fv.sv
