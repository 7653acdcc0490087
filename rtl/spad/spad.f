rtl/spad/hsl_spad_ring.v
rtl/spad/hsl_spad.v
