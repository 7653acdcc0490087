+incdir+rtl/include
rtl/common/hsl_rst_sync.v
rtl/common/hsl_ram_1p.v
rtl/common/hsl_ram_1r1w.v
rtl/common/hsl_fifo.v
rtl/common/hsl_skid.v
rtl/common/hsl_arb_age.v
