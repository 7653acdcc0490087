[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_verilog -I. hsl_arb_age.v hsl_glb_group.v hsl_glb.v
read_verilog -formal ram_1p_bit.v
read_verilog -formal glb_visible.sv
prep -top glb_visible
flatten
opt_clean
async2sync

[files]
../../rtl/include/hsl_defs.vh
../../rtl/common/hsl_arb_age.v
../../rtl/glb/hsl_glb_group.v
../../rtl/glb/hsl_glb.v
ram_1p_bit.v
glb_visible.sv
