+define+EU_CFG_REDUCED
-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/resampler/resampler.f
../../tb/eu_tb_watchdog.sv
../../tb/eu_tb_mem_port.sv
+incdir+../rs_common
tb.sv
