[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_verilog -I. hsl_tbk_merge.v
read_verilog -formal tbk_merge_order.sv
prep -top tbk_merge_order
async2sync

[files]
../../rtl/include/hsl_defs.vh
../../rtl/include/hsl_if.vh
../../rtl/tbk/hsl_tbk_merge.v
tbk_merge_order.sv
