-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/capture/capture.f
../../tb/eu_tb_watchdog.sv
../capture_common/capture_stop_chk.sv
tb.sv
