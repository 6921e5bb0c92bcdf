// ---------------------------------------------------------------------------
// dma_chk.f : DMA checker and bind
// ---------------------------------------------------------------------------
rtl/dma/tmg_dma_chk.sv
rtl/dma/tmg_dma_bind.sv
