rtl/wdma/nd_wdma_pack.v
rtl/wdma/nd_wdma_track.v
rtl/wdma/nd_wdma_wr.v
rtl/wdma/nd_wdma.v
