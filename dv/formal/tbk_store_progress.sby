[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
read_verilog -I. hsl_fifo.v hsl_ram_1r1w.v hsl_tbk_store.v hsl_tbk_merge.v tbk_walk_free.v hsl_tbk.v
read_verilog -formal tbk_store_progress.sv
prep -flatten -top tbk_store_progress
async2sync
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/hsl_defs.vh
../../rtl/include/hsl_if.vh
../../rtl/include/hsl_formats.vh
../../rtl/include/hsl_spad_word.vh
../../rtl/include/hsl_ram.vh
hsl_tbk_store.vh tbk_store_sizes.vh
../../rtl/common/hsl_fifo.v
../../rtl/common/hsl_ram_1r1w.v
../../rtl/tbk/hsl_tbk_store.v
../../rtl/tbk/hsl_tbk_merge.v
../../rtl/tbk/hsl_tbk.v
tbk_walk_free.v
tbk_store_progress.sv
