-f rtl/models.f
dv/gls/gls_reset_x.sv
