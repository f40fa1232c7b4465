+incdir+.
-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
-F ../../../rtl/fft/fft.f
-F ../../../rtl/cfo/cfo.f
../../tb/eu_tb_mem_port.sv
../../tb/eu_tb_watchdog.sv
bench.sv
../../coverage/fft_engine_only.vlt
