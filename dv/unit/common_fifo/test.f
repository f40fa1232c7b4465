-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
../../tb/eu_tb_watchdog.sv
tb.sv
