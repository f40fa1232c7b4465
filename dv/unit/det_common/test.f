-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/detector/detector.f
../../tb/eu_tb_watchdog.sv
det_harness.sv
bench.sv
