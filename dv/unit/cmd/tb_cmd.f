-f rtl/cmd/cmd.f
dv/checkers/hsl_cmd_chk.sv
dv/unit/cmd/tb_hsl_cmd.sv
