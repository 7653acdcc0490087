[options]
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
read_verilog -I. hsl_arb_age.v hsl_fifo.v hsl_skid.v hsl_ram_1r1w.v fakeregfile_128x64.v
read_verilog -I. hsl_dma_split.v hsl_dma_rd.v
read_verilog -formal dma_rd_kill.sv
prep -top dma_rd_kill
async2sync

[files]
../../rtl/include/hsl_defs.vh
../../rtl/include/hsl_if.vh
../../rtl/include/hsl_ram.vh
../../rtl/common/hsl_arb_age.v
../../rtl/common/hsl_fifo.v
../../rtl/common/hsl_skid.v
../../rtl/common/hsl_ram_1r1w.v
../../rtl/models/fakeregfile_128x64.v
../../rtl/dma/hsl_dma_split.v
../../rtl/dma/hsl_dma_rd.v
dma_rd_kill.sv
