rtl/spad/hsl_spad_ring.v
rtl/spad/hsl_spad_slice.v
rtl/spad/hsl_spad_net.v
rtl/spad/hsl_spad.v
