+incdir+dv/tb
dv/model/hsl_model_pkg.sv
dv/tb/hsl_tb_if.sv
dv/tb/hsl_tb_pkg.sv
dv/tb/hsl_axi_chk.sv
dv/tb/hsl_tb_axil_regs.sv
dv/tests/top/top_tb_selftest.sv
