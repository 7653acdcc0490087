[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_verilog -I. hsl_arb_age.v hsl_glb_group.v hsl_glb.v
read_verilog -formal ram_1p_free.v
read_verilog -formal glb_grant.sv
prep -top glb_grant
flatten
opt_clean
async2sync

[files]
../../rtl/include/hsl_defs.vh
../../rtl/common/hsl_arb_age.v
../../rtl/glb/hsl_glb_group.v
../../rtl/glb/hsl_glb.v
ram_1p_free.v
glb_grant.sv
