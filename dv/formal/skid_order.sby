[options]
mode prove

[engines]
abc pdr

[script]
read_verilog hsl_skid.v
read_verilog -formal skid_order.sv
prep -top skid_order
async2sync

[files]
../../rtl/common/hsl_skid.v
skid_order.sv
