[tasks]
lr
sr

[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
lr: read_slang stg_pkg.sv stg_blk_if.sv stg_dec_if.sv stg_set_if.sv stg_decode.sv stg_decode_flat.sv decode_fv.sv --top decode_fv -G SHORT_REACH=0
sr: read_slang stg_pkg.sv stg_blk_if.sv stg_dec_if.sv stg_set_if.sv stg_decode.sv stg_decode_flat.sv decode_fv.sv --top decode_fv -G SHORT_REACH=1
prep -top decode_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/if/stg_blk_if.sv
rtl/if/stg_dec_if.sv
rtl/if/stg_set_if.sv
rtl/decode/stg_decode.sv
dv/formal/stg_decode_flat.sv
dv/formal/decode_fv.sv
