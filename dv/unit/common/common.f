+incdir+rtl/include
rtl/common/hsl_rst_sync.v
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
rtl/common/hsl_skid.v
rtl/common/hsl_arb_age.v
-f rtl/models.f
dv/checkers/hsl_rst_sync_chk.sv
dv/checkers/hsl_ram_1p_chk.sv
dv/checkers/hsl_ram_1r1w_chk.sv
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_skid_chk.sv
dv/checkers/hsl_arb_age_chk.sv
dv/unit/common/tb_hsl_rst_sync.sv
dv/unit/common/tb_hsl_ram_1p.sv
dv/unit/common/tb_hsl_ram_1r1w.sv
dv/unit/common/tb_hsl_fifo.sv
dv/unit/common/tb_hsl_skid.sv
dv/unit/common/tb_hsl_arb_age.sv
