-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/detector/detector.f
../det_common/det_harness.sv
tb.sv
