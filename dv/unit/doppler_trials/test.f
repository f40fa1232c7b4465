-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/fft/fft.f
-F ../../../rtl/detector/detector.f
-F ../../../rtl/jobseq/jobseq.f
-F ../../../rtl/ring/ring.f
-F ../../../rtl/resampler/resampler.f
-F ../../../rtl/doprefine/doprefine.f
../../tb/eu_tb_mem_port.sv
+incdir+../doppler_common
../doppler_refine/tb.sv
../../coverage/fft_engine_only.vlt
