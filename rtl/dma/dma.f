eu_dma_wbuf.sv
eu_dma_wram.sv
eu_dma_llr.sv
eu_dma_fetch.sv
eu_dma_wr.sv
eu_dma.sv
