-F ../../../rtl/common/common.f
../../tb/eu_tb_watchdog.sv
tb.sv
