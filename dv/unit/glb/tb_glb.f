-f rtl/models.f
rtl/common/hsl_arb_age.v
rtl/common/hsl_ram_1p.v
-f rtl/glb/glb.f
dv/checkers/hsl_arb_age_chk.sv
dv/checkers/hsl_ram_1p_chk.sv
dv/checkers/hsl_glb_chk.sv
dv/unit/glb/tb_hsl_glb.sv
