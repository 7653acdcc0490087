[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I. hsl_spad_ring.v
read_verilog -formal spad_ring_owner.sv
prep -top spad_ring_owner
async2sync

[files]
../../rtl/include/hsl_defs.vh
../../rtl/spad/hsl_spad_ring.v
spad_ring_owner.sv
