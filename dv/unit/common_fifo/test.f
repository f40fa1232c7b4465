-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
tb.sv
