-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
-F ../../../rtl/fft/fft.f
../../../rtl/doprefine/eu_dr_pkg.sv
../../../rtl/doprefine/eu_dr_xrd.sv
../../../rtl/doprefine/eu_dr_xwr.sv
../../../rtl/doprefine/eu_dr_xqueue.sv
../../../rtl/doprefine/eu_dr_xmul.sv
../../../rtl/doprefine/eu_dr_xpow.sv
../../../rtl/doprefine/eu_dr_xcorr.sv
../../tb/eu_tb_mem_port.sv
../../tb/eu_tb_watchdog.sv
tb.sv
../../coverage/fft_engine_only.vlt
