+incdir+../../tb
+incdir+.
+incdir+..
-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/regs/regs.f
../../tb/eu_tb_watchdog.sv
bench.sv
