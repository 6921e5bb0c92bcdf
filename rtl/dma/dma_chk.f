// ---------------------------------------------------------------------------
// dma_chk.f : DMA checker and bind
// ---------------------------------------------------------------------------
+incdir+rtl/include
rtl/dma/tmg_dma_chk.sv
rtl/dma/tmg_dma_bind.sv
