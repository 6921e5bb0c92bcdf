// ---------------------------------------------------------------------------
// dma.f : DMA engine sources
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/common/tmg_fifo.v
rtl/common/tmg_ram_1r1w.v
rtl/dma/tmg_dma_slice.v
rtl/dma/tmg_dma_split.v
rtl/dma/tmg_dma_rd_client.v
rtl/dma/tmg_dma_rd.v
rtl/dma/tmg_dma_wr.v
rtl/dma/tmg_dma.v
