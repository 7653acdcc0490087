[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I. hsl_carry_select.v hsl_cmd_jobs.v
read_verilog -formal cmd_complete_order.sv
prep -flatten -top cmd_complete_order
async2sync
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/hsl_defs.vh
../../rtl/include/hsl_formats.vh
../../rtl/include/hsl_if.vh
../../rtl/include/hsl_regs.vh
../../rtl/common/hsl_carry_select.v
../../rtl/cmd/hsl_cmd_jobs.v
cmd_complete_order.sv
