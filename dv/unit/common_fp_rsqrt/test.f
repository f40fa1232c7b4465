-F ../../../rtl/common/common.f
tb.sv
