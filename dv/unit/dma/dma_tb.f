+incdir+rtl/include
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
rtl/common/hsl_skid.v
rtl/common/hsl_arb_age.v
-f rtl/models.f
-f rtl/dma/dma.f
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_skid_chk.sv
dv/checkers/hsl_arb_age_chk.sv
dv/checkers/hsl_ram_1r1w_chk.sv
dv/checkers/hsl_dma_chk.sv
dv/unit/dma/tb_hsl_dma_env.sv
dv/unit/dma/tb_hsl_dma.sv
