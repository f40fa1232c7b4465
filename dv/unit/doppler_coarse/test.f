-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/detector/detector.f
-F ../../../rtl/jobseq/jobseq.f
tb.sv
