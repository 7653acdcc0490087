-f rtl/prf/prf.f
dv/checkers/hsl_prf_chk.sv
dv/unit/prf/tb_hsl_prf.sv
