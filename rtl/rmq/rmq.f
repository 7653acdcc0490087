+incdir+rtl/include
rtl/rmq/hsl_rmq.v
