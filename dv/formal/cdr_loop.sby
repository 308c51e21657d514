[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang stg_pkg.sv stg_cdr_loop.sv cdr_loop_fv.sv --top cdr_loop_fv
prep -top cdr_loop_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/cdr/stg_cdr_loop.sv
dv/formal/cdr_loop_fv.sv
