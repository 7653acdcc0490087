+incdir+rtl/include
-f rtl/models.f
rtl/common/hsl_arb_age.v
rtl/common/hsl_fifo.v
rtl/common/hsl_skid.v
rtl/flt/hsl_flt_port.v
dv/checkers/hsl_arb_age_chk.sv
dv/checkers/hsl_fifo_chk.sv
dv/checkers/hsl_skid_chk.sv
dv/unit/flt/tb_hsl_flt_port.sv
