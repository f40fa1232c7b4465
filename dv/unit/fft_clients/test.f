+incdir+../fft_common
-F ../../../rtl/macros/macros.f
-F ../../../rtl/common/common.f
-F ../../../rtl/fft/fft.f
tb.sv
