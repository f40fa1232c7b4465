-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/detector/detector.f
-F ../../../rtl/jobseq/jobseq.f
+incdir+../doppler_common
tb.sv
