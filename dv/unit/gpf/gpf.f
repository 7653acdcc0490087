+incdir+rtl/include
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
-f rtl/models.f
-f rtl/gpf/gpf.f
dv/checkers/hsl_gpf_chk.sv
dv/unit/gpf/tb_hsl_gpf.sv
