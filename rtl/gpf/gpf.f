+incdir+rtl/include
rtl/gpf/hsl_gpf_heap.v
rtl/gpf/hsl_gpf_limit.v
rtl/gpf/hsl_gpf_dist.v
rtl/gpf/hsl_gpf_cache.v
rtl/gpf/hsl_gpf_port.v
rtl/gpf/hsl_gpf_rec.v
rtl/gpf/hsl_gpf_bubble.v
rtl/gpf/hsl_gpf_relax.v
rtl/gpf/hsl_gpf_walk.v
rtl/gpf/hsl_gpf_search.v
rtl/gpf/hsl_gpf.v
