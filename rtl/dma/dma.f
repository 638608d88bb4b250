rtl/dma/bw_dma_walk.v
rtl/dma/bw_dma_bgen.v
rtl/dma/bw_dma_wgen.v
rtl/dma/bw_dma_rob.v
rtl/dma/bw_dma_ld.v
rtl/dma/bw_dma_st.v
rtl/dma/bw_dma_lane.v
rtl/dma/bw_dma.v
