+incdir+.
-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
-F ../../../rtl/fft/fft.f
../../tb/eu_tb_watchdog.sv
bench.sv
