+define+EU_DMA_THROUGH_MGR
-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/axi/axi.f
-F ../../../rtl/dma/dma.f
../../tb/eu_tb_axi_mem.sv
../../tb/eu_tb_watchdog.sv
../dma_common/dma_harness.sv
../dma_common/bench.sv
