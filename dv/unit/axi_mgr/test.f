-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/axi/axi.f
../../tb/eu_tb_axi_mem.sv
../../tb/eu_tb_watchdog.sv
tb.sv
