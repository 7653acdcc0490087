[options]
mode prove

[engines]
abc pdr

[script]
read_verilog hsl_arb_age.v
read_verilog -formal arb_age_wait.sv
prep -top arb_age_wait
async2sync

[files]
../../rtl/common/hsl_arb_age.v
arb_age_wait.sv
