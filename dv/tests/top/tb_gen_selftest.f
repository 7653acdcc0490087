+incdir+dv/tb
dv/model/hsl_model_pkg.sv
dv/tb/hsl_tb_if.sv
dv/tb/hsl_tb_pkg.sv
dv/tests/top/top_gen_selftest.sv
