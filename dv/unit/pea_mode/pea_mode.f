+incdir+rtl/include
+incdir+dv/unit/pea_chain
+incdir+dv/unit/pea_row
-f rtl/models.f
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
rtl/common/hsl_skid.v
rtl/common/hsl_arb_age.v
-f rtl/rmq/rmq.f
-f rtl/pea/pea_array.f
-f rtl/pea/pea_chain.f
-f rtl/pea/pea_row.f
rtl/pea/hsl_pea.v
-f rtl/spad/spad.f
dv/checkers/hsl_ram_1p_chk.sv
dv/checkers/hsl_ram_1r1w_chk.sv
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_skid_chk.sv
dv/checkers/hsl_arb_age_chk.sv
dv/checkers/hsl_rmq_chk.sv
dv/checkers/hsl_pea_chain_chk.sv
dv/checkers/hsl_pea_chk.sv
dv/checkers/hsl_pea_row_sbuf_chk.sv
dv/checkers/hsl_pea_row_ext_chk.sv
dv/checkers/hsl_pea_owner_chk.sv
dv/checkers/hsl_spad_chk.sv
dv/unit/common/hsl_unit_pkg.sv
dv/unit/common/hsl_unit_watchdog.sv
dv/unit/pea_mode/tb_pea_mode.sv
