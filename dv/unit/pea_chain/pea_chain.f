+incdir+rtl/include
+incdir+dv/unit/pea_chain
-f rtl/models.f
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
rtl/common/hsl_skid.v
dv/checkers/hsl_ram_1r1w_chk.sv
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_skid_chk.sv
-f rtl/rmq/rmq.f
-f rtl/pea/pea_array.f
-f rtl/pea/pea_chain.f
dv/checkers/hsl_rmq_chk.sv
dv/checkers/hsl_pea_chain_chk.sv
dv/unit/common/hsl_unit_pkg.sv
dv/unit/common/hsl_unit_watchdog.sv
dv/unit/pea_chain/tb_pea_chain.sv
