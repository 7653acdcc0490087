[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I. hsl_fifo.v
read_verilog -formal fifo_order.sv
prep -top fifo_order
memory_map
async2sync

[files]
../../rtl/include/hsl_defs.vh
../../rtl/common/hsl_fifo.v
fifo_order.sv
