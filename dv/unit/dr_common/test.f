-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/fft/fft.f
../../../rtl/detector/eu_det_pkg.sv
../../../rtl/detector/eu_det_fd_rom.sv
../../../rtl/detector/eu_fine_grid.sv
-F ../../../rtl/doprefine/doprefine.f
../../tb/eu_tb_watchdog.sv
../../tb/eu_tb_mem_port.sv
+incdir+.
bench.sv
../../coverage/fft_engine_only.vlt
