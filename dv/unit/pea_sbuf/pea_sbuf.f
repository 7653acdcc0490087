+incdir+rtl/include
-f rtl/models.f
rtl/common/hsl_ram_1p.v
rtl/pea/hsl_pea_row_sbuf.v
rtl/pea/hsl_pea_row_ext.v
dv/checkers/hsl_ram_1p_chk.sv
dv/checkers/hsl_pea_row_sbuf_chk.sv
dv/checkers/hsl_pea_row_ext_chk.sv
dv/unit/pea_sbuf/tb_pea_sbuf.sv
