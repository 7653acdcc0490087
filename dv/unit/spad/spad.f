+incdir+rtl/include
rtl/common/hsl_ram_1p.v
-f rtl/models.f
-f rtl/spad/spad.f
dv/checkers/hsl_spad_chk.sv
dv/unit/spad/tb_spad.sv
