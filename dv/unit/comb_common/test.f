+incdir+.
-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/combiner/combiner.f
../../tb/eu_tb_mem_port.sv
../../tb/eu_tb_watchdog.sv
bench.sv
