+incdir+rtl/include
+incdir+dv/unit/pea_row
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
-f rtl/models.f
-f rtl/pea/pea_array.f
-f rtl/pea/pea_row.f
-f rtl/spad/spad.f
dv/checkers/hsl_pea_chk.sv
dv/checkers/hsl_pea_row_sbuf_chk.sv
dv/checkers/hsl_pea_row_ext_chk.sv
dv/checkers/hsl_spad_chk.sv
dv/unit/pea_row/pea_row_unit.sv
dv/unit/common/hsl_unit_pkg.sv
dv/unit/common/hsl_unit_watchdog.sv
dv/unit/common/hsl_unit_rows.sv
dv/unit/pea_row/tb_pea_row.sv
