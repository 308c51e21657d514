[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang stg_pkg.sv stg_sync_2ff.sv stg_hs_send.sv stg_hs_recv.sv stg_event_cdc_src.sv stg_event_cdc_dst.sv --top stg_sync_2ff --top stg_hs_send --top stg_hs_recv --top stg_event_cdc_src --top stg_event_cdc_dst
read_verilog -formal -sv cdc_fv.sv
prep -top cdc_fv

[files]
rtl/pkg/stg_pkg.sv
rtl/common/stg_sync_2ff.sv
rtl/common/stg_hs_send.sv
rtl/common/stg_hs_recv.sv
rtl/common/stg_event_cdc_src.sv
rtl/common/stg_event_cdc_dst.sv
dv/formal/cdc_fv.sv
