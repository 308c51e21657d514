[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang stg_pkg.sv stg_blk_if.sv stg_dec_if.sv stg_set_if.sv stg_slicer_refs.sv stg_slicer_prefix.sv stg_slicer_lane.sv stg_slicer.sv stg_slicer_flat.sv slicer_fv.sv --top slicer_fv
prep -top slicer_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/if/stg_blk_if.sv
rtl/if/stg_dec_if.sv
rtl/if/stg_set_if.sv
rtl/slicer/stg_slicer_refs.sv
rtl/slicer/stg_slicer_prefix.sv
rtl/slicer/stg_slicer_lane.sv
rtl/slicer/stg_slicer.sv
dv/formal/stg_slicer_flat.sv
dv/formal/noiseless_fv.svh
dv/formal/slicer_fv.sv
