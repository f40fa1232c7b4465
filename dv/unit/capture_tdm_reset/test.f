-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/capture/capture.f
../../tb/eu_tb_watchdog.sv
tb.sv
