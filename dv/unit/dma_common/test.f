-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/dma/dma.f
../../tb/eu_tb_mem_port.sv
../../tb/eu_tb_watchdog.sv
../dma_common/dma_harness.sv
bench.sv
