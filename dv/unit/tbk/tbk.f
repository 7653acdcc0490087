+incdir+rtl/include
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
-f rtl/models.f
-f rtl/pea/pea_array.f
-f rtl/pea/pea_row.f
-f rtl/spad/spad.f
-f rtl/tbk/tbk.f
dv/model/hsl_model_pkg.sv
dv/checkers/hsl_pea_chk.sv
dv/checkers/hsl_spad_chk.sv
dv/checkers/hsl_tbk_chk.sv
dv/checkers/hsl_tbk_walk_chk.sv
dv/unit/pea_row/pea_row_unit.sv
dv/unit/common/hsl_unit_pkg.sv
dv/unit/common/hsl_unit_watchdog.sv
dv/unit/common/hsl_unit_rows.sv
dv/unit/tbk/tb_tbk.sv
