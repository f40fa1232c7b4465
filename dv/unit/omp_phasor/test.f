-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
../../../rtl/omp/eu_omp_pkg.sv
../../../rtl/omp/eu_omp_phasor.sv
../../tb/eu_tb_watchdog.sv
tb.sv
