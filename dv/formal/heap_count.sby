[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I. hsl_ram_1r1w.v hsl_gpf_heap.v
read_verilog -formal heap_count.sv
prep -top heap_count
memory_map
async2sync

[files]
../../rtl/include/hsl_defs.vh
../../rtl/include/hsl_ram.vh
../../rtl/common/hsl_ram_1r1w.v
../../rtl/gpf/hsl_gpf_heap.v
heap_count.sv
