-F ../../../rtl/eu_uam_rx.f
-F ../../../rtl/macros/macros.f
-F ../../tb/tb.f
+incdir+..
bench.sv
