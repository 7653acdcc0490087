-f rtl/models.f
+incdir+dv/tb
dv/model/hsl_model_pkg.sv
dv/tb/hsl_tb_if.sv
dv/tb/hsl_tb_pkg.sv
dv/tb/hsl_axi_chk.sv
dv/tb/tb_top.sv
dv/tests/top/hsl_top_tests_pkg.sv
dv/tests/top/top_tests.sv
