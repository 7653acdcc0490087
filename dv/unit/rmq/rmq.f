+incdir+rtl/include
-f rtl/models.f
rtl/common/hsl_ram_1r1w.v
dv/checkers/hsl_ram_1r1w_chk.sv
-f rtl/rmq/rmq.f
dv/checkers/hsl_rmq_chk.sv
dv/unit/rmq/tb_rmq.sv
