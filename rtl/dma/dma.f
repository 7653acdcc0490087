+incdir+rtl/include
rtl/dma/hsl_dma_split.v
rtl/dma/hsl_dma_rd.v
rtl/dma/hsl_dma_wr.v
rtl/dma/hsl_dma.v
