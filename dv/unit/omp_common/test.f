+incdir+.
-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
-F ../../../rtl/omp/omp.f
../../tb/eu_tb_mem_port.sv
../../tb/eu_tb_watchdog.sv
omp_fft_model.sv
bench.sv
